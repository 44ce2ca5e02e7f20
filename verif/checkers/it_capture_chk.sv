// imp_trace capture checker: no valid qualified slot dropped while capturing, nothing
// stored outside capture, each step's configuration and the working segment count
// against a copy taken in each accepted ARM's step, and the open segment, its counts,
// every write address and the segment table inside the geometry; the clear flags of
// the read pointer's stale rule.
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
    input wire [           3:0] rg_seg_log2_i,
    input wire                  rg_ring_i,
    input wire [          15:0] rg_pre_i,
    input wire [          15:0] rg_post_i,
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
    input wire [           3:0] cp_step_seg_log2_q,
    input wire                  cp_step_ring_q,
    input wire [          15:0] cp_step_pre_q,
    input wire [          15:0] cp_step_post_q,
    input wire [           3:0] cp_step_seg_mask_q,
    input wire [        AW-1:0] cp_step_off_mask_q,
    input wire [           3:0] cp_wk_seg_log2_o,
    input wire [   SEG_MAX-1:0] cp_tb_closed_q,
    input wire [SEG_MAX*AW-1:0] cp_tb_trig_off_q,
    input wire [SEG_MAX*16-1:0] cp_tb_pre_valid_q,
    input wire [SEG_MAX*16-1:0] cp_tb_post_done_q,
    input wire [   SEG_MAX-1:0] cp_tb_touch_q,
    input wire [   SEG_MAX-1:0] cp_tb_clear_q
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

  // The specification's working copies: taken in the step of an accepted ARM from the
  // configuration registers as they stand in that step; reset as those registers.
  reg [ 3:0] chk_wk_seg_log2_q;
  reg        chk_wk_ring_q;
  reg [15:0] chk_wk_pre_q;
  reg [15:0] chk_wk_post_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wk_seg_log2_q <= 4'd0;
      chk_wk_ring_q     <= 1'b0;
      chk_wk_pre_q      <= 16'd0;
      chk_wk_post_q     <= 16'd0;
    end else if (cp_arm_ok_q) begin
      chk_wk_seg_log2_q <= rg_seg_log2_i;
      chk_wk_ring_q     <= rg_ring_i;
      chk_wk_pre_q      <= rg_pre_i;
      chk_wk_post_q     <= rg_post_i;
    end
  end

  wire [   3:0] chk_wk_seg_mask = (4'd1 << chk_wk_seg_log2_q) - 4'd1;
  wire [AW-1:0] chk_wk_off_mask = {AW{1'b1}} >> chk_wk_seg_log2_q;

  // Configuration of this step: an accepted ARM's step works with the registers it
  // copies, every other step with the working copies.
  wire [   3:0] chk_step_seg_log2 = cp_arm_ok_q ? rg_seg_log2_i : chk_wk_seg_log2_q;
  wire          chk_step_ring = cp_arm_ok_q ? rg_ring_i : chk_wk_ring_q;
  wire [  15:0] chk_step_pre = cp_arm_ok_q ? rg_pre_i : chk_wk_pre_q;
  wire [  15:0] chk_step_post = cp_arm_ok_q ? rg_post_i : chk_wk_post_q;
  wire [   3:0] chk_step_seg_mask = (4'd1 << chk_step_seg_log2) - 4'd1;
  wire [AW-1:0] chk_step_off_mask = {AW{1'b1}} >> chk_step_seg_log2;

  // The configuration the step works with (flops loaded ahead of an ARM's step) is the
  // step's configuration of the specification.
  a_step_config :
  assert property (cp_step_seg_log2_q == chk_step_seg_log2 && cp_step_ring_q == chk_step_ring &&
                   cp_step_pre_q == chk_step_pre && cp_step_post_q == chk_step_post &&
                   cp_step_seg_mask_q == chk_step_seg_mask && cp_step_off_mask_q == chk_step_off_mask);

  // The working segment count the readout uses changes only in an accepted ARM's step,
  // on the edge that clears the table.
  a_wk_seg_log2 :
  assert property (cp_wk_seg_log2_o == chk_wk_seg_log2_q);

  wire chk_capturing = cp_state_q == IT_ST_PRE || cp_state_q == IT_ST_POST;
  wire chk_command = cp_arm_ok_q || rg_cmd_stop_i || rg_cmd_rearm_i;
  wire chk_trigger = tg_trigger_i || rg_cmd_trig_i;
  // The one slot a capturing step may leave unstored without a command: a trigger with
  // POST = 0 that closes the last segment (RING = 0) makes the state FULL before it.
  wire chk_fills_last = chk_trigger && cp_state_q == IT_ST_PRE && chk_wk_post_q == 16'd0 &&
      !chk_wk_ring_q && cp_cur_q == chk_wk_seg_mask;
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

  // Pointers and counts inside the working geometry, on every clock: the geometry and
  // the state it describes change on the same edge.
  a_cur_in_range :
  assert property (cp_cur_q <= chk_wk_seg_mask);

  a_off_in_range :
  assert property ((cp_off_q & ~chk_wk_off_mask) == '0);

  a_pre_cnt_in_range :
  assert property (cp_pre_cnt_q <= chk_wk_pre_q);

  a_post_cnt_in_range :
  assert property (cp_state_q == IT_ST_POST |-> cp_post_cnt_q < chk_wk_post_q);

  // In POST the counts up and down add up to POST.
  a_post_counts_sum :
  assert property (cp_state_q == IT_ST_POST |-> cp_post_cnt_q + cp_post_left_q == chk_wk_post_q);

  // Every write address lies in its segment of the step's geometry: segment bits = the
  // open segment, offset bits = the write offset, both in range.
  a_wr_seg_in_range :
  assert property (cp_wr_o |-> cp_wr_seg <= chk_step_seg_mask);

  a_wr_off_in_range :
  assert property (cp_wr_o |-> (cp_wr_off & ~chk_step_off_mask) == '0);

  a_wr_addr_segment :
  assert property (cp_wr_o |-> (cp_wr_addr_o >> (AW - int'(chk_step_seg_log2))) == {{AW{1'b0}}, cp_wr_seg});

  a_wr_addr_offset :
  assert property (cp_wr_o |-> (cp_wr_addr_o & chk_step_off_mask) == cp_wr_off);

  // No segment at or above the working count is ever closed.
  a_closed_in_range :
  assert property ((cp_tb_closed_q & ~((1 << (chk_wk_seg_mask + 1)) - 1)) == '0);

  // Clear flags of the previous step: every entry after an accepted ARM's step; else
  // only entries closed before the step (a reopen), each one a table change, and every
  // closed entry that the step left not closed.
  a_clear_after_arm :
  assert property ($past(cp_arm_ok_q) |-> &cp_tb_clear_q);

  a_clear_only_closed :
  assert property (!$past(cp_arm_ok_q) |-> (cp_tb_clear_q & ~$past(cp_tb_closed_q)) == '0);

  a_clear_is_touch :
  assert property ((cp_tb_clear_q & ~cp_tb_touch_q) == '0);

  a_reopen_cleared :
  assert property (($past(cp_tb_closed_q) & ~cp_tb_closed_q & ~cp_tb_clear_q) == '0);

  // Every closed segment's record fits its geometry.
  genvar gseg;
  generate
    for (gseg = 0; gseg < SEG_MAX; gseg = gseg + 1) begin : g_table
      a_trig_off_in_range :
      assert property (cp_tb_closed_q[gseg] |-> (cp_tb_trig_off_q[gseg*AW+:AW] & ~chk_wk_off_mask) == '0);

      a_pre_valid_in_range :
      assert property (cp_tb_closed_q[gseg] |-> cp_tb_pre_valid_q[gseg*16+:16] <= chk_wk_pre_q);

      a_post_done_in_range :
      assert property (cp_tb_closed_q[gseg] |-> cp_tb_post_done_q[gseg*16+:16] <= chk_wk_post_q);
    end
  endgenerate

endmodule

bind it_capture it_capture_chk #(
    .SEG_MAX(SEG_MAX),
    .AW     (AW)
) u_it_capture_chk (.*);
