// imp_trace capture: the qualifier, the timestamp delta and the segment state machine.
// One capture step per clock decides on the slot sampled on the previous edge: command,
// trigger, store and segment close, in the order of the specification's capture step.
module it_capture #(
    parameter integer DEPTH   = 2048,
    parameter integer SEG_MAX = 8,
    parameter integer TS_W    = 8,
    parameter integer AW      = 11,
    parameter integer ENTRY_W = 78
) (
    input  wire                  clk_i,
    input  wire                  rst_ni,
    // Slot sampled on the previous edge
    input  wire                  bs_valid_s1_i,
    input  wire [          31:0] bs_addr_s1_i,
    input  wire [          31:0] bs_data_s1_i,
    input  wire [           4:0] bs_ctrl_s1_i,
    // An enabled trigger source rose at this slot
    input  wire                  tg_trigger_i,
    // ARM written on this edge; the other commands of the access that landed on the
    // slot's sample edge
    input  wire                  rg_arm_wr_i,
    input  wire                  rg_cmd_stop_i,
    input  wire                  rg_cmd_rearm_i,
    input  wire                  rg_cmd_trig_i,
    // Configuration registers, copied in an accepted ARM's step
    input  wire [           3:0] rg_seg_log2_i,
    input  wire                  rg_ring_i,
    input  wire [          15:0] rg_pre_i,
    input  wire [          15:0] rg_post_i,
    // Qualifier
    input  wire                  rg_qual_all_i,
    input  wire [           4:0] rg_qual_c_value_i,
    input  wire [           4:0] rg_qual_c_mask_i,
    input  wire [          31:0] rg_qual_addr_i,
    input  wire [          31:0] rg_qual_addr_mask_i,
    // RAM write of this step (loaded into the RAM input flops on this edge)
    output wire                  cp_wr_o,
    output wire [        AW-1:0] cp_wr_addr_o,
    output wire [   ENTRY_W-1:0] cp_wr_data_o,
    // State, events of this edge, and the working segment count (changed in an accepted
    // ARM's step, on the edge that clears the table)
    output wire [           2:0] cp_state_o,
    output wire [           3:0] cp_cur_seg_o,
    output wire                  cp_cfg_err_o,
    output wire                  cp_missed_o,
    output wire [           3:0] cp_wk_seg_log2_o,
    // Segment table (fields read 0 while a segment is not closed), the entries the
    // previous step changed, and those it cleared by ARM or reopened (flops)
    output wire [   SEG_MAX-1:0] cp_tb_closed_o,
    output wire [   SEG_MAX-1:0] cp_tb_triggered_o,
    output wire [SEG_MAX*16-1:0] cp_tb_trig_off_o,
    output wire [SEG_MAX*16-1:0] cp_tb_pre_valid_o,
    output wire [SEG_MAX*16-1:0] cp_tb_post_done_o,
    output wire [   SEG_MAX-1:0] cp_tb_touch_o,
    output wire [   SEG_MAX-1:0] cp_tb_clear_o,
    // Qualified slot, for the checkers
    output wire                  cp_qual_o
);
  `include "imp_trace_defs.vh"

  localparam integer CP_SEG_LOG2_MAX = $clog2(SEG_MAX);
  localparam [IT_CFG_SEG_LOG2_W-1:0] CP_SEG_LOG2_LIMIT = CP_SEG_LOG2_MAX[IT_CFG_SEG_LOG2_W-1:0];
  localparam [TS_W-1:0] CP_DIST_MAX = {TS_W{1'b1}};
  localparam [IT_CNT_W:0] CP_DEPTH = DEPTH[IT_CNT_W:0];
  localparam [IT_CNT_W-1:0] CP_CNT_ONE = 1;

  // ---- registers ----
  // An accepted and a refused ARM written on the previous edge: its step is this one.
  reg                             cp_arm_ok_q;
  reg                             cp_arm_bad_q;
  // Configuration of the steps to come, with the masks derived from it: loaded from the
  // registers on an accepted ARM's access edge, one clock ahead of its step, so that
  // every step works from flops. No access but the CONTROL write lands on that edge, so
  // these are the registers as they stand in the ARM's step, and no step before it
  // uses them.
  reg     [IT_CFG_SEG_LOG2_W-1:0] cp_step_seg_log2_q;
  reg                             cp_step_ring_q;
  reg     [         IT_CNT_W-1:0] cp_step_pre_q;
  reg     [         IT_CNT_W-1:0] cp_step_post_q;
  reg     [         IT_SEG_W-1:0] cp_step_seg_mask_q;
  reg     [               AW-1:0] cp_step_off_mask_q;
  // Working segment count as the table and the readout see it: copied in the ARM's
  // step, on the edge that clears the table, so that a closed segment's record and the
  // geometry it was recorded in always change together.
  reg     [IT_CFG_SEG_LOG2_W-1:0] cp_wk_seg_log2_q;
  // Open segment: state, index, write offset, counts (post_left counts down to the
  // segment's close), and the record of its trigger.
  reg     [       IT_STATE_W-1:0] cp_state_q;
  reg     [         IT_SEG_W-1:0] cp_cur_q;
  reg     [               AW-1:0] cp_off_q;
  reg     [         IT_CNT_W-1:0] cp_pre_cnt_q;
  reg     [         IT_CNT_W-1:0] cp_post_cnt_q;
  reg     [         IT_CNT_W-1:0] cp_post_left_q;
  reg     [               AW-1:0] cp_trig_off_q;
  reg     [         IT_CNT_W-1:0] cp_pre_valid_q;
  // Clocks since the previous stored entry, saturating, with the gap flag.
  reg     [             TS_W-1:0] cp_dist_q;
  reg                             cp_gap_q;
  // Segment table: the fields are written only when the segment closes.
  reg     [          SEG_MAX-1:0] cp_tb_closed_q;
  reg     [          SEG_MAX-1:0] cp_tb_triggered_q;
  reg     [       SEG_MAX*AW-1:0] cp_tb_trig_off_q;
  reg     [ SEG_MAX*IT_CNT_W-1:0] cp_tb_pre_valid_q;
  reg     [ SEG_MAX*IT_CNT_W-1:0] cp_tb_post_done_q;
  reg     [          SEG_MAX-1:0] cp_tb_touch_q;
  reg     [          SEG_MAX-1:0] cp_tb_clear_q;

  // ---- configuration check of an ARM ----
  reg     [           IT_CNT_W:0] cp_cfg_len;
  reg     [         IT_SEG_W-1:0] cp_cfg_seg_mask;
  integer                         k;

  always @(*) begin
    cp_cfg_len      = {(IT_CNT_W + 1) {1'b0}};
    cp_cfg_seg_mask = {IT_SEG_W{1'b0}};
    for (k = 0; k <= CP_SEG_LOG2_MAX; k = k + 1) begin
      if (rg_seg_log2_i == k[IT_CFG_SEG_LOG2_W-1:0]) begin
        cp_cfg_len      = CP_DEPTH >> k;
        cp_cfg_seg_mask = (1 << k) - 1;
      end
    end
  end

  // cp_cfg_len stays 0 for a segment count above SEG_MAX.
  wire cp_cfg_ok = (rg_seg_log2_i <= CP_SEG_LOG2_LIMIT) &&
      ({1'b0, rg_pre_i} + {1'b0, rg_post_i} <= cp_cfg_len) &&
      !(rg_ring_i && rg_seg_log2_i == {IT_CFG_SEG_LOG2_W{1'b0}});

  // ---- qualifier: value/mask on A and C, a bit matching when equal or masked ----
  wire cp_qual_addr = &(~(bs_addr_s1_i ^ rg_qual_addr_i) | rg_qual_addr_mask_i);
  wire cp_qual_ctrl = &(~(bs_ctrl_s1_i ^ rg_qual_c_value_i) | rg_qual_c_mask_i);
  assign cp_qual_o = rg_qual_all_i | (cp_qual_addr & cp_qual_ctrl);

  // ---- step 1: command ----
  wire cp_capturing_q = (cp_state_q == IT_ST_PRE) || (cp_state_q == IT_ST_POST);
  // The register file passes one command per write (ARM, STOP, REARM, TRIG in that
  // order), so at most one of them is present.
  wire cp_arm_ok = cp_arm_ok_q;
  assign cp_cfg_err_o = cp_arm_bad_q;
  wire cp_stop_act = rg_cmd_stop_i & cp_capturing_q;
  wire cp_rearm_act = rg_cmd_rearm_i & (cp_state_q == IT_ST_STOPPED);

  // The segment after the open one, from the flops (for REARM).
  wire [IT_SEG_W-1:0] cp_next_q = (cp_cur_q + 1'b1) & (cp_step_ring_q ? cp_step_seg_mask_q : 4'hF);
  wire cp_next_ok_q = cp_step_ring_q | (cp_cur_q != cp_step_seg_mask_q);

  wire cp_rearm_open = cp_rearm_act & cp_next_ok_q;
  wire cp_fresh1 = cp_arm_ok | cp_rearm_open;
  reg [IT_STATE_W-1:0] cp_state1;
  always @(*) begin
    if (cp_arm_ok) begin
      cp_state1 = IT_ST_PRE;
    end else if (cp_stop_act) begin
      cp_state1 = IT_ST_STOPPED;
    end else if (cp_rearm_act) begin
      cp_state1 = cp_next_ok_q ? IT_ST_PRE : IT_ST_FULL;
    end else begin
      cp_state1 = cp_state_q;
    end
  end
  wire [IT_SEG_W-1:0] cp_cur1 = cp_arm_ok ? {IT_SEG_W{1'b0}} : cp_rearm_open ? cp_next_q : cp_cur_q;
  wire [AW-1:0] cp_off1 = cp_fresh1 ? {AW{1'b0}} : cp_off_q;
  wire [IT_CNT_W-1:0] cp_pre_cnt1 = cp_fresh1 ? {IT_CNT_W{1'b0}} : cp_pre_cnt_q;
  // The first entry after ARM or REARM counts its delta from the command's edge.
  wire cp_dist_restart = cp_arm_ok | cp_rearm_act;
  wire [TS_W-1:0] cp_dist1 = cp_dist_restart ? {TS_W{1'b0}} : cp_dist_q;
  wire cp_gap1 = cp_dist_restart ? 1'b0 : cp_gap_q;

  // The segment after cur1 (for a close in steps 2 and 3).
  wire [IT_SEG_W-1:0] cp_next1 = (cp_cur1 + 1'b1) & (cp_step_ring_q ? cp_step_seg_mask_q : 4'hF);
  wire cp_next1_ok = cp_step_ring_q | (cp_cur1 != cp_step_seg_mask_q);

  // ---- step 2: trigger ----
  wire cp_trigger = tg_trigger_i | rg_cmd_trig_i;
  wire cp_trig_pre = cp_trigger & (cp_state1 == IT_ST_PRE);
  assign cp_missed_o = cp_trigger & ((cp_state1 == IT_ST_POST) || (cp_state1 == IT_ST_FULL));
  wire                  cp_post_zero = cp_step_post_q == {IT_CNT_W{1'b0}};
  wire                  cp_trig_close = cp_trig_pre & cp_post_zero;
  wire                  cp_enter_post = cp_trig_pre & ~cp_post_zero;
  wire                  cp_trig_open = cp_trig_close & cp_next1_ok;
  reg  [IT_STATE_W-1:0] cp_state2;
  always @(*) begin
    if (cp_trig_close) begin
      cp_state2 = cp_next1_ok ? IT_ST_PRE : IT_ST_FULL;
    end else if (cp_enter_post) begin
      cp_state2 = IT_ST_POST;
    end else begin
      cp_state2 = cp_state1;
    end
  end
  wire [IT_SEG_W-1:0] cp_cur2 = cp_trig_open ? cp_next1 : cp_cur1;
  wire [AW-1:0] cp_off2 = cp_trig_open ? {AW{1'b0}} : cp_off1;
  wire [IT_CNT_W-1:0] cp_pre_cnt2 = cp_trig_open ? {IT_CNT_W{1'b0}} : cp_pre_cnt1;
  wire [AW-1:0] cp_trig_off2 = cp_trig_pre ? cp_off1 : cp_trig_off_q;
  wire [IT_CNT_W-1:0] cp_pre_valid2 = cp_trig_pre ? cp_pre_cnt1 : cp_pre_valid_q;
  wire [IT_CNT_W-1:0] cp_post_cnt2 = cp_enter_post ? {IT_CNT_W{1'b0}} : cp_post_cnt_q;
  wire [IT_CNT_W-1:0] cp_post_left2 = cp_enter_post ? cp_step_post_q : cp_post_left_q;
  // The next post-trigger store completes the count.
  wire cp_post_last2 = cp_enter_post ? (cp_step_post_q == CP_CNT_ONE) : (cp_post_left_q == CP_CNT_ONE);

  // ---- step 3: store ----
  wire cp_pre2 = cp_state2 == IT_ST_PRE;
  wire cp_post2 = cp_state2 == IT_ST_POST;
  wire cp_store = (cp_pre2 | cp_post2) & bs_valid_s1_i & cp_qual_o;
  // Segment and offset of this step's store.
  wire [IT_SEG_W-1:0] cp_wr_seg = cp_cur2;
  wire [AW-1:0] cp_wr_off = cp_off2;
  wire cp_store_post = cp_store & cp_post2;
  // A store in POST happens only in the segment of step 1 (cur2 = cur1), so its close
  // advances to next1.
  wire cp_store_close = cp_store_post & cp_post_last2;
  wire cp_store_open = cp_store_close & cp_next1_ok;

  reg [IT_STATE_W-1:0] cp_state_d;
  always @(*) begin
    if (cp_store_close) begin
      cp_state_d = cp_next1_ok ? IT_ST_PRE : IT_ST_FULL;
    end else begin
      cp_state_d = cp_state2;
    end
  end
  wire [IT_SEG_W-1:0] cp_cur_d = cp_store_open ? cp_next1 : cp_cur2;
  wire [AW-1:0] cp_off_inc = (cp_off2 + 1'b1) & cp_step_off_mask_q;
  wire [AW-1:0] cp_off_d = cp_store_open ? {AW{1'b0}} : cp_store ? cp_off_inc : cp_off2;
  wire cp_pre_inc = cp_store & cp_pre2 & (cp_pre_cnt2 != cp_step_pre_q);
  wire [IT_CNT_W-1:0] cp_pre_cnt_d = cp_store_open ? {IT_CNT_W{1'b0}} :
      cp_pre_inc ? cp_pre_cnt2 + 1'b1 : cp_pre_cnt2;
  wire [IT_CNT_W-1:0] cp_post_cnt_d = cp_store_open ? {IT_CNT_W{1'b0}} :
      cp_store_post ? cp_post_cnt2 + 1'b1 : cp_post_cnt2;
  wire [IT_CNT_W-1:0] cp_post_left_d = cp_store_post ? cp_post_left2 - 1'b1 : cp_post_left2;

  // ---- step 4: clocks since the previous stored entry ----
  wire [TS_W-1:0] cp_dist_d = cp_store ? {{(TS_W - 1) {1'b0}}, 1'b1} :
      (cp_dist1 == CP_DIST_MAX) ? CP_DIST_MAX : cp_dist1 + 1'b1;
  wire cp_gap_d = ~cp_store & ((cp_dist1 == CP_DIST_MAX) | cp_gap1);

  // ---- segment close and open ----
  // At most one close per step: STOP closes the open segment, a trigger with POST = 0
  // or the last post-trigger store closes the segment of step 1.
  wire cp_close = cp_stop_act | cp_trig_close | cp_store_close;
  wire [IT_SEG_W-1:0] cp_close_seg = cp_stop_act ? cp_cur_q : cp_cur1;
  wire cp_stop_post = cp_state_q == IT_ST_POST;
  wire cp_close_triggered = cp_stop_act ? cp_stop_post : 1'b1;
  wire [AW-1:0] cp_close_trig_off = cp_stop_act ? (cp_stop_post ? cp_trig_off_q : cp_off_q) :
      cp_trig_close ? cp_off1 : cp_trig_off2;
  wire [IT_CNT_W-1:0] cp_close_pre_valid = cp_stop_act ?
      (cp_stop_post ? cp_pre_valid_q : cp_pre_cnt_q) : cp_trig_close ? cp_pre_cnt1 : cp_pre_valid2;
  wire [IT_CNT_W-1:0] cp_close_post_done = cp_stop_act ?
      (cp_stop_post ? cp_post_cnt_q : {IT_CNT_W{1'b0}}) : cp_trig_close ? {IT_CNT_W{1'b0}} :
      cp_step_post_q;
  // Up to two opens: REARM's, and the advance after a close in step 2 or 3. A close
  // wins over an open or ARM's clear of the same segment.
  wire cp_adv_open = cp_trig_open | cp_store_open;

  genvar gseg;
  generate
    for (gseg = 0; gseg < SEG_MAX; gseg = gseg + 1) begin : g_table
      wire cp_close_hit = cp_close & (cp_close_seg == gseg);
      wire cp_open_hit = (cp_rearm_open & (cp_next_q == gseg)) | (cp_adv_open & (cp_next1 == gseg));

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cp_tb_closed_q[gseg] <= 1'b0;
          cp_tb_touch_q[gseg]  <= 1'b0;
          cp_tb_clear_q[gseg]  <= 1'b0;
        end else begin
          cp_tb_closed_q[gseg] <= cp_close_hit | (cp_tb_closed_q[gseg] & ~cp_arm_ok & ~cp_open_hit);
          cp_tb_touch_q[gseg] <= cp_close_hit | cp_open_hit | cp_arm_ok;
          // The closed record is lost, even when the same step closes the segment
          // again: a read pointer written before this step must not go on into it.
          cp_tb_clear_q[gseg] <= cp_arm_ok | (cp_open_hit & cp_tb_closed_q[gseg]);
        end
      end

      // The fields matter only while the segment is closed, and are loaded when it
      // closes.
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cp_tb_triggered_q[gseg]                    <= 1'b0;
          cp_tb_trig_off_q[gseg*AW+:AW]              <= {AW{1'b0}};
          cp_tb_pre_valid_q[gseg*IT_CNT_W+:IT_CNT_W] <= {IT_CNT_W{1'b0}};
          cp_tb_post_done_q[gseg*IT_CNT_W+:IT_CNT_W] <= {IT_CNT_W{1'b0}};
        end else if (cp_close_hit) begin
          cp_tb_triggered_q[gseg]                    <= cp_close_triggered;
          cp_tb_trig_off_q[gseg*AW+:AW]              <= cp_close_trig_off;
          cp_tb_pre_valid_q[gseg*IT_CNT_W+:IT_CNT_W] <= cp_close_pre_valid;
          cp_tb_post_done_q[gseg*IT_CNT_W+:IT_CNT_W] <= cp_close_post_done;
        end
      end

      wire cp_shown = cp_tb_closed_q[gseg];
      assign cp_tb_triggered_o[gseg] = cp_shown & cp_tb_triggered_q[gseg];
      assign cp_tb_trig_off_o[gseg*IT_CNT_W+:IT_CNT_W] = {
        {(IT_CNT_W - AW) {1'b0}}, cp_tb_trig_off_q[gseg*AW+:AW] & {AW{cp_shown}}
      };
      assign cp_tb_pre_valid_o[gseg*IT_CNT_W+:IT_CNT_W] =
          cp_tb_pre_valid_q[gseg*IT_CNT_W+:IT_CNT_W] & {IT_CNT_W{cp_shown}};
      assign cp_tb_post_done_o[gseg*IT_CNT_W+:IT_CNT_W] =
          cp_tb_post_done_q[gseg*IT_CNT_W+:IT_CNT_W] & {IT_CNT_W{cp_shown}};
    end
  endgenerate

  // ---- RAM write: address s * L + off, L = DEPTH >> SEG_LOG2 ----
  reg     [AW-1:0] cp_wr_base;
  integer          j;
  always @(*) begin
    cp_wr_base = {AW{1'b0}};
    for (j = 0; j <= CP_SEG_LOG2_MAX; j = j + 1) begin
      if (cp_step_seg_log2_q == j[IT_CFG_SEG_LOG2_W-1:0]) begin
        cp_wr_base = {{(AW - IT_SEG_W) {1'b0}}, cp_wr_seg} << (AW - j);
      end
    end
  end

  assign cp_wr_o      = cp_store;
  assign cp_wr_addr_o = cp_wr_base | cp_wr_off;
  assign cp_wr_data_o = {bs_addr_s1_i, bs_data_s1_i, bs_ctrl_s1_i, cp_dist1, cp_gap1};

  // ---- flops ----
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_arm_ok_q  <= 1'b0;
      cp_arm_bad_q <= 1'b0;
    end else begin
      cp_arm_ok_q  <= rg_arm_wr_i & cp_cfg_ok;
      cp_arm_bad_q <= rg_arm_wr_i & ~cp_cfg_ok;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_step_seg_log2_q <= {IT_CFG_SEG_LOG2_W{1'b0}};
      cp_step_ring_q     <= 1'b0;
      cp_step_pre_q      <= {IT_CNT_W{1'b0}};
      cp_step_post_q     <= {IT_CNT_W{1'b0}};
      cp_step_seg_mask_q <= {IT_SEG_W{1'b0}};
      cp_step_off_mask_q <= {AW{1'b1}};
    end else if (rg_arm_wr_i && cp_cfg_ok) begin
      cp_step_seg_log2_q <= rg_seg_log2_i;
      cp_step_ring_q     <= rg_ring_i;
      cp_step_pre_q      <= rg_pre_i;
      cp_step_post_q     <= rg_post_i;
      cp_step_seg_mask_q <= cp_cfg_seg_mask;
      cp_step_off_mask_q <= cp_cfg_len[AW-1:0] - 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_wk_seg_log2_q <= {IT_CFG_SEG_LOG2_W{1'b0}};
    end else if (cp_arm_ok) begin
      cp_wk_seg_log2_q <= cp_step_seg_log2_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_state_q     <= IT_ST_IDLE;
      cp_cur_q       <= {IT_SEG_W{1'b0}};
      cp_off_q       <= {AW{1'b0}};
      cp_pre_cnt_q   <= {IT_CNT_W{1'b0}};
      cp_post_cnt_q  <= {IT_CNT_W{1'b0}};
      cp_post_left_q <= {IT_CNT_W{1'b0}};
      cp_trig_off_q  <= {AW{1'b0}};
      cp_pre_valid_q <= {IT_CNT_W{1'b0}};
      cp_dist_q      <= {TS_W{1'b0}};
      cp_gap_q       <= 1'b0;
    end else begin
      cp_state_q     <= cp_state_d;
      cp_cur_q       <= cp_cur_d;
      cp_off_q       <= cp_off_d;
      cp_pre_cnt_q   <= cp_pre_cnt_d;
      cp_post_cnt_q  <= cp_post_cnt_d;
      cp_post_left_q <= cp_post_left_d;
      cp_trig_off_q  <= cp_trig_off2;
      cp_pre_valid_q <= cp_pre_valid2;
      cp_dist_q      <= cp_dist_d;
      cp_gap_q       <= cp_gap_d;
    end
  end

  assign cp_state_o       = cp_state_q;
  assign cp_cur_seg_o     = cp_cur_q;
  assign cp_wk_seg_log2_o = cp_wk_seg_log2_q;
  assign cp_tb_closed_o   = cp_tb_closed_q;
  assign cp_tb_touch_o    = cp_tb_touch_q;
  assign cp_tb_clear_o    = cp_tb_clear_q;

endmodule
