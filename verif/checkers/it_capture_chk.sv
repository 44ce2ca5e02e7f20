// imp_trace capture checker: no valid qualified slot dropped while capturing, nothing
// stored outside capture, and the open segment, its counts, every write address and the
// segment table inside the working geometry.
module it_capture_chk #(
    parameter integer SEG_MAX = 8,
    parameter integer AW      = 11
) (
    input wire                  clk_i,
    input wire                  rst_ni,
    input wire                  bs_valid_s1_i,
    input wire                  cp_qual_o,
    input wire                  tg_trigger_i,
    input wire                  cp_arm_ok_q,
    input wire                  rg_cmd_stop_i,
    input wire                  rg_cmd_rearm_i,
    input wire                  rg_cmd_trig_i,
    input wire                  cp_wr_o,
    input wire [        AW-1:0] cp_wr_addr_o,
    input wire [           3:0] cp_wr_seg,
    input wire [        AW-1:0] cp_wr_off,
    input wire [           2:0] cp_state_q,
    input wire [           3:0] cp_cur_q,
    input wire [        AW-1:0] cp_off_q,
    input wire [          15:0] cp_pre_cnt_q,
    input wire [          15:0] cp_post_cnt_q,
    input wire [          15:0] cp_post_left_q,
    input wire [           3:0] cp_wk_seg_log2_q,
    input wire                  cp_wk_ring_q,
    input wire [          15:0] cp_wk_pre_q,
    input wire [          15:0] cp_wk_post_q,
    input wire [           3:0] cp_wk_seg_mask_q,
    input wire [        AW-1:0] cp_wk_off_mask_q,
    input wire [   SEG_MAX-1:0] cp_tb_closed_q,
    input wire [SEG_MAX*AW-1:0] cp_tb_trig_off_q,
    input wire [SEG_MAX*16-1:0] cp_tb_pre_valid_q,
    input wire [SEG_MAX*16-1:0] cp_tb_post_done_q
);
  // The shared include declares every project constant; a checker uses only a few.
  /* verilator lint_off UNUSEDPARAM */
  `include "imp_trace_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking @(posedge clk_i);
  endclocking

  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !chk_started_q);

  wire chk_capturing = cp_state_q == IT_ST_PRE || cp_state_q == IT_ST_POST;
  wire chk_command = cp_arm_ok_q || rg_cmd_stop_i || rg_cmd_rearm_i;
  wire chk_trigger = tg_trigger_i || rg_cmd_trig_i;
  // The one slot a capturing step may leave unstored without a command: a trigger with
  // POST = 0 that closes the last segment (RING = 0) makes the state FULL before it.
  wire chk_fills_last = chk_trigger && cp_state_q == IT_ST_PRE && cp_wk_post_q == 16'd0 &&
      !cp_wk_ring_q && cp_cur_q == cp_wk_seg_mask_q;
  wire chk_slot = bs_valid_s1_i && cp_qual_o;

  // No bus cycle dropped while capturing.
  a_no_slot_dropped :
  assert property (chk_capturing && !chk_command && !chk_fills_last && chk_slot |-> cp_wr_o);

  // Nothing stored but a valid qualified slot of a capturing step (or of a step that
  // starts capture).
  a_store_only_slots :
  assert property (cp_wr_o |-> chk_slot);

  a_store_only_capturing :
  assert property (cp_wr_o |-> chk_capturing || cp_arm_ok_q || rg_cmd_rearm_i);

  a_no_store_on_stop :
  assert property (rg_cmd_stop_i && !cp_arm_ok_q |-> !cp_wr_o);

  // Pointers and counts inside the working geometry. An accepted ARM copies the new
  // geometry on its write edge, one clock before its step restarts the run, so the clock
  // of that step is left out.
  wire chk_geometry_settled = !cp_arm_ok_q;
  a_cur_in_range :
  assert property (chk_geometry_settled |-> cp_cur_q <= cp_wk_seg_mask_q);

  a_off_in_range :
  assert property (chk_geometry_settled |-> (cp_off_q & ~cp_wk_off_mask_q) == '0);

  a_pre_cnt_in_range :
  assert property (chk_geometry_settled |-> cp_pre_cnt_q <= cp_wk_pre_q);

  a_post_cnt_in_range :
  assert property (chk_geometry_settled && cp_state_q == IT_ST_POST |-> cp_post_cnt_q < cp_wk_post_q);

  // In POST the counts up and down add up to POST.
  a_post_counts_sum :
  assert property (chk_geometry_settled && cp_state_q == IT_ST_POST |->
      cp_post_cnt_q + cp_post_left_q == cp_wk_post_q);

  a_seg_mask_shape :
  assert property (cp_wk_seg_mask_q == (4'd1 << cp_wk_seg_log2_q) - 4'd1);

  a_off_mask_shape :
  assert property (cp_wk_off_mask_q == ({AW{1'b1}} >> cp_wk_seg_log2_q));

  // Every write address lies in its segment: segment bits = the open segment, offset
  // bits = the write offset, both in range.
  a_wr_seg_in_range :
  assert property (cp_wr_o |-> cp_wr_seg <= cp_wk_seg_mask_q);

  a_wr_off_in_range :
  assert property (cp_wr_o |-> (cp_wr_off & ~cp_wk_off_mask_q) == '0);

  a_wr_addr_segment :
  assert property (cp_wr_o |-> (cp_wr_addr_o >> (AW - int'(cp_wk_seg_log2_q))) == {{AW{1'b0}}, cp_wr_seg});

  a_wr_addr_offset :
  assert property (cp_wr_o |-> (cp_wr_addr_o & cp_wk_off_mask_q) == cp_wr_off);

  // No segment at or above the working count is ever closed.
  a_closed_in_range :
  assert property (chk_geometry_settled |->
      (cp_tb_closed_q & ~((1 << (cp_wk_seg_mask_q + 1)) - 1)) == '0);

  // Every closed segment's record fits its geometry.
  genvar gseg;
  generate
    for (gseg = 0; gseg < SEG_MAX; gseg = gseg + 1) begin : g_table
      a_trig_off_in_range :
      assert property (chk_geometry_settled && cp_tb_closed_q[gseg] |->
          (cp_tb_trig_off_q[gseg*AW+:AW] & ~cp_wk_off_mask_q) == '0);

      a_pre_valid_in_range :
      assert property (chk_geometry_settled && cp_tb_closed_q[gseg] |-> cp_tb_pre_valid_q[gseg*16+:16] <= cp_wk_pre_q);

      a_post_done_in_range :
      assert property (chk_geometry_settled && cp_tb_closed_q[gseg] |-> cp_tb_post_done_q[gseg*16+:16] <= cp_wk_post_q);
    end
  endgenerate

endmodule

bind it_capture it_capture_chk #(
    .SEG_MAX(SEG_MAX),
    .AW     (AW)
) u_it_capture_chk (.*);
