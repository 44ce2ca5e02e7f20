// imp_bscan TAP registers checker: IR and mode flops change only in Update-IR or
// Test-Logic-Reset, the mode lines decode the IR one at a time, the boundary register's
// decodes are qualified by its selection, and TDO. Bound into every ib_tap_regs.
module ib_tap_regs_chk #(
    parameter [31:0] IDCODE_VALUE = 32'h1B5C0A3D
) (
    input wire        tck_i,
    input wire        trst_ni,
    input wire        tdi_i,
    input wire        tf_reset_i,
    input wire        tf_capture_dr_i,
    input wire        tf_shift_dr_i,
    input wire        tf_update_dr_i,
    input wire        tf_capture_ir_i,
    input wire        tf_shift_ir_i,
    input wire        tf_update_ir_i,
    input wire        ib_chain_tdo_i,
    input wire        tdo_o,
    input wire        tdo_oe_o,
    input wire        ib_capture_dr_o,
    input wire        ib_shift_dr_o,
    input wire        ib_update_dr_o,
    input wire        ib_extest_o,
    input wire        ib_clamp_o,
    input wire        ib_highz_o,
    input wire [ 3:0] ib_ir_shift_q,
    input wire [ 3:0] ib_ir_q,
    input wire        ib_bypass_q,
    input wire [31:0] ib_idcode_shift_q
);
  `include "imp_bscan_defs.vh"

  // Checker model of the decode, from the opcode table of the specification.
  wire chk_bsr = (ib_ir_q == IB_IR_EXTEST) || (ib_ir_q == IB_IR_SAMPLE);
  wire chk_idcode = (ib_ir_q == IB_IR_IDCODE);
  reg  chk_dr_bit0;
  always @(*) begin
    chk_dr_bit0 = ib_bypass_q;
    if (chk_bsr) chk_dr_bit0 = ib_chain_tdo_i;
    if (chk_idcode) chk_dr_bit0 = ib_idcode_shift_q[0];
  end

  reg       chk_trst_prev_q;
  reg [3:0] chk_ir_prev_q;
  reg [2:0] chk_mode_prev_q;
  reg       chk_tdi_prev_q;
  reg [3:0] chk_ir_shift_prev_q;
  always @(posedge tck_i) begin
    chk_trst_prev_q     <= trst_ni;
    chk_ir_prev_q       <= ib_ir_q;
    chk_mode_prev_q     <= {ib_extest_o, ib_clamp_o, ib_highz_o};
    chk_tdi_prev_q      <= tdi_i;
    chk_ir_shift_prev_q <= ib_ir_shift_q;
  end

  reg chk_live_q;
  initial chk_live_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_live_q <= 1'b0;
    end else begin
      chk_live_q <= 1'b1;
    end
  end

  // Started without TRST_n, the IR and the mode flops hold unrelated values until the
  // first Test-Logic-Reset or Update-IR, which the decode
  // checks wait for.
  reg chk_mode_known_q;
  initial chk_mode_known_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_mode_known_q <= 1'b1;
    end else if (tf_reset_i || tf_update_ir_i) begin
      chk_mode_known_q <= 1'b1;
    end
  end
  wire chk_mode_known = chk_mode_known_q || tf_reset_i || tf_update_ir_i;

  // IR and mode flops: falling-edge flops, seen at the next rising edge.
  a_ir_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_ir_q != chk_ir_prev_q |->
      (tf_update_ir_i && ib_ir_q == ib_ir_shift_q) || (tf_reset_i && ib_ir_q == IB_IR_IDCODE));
  a_ir_update :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_ir_i |-> ib_ir_q == ib_ir_shift_q);
  a_ir_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_reset_i |-> ib_ir_q == IB_IR_IDCODE);
  a_ir_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_ir_i |=> ib_ir_shift_q == IB_IR_CAPTURE);
  a_ir_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_ir_i |=> ib_ir_shift_q == {chk_tdi_prev_q, chk_ir_shift_prev_q[3:1]});
  a_mode_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      {ib_extest_o, ib_clamp_o, ib_highz_o} != chk_mode_prev_q |-> tf_update_ir_i || tf_reset_i);
  a_mode_decode :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_mode_known |-> ib_extest_o == (ib_ir_q == IB_IR_EXTEST) && ib_clamp_o == (ib_ir_q == IB_IR_CLAMP) &&
      ib_highz_o == (ib_ir_q == IB_IR_HIGHZ));
  a_mode_one_hot :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_mode_known |-> $onehot0(
      {ib_extest_o, ib_clamp_o, ib_highz_o}
  ));

  // Boundary register decodes.
  a_bsr_decodes :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      ib_capture_dr_o == (tf_capture_dr_i && chk_bsr) &&
      ib_shift_dr_o == (tf_shift_dr_i && chk_bsr) && ib_update_dr_o == (tf_update_dr_i && chk_bsr));

  // IDCODE and BYPASS.
  a_idcode_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_idcode |=> ib_idcode_shift_q == IDCODE_VALUE);
  a_bypass_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && !chk_bsr && !chk_idcode |=> !ib_bypass_q);
  a_bypass_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i && !chk_bsr && !chk_idcode |=> ib_bypass_q == chk_tdi_prev_q);

  // TDO pad: falling-edge flops, sampled at the next rise.
  a_tdo_oe_only_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tdo_oe_o == (tf_shift_dr_i || tf_shift_ir_i));
  a_tdo_shift_ir :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_ir_i |-> tdo_o == ib_ir_shift_q[0]);
  a_tdo_shift_dr :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i |-> tdo_o == chk_dr_bit0);

  // TRST_n holds IDCODE and no mode.
  a_trst_holds_reset :
  assert property (@(posedge tck_i)
      !trst_ni && !chk_trst_prev_q |->
      ib_ir_q == IB_IR_IDCODE && !ib_extest_o && !ib_clamp_o && !ib_highz_o && !tdo_oe_o);

endmodule

bind ib_tap_regs ib_tap_regs_chk #(.IDCODE_VALUE(IDCODE_VALUE)) u_ib_tap_regs_chk (.*);
