// imp_bscan update-stage checker: the update flop changes only at a falling edge in
// Update-DR (register selected) or Test-Logic-Reset, loading the shift stage or the safe
// value; capture and shift of the shift stage. Bound into every ib_cell_upd.
module ib_cell_upd_chk #(
    parameter [0:0] SAFE = 1'b0
) (
    input wire tck_i,
    input wire trst_ni,
    input wire ib_reset_i,
    input wire ib_capture_dr_i,
    input wire ib_shift_dr_i,
    input wire ib_update_dr_i,
    input wire ib_capture_i,
    input wire ib_scan_i,
    input wire ib_shift_q,
    input wire ib_update_q
);
  // Values at the previous rising edge. The update flop is a falling-edge flop, so
  // between two rising edges it changes at most once, at the falling edge of the state
  // sampled at the second rising edge.
  reg chk_trst_prev_q;
  reg chk_update_prev_q;
  reg chk_shift_prev_q;
  reg chk_capture_prev_q;
  reg chk_scan_prev_q;
  always @(posedge tck_i) begin
    chk_trst_prev_q    <= trst_ni;
    chk_update_prev_q  <= ib_update_q;
    chk_shift_prev_q   <= ib_shift_q;
    chk_capture_prev_q <= ib_capture_i;
    chk_scan_prev_q    <= ib_scan_i;
  end

  // Live after a rising edge with TRST_n high; TRST_n clears it asynchronously.
  reg chk_live_q;
  initial chk_live_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_live_q <= 1'b0;
    end else begin
      chk_live_q <= 1'b1;
    end
  end

  a_update_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_update_q != chk_update_prev_q |-> ib_update_dr_i || ib_reset_i);
  a_update_load :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_update_dr_i && !ib_reset_i |-> ib_update_q == ib_shift_q);
  a_update_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_reset_i |-> ib_update_q == SAFE);
  a_shift_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_capture_dr_i |=> ib_shift_q == chk_capture_prev_q);
  a_shift_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_shift_dr_i && !ib_capture_dr_i |=> ib_shift_q == chk_scan_prev_q);
  a_shift_hold :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      !ib_capture_dr_i && !ib_shift_dr_i |=> ib_shift_q == chk_shift_prev_q);

  // TRST_n holds the safe value and a cleared shift stage.
  a_trst_holds_safe :
  assert property (@(posedge tck_i)
      !trst_ni && !chk_trst_prev_q |-> ib_update_q == SAFE && !ib_shift_q);

endmodule

bind ib_cell_upd ib_cell_upd_chk #(.SAFE(SAFE)) u_ib_cell_upd_chk (.*);
