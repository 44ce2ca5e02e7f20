// imp_trace top level: a bus trace buffer that records qualified sequencer bus cycles
// into a one-port RAM split into segments, one trigger closing each segment, read over
// a register port of the shape of imp-watch's auxiliary port. Wiring only.
module imp_trace #(
    parameter integer DEPTH   = 2048,
    parameter integer SEG_MAX = 8,
    parameter integer TS_W    = 8
) (
    input  wire        clk_i,
    input  wire        rst_ni,
    // Scan test mode: static, 0 in function
    input  wire        test_mode_i,
    // Sequencer bus, observed
    input  wire        bus_valid_i,
    input  wire [31:0] bus_addr_i,
    input  wire [31:0] bus_data_i,
    input  wire [ 4:0] bus_ctrl_i,
    // Trigger sources: imp-watch's break_o and trig_o, and an asynchronous pin
    input  wire        trig_break_i,
    input  wire [ 2:0] trig_wp_i,
    input  wire        trig_pin_i,
    // Register port
    input  wire        reg_valid_i,
    input  wire        reg_write_i,
    input  wire [ 7:0] reg_addr_i,
    input  wire [31:0] reg_wdata_i,
    output wire [31:0] reg_rdata_o
);
  `include "imp_trace_defs.vh"

  localparam integer AW = $clog2(DEPTH);
  localparam integer ENTRY_W = IT_A_W + IT_D_W + IT_C_W + TS_W + 1;

  // DEPTH a power of 2 from 16 to 32768 and at least two entries per segment, SEG_MAX a
  // power of 2 up to 16, TS_W 1 to 16; any other value stops elaboration on a module
  // that does not exist.
  generate
    if (DEPTH < 16 || DEPTH > 32768 || (1 << AW) != DEPTH || SEG_MAX < 1 ||
        SEG_MAX > IT_SEG_LIMIT || (1 << $clog2(
            SEG_MAX
        )) != SEG_MAX || DEPTH < 2 * SEG_MAX || TS_W < 1 ||
            TS_W > 16) begin : g_unsupported_parameter
      it_unsupported_parameter u_unsupported_parameter ();
    end
  endgenerate

  wire                         sys_rst_n;

  wire                         bs_valid_s1;
  wire [           IT_A_W-1:0] bs_addr_s1;
  wire [           IT_D_W-1:0] bs_data_s1;
  wire [           IT_C_W-1:0] bs_ctrl_s1;

  // Observed by the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    IT_TRIG_SRC_W-1:0] tg_rise;
  wire                         cp_qual;
  wire                         ro_held;
  wire [                  1:0] ro_word_idx;
  wire [           IT_CNT_W:0] ro_len;
  wire [          ENTRY_W-1:0] ro_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         tg_trigger;

  wire                         rg_arm_wr;
  wire                         rg_cmd_stop;
  wire                         rg_cmd_rearm;
  wire                         rg_cmd_trig;
  wire [IT_CFG_SEG_LOG2_W-1:0] rg_seg_log2;
  wire                         rg_ring;
  wire [         IT_CNT_W-1:0] rg_pre;
  wire [         IT_CNT_W-1:0] rg_post;
  wire [    IT_TRIG_SRC_W-1:0] rg_trig_sel;
  wire                         rg_qual_all;
  wire [           IT_C_W-1:0] rg_qual_c_value;
  wire [           IT_C_W-1:0] rg_qual_c_mask;
  wire [           IT_A_W-1:0] rg_qual_addr;
  wire [           IT_A_W-1:0] rg_qual_addr_mask;
  wire                         rg_ptr_wr;
  wire [         IT_SEG_W-1:0] rg_ptr_seg;
  wire [         IT_CNT_W-1:0] rg_ptr_index;
  wire                         rg_pop;

  wire                         cp_wr;
  wire [               AW-1:0] cp_wr_addr;
  wire [          ENTRY_W-1:0] cp_wr_data;
  wire [       IT_STATE_W-1:0] cp_state;
  wire [         IT_SEG_W-1:0] cp_cur_seg;
  wire                         cp_cfg_err;
  wire                         cp_missed;
  wire [IT_CFG_SEG_LOG2_W-1:0] cp_wk_seg_log2;
  wire [          SEG_MAX-1:0] cp_tb_closed;
  wire [          SEG_MAX-1:0] cp_tb_triggered;
  wire [ SEG_MAX*IT_CNT_W-1:0] cp_tb_trig_off;
  wire [ SEG_MAX*IT_CNT_W-1:0] cp_tb_pre_valid;
  wire [ SEG_MAX*IT_CNT_W-1:0] cp_tb_post_done;
  wire [          SEG_MAX-1:0] cp_tb_touch;
  wire [          SEG_MAX-1:0] cp_tb_clear;

  wire                         ro_rd_req;
  wire [               AW-1:0] ro_rd_addr;
  wire                         ro_ready;
  wire                         ro_end;
  wire [         IT_SEG_W-1:0] ro_ptr_seg;
  wire [         IT_CNT_W-1:0] ro_ptr_index;
  wire [                 31:0] ro_word;

  wire                         ar_rd_grant;
  wire                         ar_ce_q;
  wire                         ar_we_q;
  wire [               AW-1:0] ar_addr_q;
  wire [          ENTRY_W-1:0] ar_wdata_q;
  wire [          ENTRY_W-1:0] ram_rdata;

  iw_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (sys_rst_n)
  );

  it_bus_sample u_bus_sample (
      .clk_i        (clk_i),
      .rst_ni       (sys_rst_n),
      .bus_valid_i  (bus_valid_i),
      .bus_addr_i   (bus_addr_i),
      .bus_data_i   (bus_data_i),
      .bus_ctrl_i   (bus_ctrl_i),
      .bs_valid_s1_o(bs_valid_s1),
      .bs_addr_s1_o (bs_addr_s1),
      .bs_data_s1_o (bs_data_s1),
      .bs_ctrl_s1_o (bs_ctrl_s1)
  );

  it_trig u_trig (
      .clk_i        (clk_i),
      .rst_ni       (sys_rst_n),
      .trig_break_i (trig_break_i),
      .trig_wp_i    (trig_wp_i),
      .trig_pin_i   (trig_pin_i),
      .rg_trig_sel_i(rg_trig_sel),
      .tg_rise_o    (tg_rise),
      .tg_trigger_o (tg_trigger)
  );

  it_regs #(
      .DEPTH  (DEPTH),
      .SEG_MAX(SEG_MAX),
      .TS_W   (TS_W)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_n),
      .reg_valid_i        (reg_valid_i),
      .reg_write_i        (reg_write_i),
      .reg_addr_i         (reg_addr_i),
      .reg_wdata_i        (reg_wdata_i),
      .reg_rdata_o        (reg_rdata_o),
      .cp_state_i         (cp_state),
      .cp_cur_seg_i       (cp_cur_seg),
      .cp_cfg_err_i       (cp_cfg_err),
      .cp_missed_i        (cp_missed),
      .cp_tb_closed_i     (cp_tb_closed),
      .cp_tb_triggered_i  (cp_tb_triggered),
      .cp_tb_trig_off_i   (cp_tb_trig_off),
      .cp_tb_pre_valid_i  (cp_tb_pre_valid),
      .cp_tb_post_done_i  (cp_tb_post_done),
      .ro_ready_i         (ro_ready),
      .ro_end_i           (ro_end),
      .ro_ptr_seg_i       (ro_ptr_seg),
      .ro_ptr_index_i     (ro_ptr_index),
      .ro_word_i          (ro_word),
      .rg_arm_wr_o        (rg_arm_wr),
      .rg_cmd_stop_o      (rg_cmd_stop),
      .rg_cmd_rearm_o     (rg_cmd_rearm),
      .rg_cmd_trig_o      (rg_cmd_trig),
      .rg_seg_log2_o      (rg_seg_log2),
      .rg_ring_o          (rg_ring),
      .rg_pre_o           (rg_pre),
      .rg_post_o          (rg_post),
      .rg_trig_sel_o      (rg_trig_sel),
      .rg_qual_all_o      (rg_qual_all),
      .rg_qual_c_value_o  (rg_qual_c_value),
      .rg_qual_c_mask_o   (rg_qual_c_mask),
      .rg_qual_addr_o     (rg_qual_addr),
      .rg_qual_addr_mask_o(rg_qual_addr_mask),
      .rg_ptr_wr_o        (rg_ptr_wr),
      .rg_ptr_seg_o       (rg_ptr_seg),
      .rg_ptr_index_o     (rg_ptr_index),
      .rg_pop_o           (rg_pop)
  );

  it_capture #(
      .DEPTH  (DEPTH),
      .SEG_MAX(SEG_MAX),
      .TS_W   (TS_W),
      .AW     (AW),
      .ENTRY_W(ENTRY_W)
  ) u_capture (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_n),
      .bs_valid_s1_i      (bs_valid_s1),
      .bs_addr_s1_i       (bs_addr_s1),
      .bs_data_s1_i       (bs_data_s1),
      .bs_ctrl_s1_i       (bs_ctrl_s1),
      .tg_trigger_i       (tg_trigger),
      .rg_arm_wr_i        (rg_arm_wr),
      .rg_cmd_stop_i      (rg_cmd_stop),
      .rg_cmd_rearm_i     (rg_cmd_rearm),
      .rg_cmd_trig_i      (rg_cmd_trig),
      .rg_seg_log2_i      (rg_seg_log2),
      .rg_ring_i          (rg_ring),
      .rg_pre_i           (rg_pre),
      .rg_post_i          (rg_post),
      .rg_qual_all_i      (rg_qual_all),
      .rg_qual_c_value_i  (rg_qual_c_value),
      .rg_qual_c_mask_i   (rg_qual_c_mask),
      .rg_qual_addr_i     (rg_qual_addr),
      .rg_qual_addr_mask_i(rg_qual_addr_mask),
      .cp_wr_o            (cp_wr),
      .cp_wr_addr_o       (cp_wr_addr),
      .cp_wr_data_o       (cp_wr_data),
      .cp_state_o         (cp_state),
      .cp_cur_seg_o       (cp_cur_seg),
      .cp_cfg_err_o       (cp_cfg_err),
      .cp_missed_o        (cp_missed),
      .cp_wk_seg_log2_o   (cp_wk_seg_log2),
      .cp_tb_closed_o     (cp_tb_closed),
      .cp_tb_triggered_o  (cp_tb_triggered),
      .cp_tb_trig_off_o   (cp_tb_trig_off),
      .cp_tb_pre_valid_o  (cp_tb_pre_valid),
      .cp_tb_post_done_o  (cp_tb_post_done),
      .cp_tb_touch_o      (cp_tb_touch),
      .cp_tb_clear_o      (cp_tb_clear),
      .cp_qual_o          (cp_qual)
  );

  it_readout #(
      .SEG_MAX(SEG_MAX),
      .TS_W   (TS_W),
      .AW     (AW),
      .ENTRY_W(ENTRY_W)
  ) u_readout (
      .clk_i            (clk_i),
      .rst_ni           (sys_rst_n),
      .rg_ptr_wr_i      (rg_ptr_wr),
      .rg_ptr_seg_i     (rg_ptr_seg),
      .rg_ptr_index_i   (rg_ptr_index),
      .rg_pop_i         (rg_pop),
      .cp_tb_closed_i   (cp_tb_closed),
      .cp_tb_trig_off_i (cp_tb_trig_off),
      .cp_tb_pre_valid_i(cp_tb_pre_valid),
      .cp_tb_post_done_i(cp_tb_post_done),
      .cp_tb_touch_i    (cp_tb_touch),
      .cp_tb_clear_i    (cp_tb_clear),
      .cp_wk_seg_log2_i (cp_wk_seg_log2),
      .ar_rd_grant_i    (ar_rd_grant),
      .ram_rdata_i      (ram_rdata),
      .ro_rd_req_o      (ro_rd_req),
      .ro_rd_addr_o     (ro_rd_addr),
      .ro_ready_o       (ro_ready),
      .ro_end_o         (ro_end),
      .ro_held_o        (ro_held),
      .ro_word_idx_o    (ro_word_idx),
      .ro_ptr_seg_o     (ro_ptr_seg),
      .ro_ptr_index_o   (ro_ptr_index),
      .ro_word_o        (ro_word),
      .ro_entry_o       (ro_entry),
      .ro_len_o         (ro_len)
  );

  it_ram_arb #(
      .AW     (AW),
      .ENTRY_W(ENTRY_W)
  ) u_ram_arb (
      .clk_i        (clk_i),
      .rst_ni       (sys_rst_n),
      .cp_wr_i      (cp_wr),
      .cp_wr_addr_i (cp_wr_addr),
      .cp_wr_data_i (cp_wr_data),
      .ro_rd_req_i  (ro_rd_req),
      .ro_rd_addr_i (ro_rd_addr),
      .ar_rd_grant_o(ar_rd_grant),
      .ar_ce_q_o    (ar_ce_q),
      .ar_we_q_o    (ar_we_q),
      .ar_addr_q_o  (ar_addr_q),
      .ar_wdata_q_o (ar_wdata_q)
  );

  it_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W),
      .AW   (AW)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ar_ce_q),
      .we_i   (ar_we_q),
      .addr_i (ar_addr_q),
      .wdata_i(ar_wdata_q),
      .rdata_o(ram_rdata)
  );

endmodule
