// imp-watch top level: JTAG and SPI access to a debug register file and NUM_WP
// bus watchpoints that halt the sequencer one clock after the firing cycle, with
// cross-trigger pins and an auxiliary register port for companion blocks.
// Wiring only; every unit and crossing is described in the specification.
module imp_watch #(
    parameter integer        NUM_WP       = 2,
    parameter integer        ADDR_W       = 32,
    parameter integer        DATA_W       = 32,
    parameter integer        CTRL_W       = 5,
    parameter integer        IR_W         = 4,
    parameter         [31:0] IDCODE_VALUE = 32'h2A3B4C5D,
    parameter integer        EXT_BSCAN    = 0
) (
    input  wire              clk_i,
    input  wire              rst_ni,
    // Scan test mode: static, 0 in function (specification, "Clocks and resets")
    input  wire              test_mode_i,
    // JTAG
    input  wire              tck_i,
    input  wire              tms_i,
    input  wire              tdi_i,
    input  wire              trst_ni,
    output wire              tdo_o,
    output wire              tdo_oe_o,
    // SPI, mode 0 slave
    input  wire              spi_sclk_i,
    input  wire              spi_cs_ni,
    input  wire              spi_mosi_i,
    output wire              spi_miso_o,
    output wire              spi_miso_oe_o,
    // Sequencer bus, observed
    input  wire              bus_valid_i,
    input  wire [ADDR_W-1:0] bus_addr_i,
    input  wire [DATA_W-1:0] bus_data_i,
    input  wire [CTRL_W-1:0] bus_ctrl_i,
    input  wire [NUM_WP-1:0] bus_extern_i,
    // Halt and debug outputs
    output wire              break_o,
    output wire              freeze_o,
    output wire              dbgack_o,
    output wire              intdis_o,
    output wire              monitor_irq_o,
    // Mailbox, chip side
    output wire [      31:0] mbox_h2c_data_o,
    output wire              mbox_h2c_valid_o,
    input  wire              mbox_h2c_ready_i,
    input  wire [      31:0] mbox_c2h_data_i,
    input  wire              mbox_c2h_valid_i,
    output wire              mbox_c2h_ready_o,
    // Cross-trigger: a pulse per watchpoint fire, and an external halt request
    output wire [NUM_WP-1:0] trig_o,
    input  wire              ext_halt_i,
    // Auxiliary register port (AUX_DATA accesses)
    output wire              aux_valid_o,
    output wire              aux_write_o,
    output wire [       7:0] aux_addr_o,
    output wire [      31:0] aux_wdata_o,
    input  wire [      31:0] aux_rdata_i
);
  `include "imp_watch_defs.vh"

  // IR_W and CTRL_W are fixed by the opcodes and the control-value layout, and the
  // bus fields fit the 32-bit record data; any other value stops elaboration on a
  // module that does not exist.
  generate
    if (IR_W != IW_IR_W || CTRL_W != IW_BUS_NTRANS + 1 || NUM_WP < 1 || NUM_WP > IW_WP_MAX ||
        ADDR_W < 1 || ADDR_W > IW_REC_DATA_W || DATA_W < 1 || DATA_W > IW_REC_DATA_W)
    begin : g_unsupported_parameter
      iw_unsupported_parameter u_unsupported_parameter ();
    end
  endgenerate

  // System reset, released on clk_i.
  wire                      sys_rst_n;

  // TAP controller decodes.
  wire                      tf_reset;
  wire                      tf_capture_dr;
  wire                      tf_shift_dr;
  wire                      tf_update_dr;
  wire                      tf_capture_ir;
  wire                      tf_shift_ir;
  wire                      tf_update_ir;

  // TAP registers to and from the request channel.
  wire [      IW_REC_W-1:0] tr_record;
  wire                      tr_launch;
  wire                      tr_overrun;
  wire                      tr_len_err;
  wire                      tr_window;
  wire                      jc_ready;
  wire                      jc_req;
  wire [      IW_PAY_W-1:0] jc_payload;
  wire                      jc_ack;
  wire [      IW_RSP_W-1:0] js_rsp;

  // JTAG access, system side.
  wire                      js_acc_valid;
  wire                      js_acc_write;
  wire [     IW_ADDR_W-1:0] js_acc_addr;
  wire [              31:0] js_acc_wdata;
  wire                      js_active;
  wire                      js_len_err;
  wire                      js_overrun;

  // SPI.
  wire                      spi_frame_rst_n;
  wire [IW_SPI_FRAME_W-1:0] ss_frame;
  wire [IW_SPI_COUNT_W-1:0] ss_count;
  wire [IW_SPI_FRAME_W-1:0] sp_rsp;
  wire                      sp_req;
  wire                      sp_write;
  wire [     IW_ADDR_W-1:0] sp_addr;
  wire [              31:0] sp_wdata;
  wire                      sp_frame_active;
  wire                      sp_frame_err;

  // Arbitrated register access.
  wire                      ha_acc_valid;
  wire                      ha_acc_write;
  wire [     IW_ADDR_W-1:0] ha_acc_addr;
  wire [              31:0] ha_acc_wdata;
  wire                      ha_spi_grant;
  wire                      ha_spi_refuse;
  wire [              31:0] dr_rdata;

  // Register file to watchpoints, halt control and mailbox.
  wire [     IW_CTRL_W-1:0] dr_ctrl_q;
  wire [     IW_CTRL_W-1:0] dr_ctrl_d;
  wire [        NUM_WP-1:0] dr_wp_cause_clr;
  wire                      dr_req_cause_clr;
  wire                      dr_ext_cause_clr;
  wire [        NUM_WP-1:0] dr_mon_clr;
  wire [        NUM_WP-1:0] dr_wp_wr_en;
  wire [   IW_WP_SEL_W-1:0] dr_wp_sel;
  wire [              31:0] dr_wp_wdata;
  wire                      dr_mb_push;
  wire                      dr_mb_pop;
  wire [              31:0] dr_mb_wdata;
  wire [               1:0] dr_mb_flag_clr;
  wire [     NUM_WP*32-1:0] wp_rdata;

  // Bus sample stage and hits.
  wire                      bs_valid_s1;
  wire [        ADDR_W-1:0] bs_addr_s1;
  wire [        DATA_W-1:0] bs_data_s1;
  wire [        CTRL_W-1:0] bs_ctrl_s1;
  wire [        NUM_WP-1:0] bs_extern_s1;
  wire                      bs_ext_halt_s1;
  wire [        NUM_WP-1:0] wp_fire_s1;
  wire [      2*NUM_WP-1:0] wp_action;
  // Match and chain latch of each watchpoint, RANGE and CHAIN of the one below it;
  // watchpoint 0's feed nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_WP-1:0] wp_hit_s1;
  wire [        NUM_WP-1:0] wp_chain;
  /* verilator lint_on UNUSEDSIGNAL */

  // Halt state.
  wire [        NUM_WP-1:0] hc_wp_cause;
  wire                      hc_req_cause;
  wire                      hc_ext_cause;
  wire [        NUM_WP-1:0] hc_mon_event;
  wire                      hc_halted;
  wire                      hc_halt_rise;
  wire                      hc_capture;
  wire                      hc_release;
  wire [        NUM_WP-1:0] hc_hit;
  wire                      hc_ext_hit;

  // Mailbox state.
  wire                      mb_h2c_full;
  wire                      mb_c2h_full;
  wire                      mb_h2c_overflow;
  wire                      mb_c2h_empty_read;
  wire [              31:0] mb_c2h_data;

  iw_rst_sync u_sys_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (sys_rst_n)
  );

  iw_tap_fsm u_tap_fsm (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tf_reset_o     (tf_reset),
      .tf_capture_dr_o(tf_capture_dr),
      .tf_shift_dr_o  (tf_shift_dr),
      .tf_update_dr_o (tf_update_dr),
      .tf_capture_ir_o(tf_capture_ir),
      .tf_shift_ir_o  (tf_shift_ir),
      .tf_update_ir_o (tf_update_ir)
  );

  iw_tap_regs #(
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_tap_regs (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tdi_i          (tdi_i),
      .tf_reset_i     (tf_reset),
      .tf_capture_dr_i(tf_capture_dr),
      .tf_shift_dr_i  (tf_shift_dr),
      .tf_update_dr_i (tf_update_dr),
      .tf_capture_ir_i(tf_capture_ir),
      .tf_shift_ir_i  (tf_shift_ir),
      .tf_update_ir_i (tf_update_ir),
      .jc_ready_i     (jc_ready),
      .js_rsp_i       (js_rsp),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe_o),
      .tr_record_o    (tr_record),
      .tr_launch_o    (tr_launch),
      .tr_overrun_o   (tr_overrun),
      .tr_len_err_o   (tr_len_err),
      .tr_window_o    (tr_window)
  );

  iw_jchan_tck u_jchan_tck (
      .tck_i       (tck_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .tr_record_i (tr_record),
      .tr_launch_i (tr_launch),
      .tr_overrun_i(tr_overrun),
      .tr_len_err_i(tr_len_err),
      .tr_window_i (tr_window),
      .jc_ack_i    (jc_ack),
      .jc_req_o    (jc_req),
      .jc_payload_o(jc_payload),
      .jc_ready_o  (jc_ready)
  );

  iw_jchan_sys u_jchan_sys (
      .clk_i         (clk_i),
      .rst_ni        (sys_rst_n),
      .jc_req_i      (jc_req),
      .jc_payload_i  (jc_payload),
      .tr_window_i   (tr_window),
      .dr_rdata_i    (dr_rdata),
      .jc_ack_o      (jc_ack),
      .js_rsp_o      (js_rsp),
      .js_acc_valid_o(js_acc_valid),
      .js_acc_write_o(js_acc_write),
      .js_acc_addr_o (js_acc_addr),
      .js_acc_wdata_o(js_acc_wdata),
      .js_active_o   (js_active),
      .js_len_err_o  (js_len_err),
      .js_overrun_o  (js_overrun)
  );

  iw_spi_shift u_spi_shift (
      .spi_sclk_i      (spi_sclk_i),
      .spi_cs_ni       (spi_cs_ni),
      .spi_mosi_i      (spi_mosi_i),
      .spi_frame_rst_ni(spi_frame_rst_n),
      .sp_rsp_i        (sp_rsp),
      .spi_miso_o      (spi_miso_o),
      .spi_miso_oe_o   (spi_miso_oe_o),
      .ss_frame_o      (ss_frame),
      .ss_count_o      (ss_count)
  );

  iw_spi_port u_spi_port (
      .clk_i            (clk_i),
      .rst_ni           (sys_rst_n),
      .test_mode_i      (test_mode_i),
      .spi_cs_ni        (spi_cs_ni),
      .ss_frame_i       (ss_frame),
      .ss_count_i       (ss_count),
      .ha_spi_grant_i   (ha_spi_grant),
      .dr_rdata_i       (dr_rdata),
      .spi_frame_rst_no (spi_frame_rst_n),
      .sp_rsp_o         (sp_rsp),
      .sp_req_o         (sp_req),
      .sp_write_o       (sp_write),
      .sp_addr_o        (sp_addr),
      .sp_wdata_o       (sp_wdata),
      .sp_frame_active_o(sp_frame_active),
      .sp_frame_err_o   (sp_frame_err)
  );

  iw_host_arb u_host_arb (
      .clk_i            (clk_i),
      .rst_ni           (sys_rst_n),
      .js_acc_valid_i   (js_acc_valid),
      .js_acc_write_i   (js_acc_write),
      .js_acc_addr_i    (js_acc_addr),
      .js_acc_wdata_i   (js_acc_wdata),
      .js_active_i      (js_active),
      .sp_req_i         (sp_req),
      .sp_write_i       (sp_write),
      .sp_addr_i        (sp_addr),
      .sp_wdata_i       (sp_wdata),
      .sp_frame_active_i(sp_frame_active),
      .ha_acc_valid_o   (ha_acc_valid),
      .ha_acc_write_o   (ha_acc_write),
      .ha_acc_addr_o    (ha_acc_addr),
      .ha_acc_wdata_o   (ha_acc_wdata),
      .ha_spi_grant_o   (ha_spi_grant),
      .ha_spi_refuse_o  (ha_spi_refuse)
  );

  iw_dbg_regs #(
      .NUM_WP   (NUM_WP),
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .CTRL_W   (CTRL_W),
      .EXT_BSCAN(EXT_BSCAN)
  ) u_dbg_regs (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_n),
      .ha_acc_valid_i     (ha_acc_valid),
      .ha_acc_write_i     (ha_acc_write),
      .ha_acc_addr_i      (ha_acc_addr),
      .ha_acc_wdata_i     (ha_acc_wdata),
      .js_len_err_i       (js_len_err),
      .js_overrun_i       (js_overrun),
      .sp_frame_err_i     (sp_frame_err),
      .ha_spi_refuse_i    (ha_spi_refuse),
      .hc_wp_cause_i      (hc_wp_cause),
      .hc_req_cause_i     (hc_req_cause),
      .hc_ext_cause_i     (hc_ext_cause),
      .hc_mon_event_i     (hc_mon_event),
      .hc_halted_i        (hc_halted),
      .hc_dbgack_i        (dbgack_o),
      .hc_intdis_i        (intdis_o),
      .hc_capture_i       (hc_capture),
      .hc_release_i       (hc_release),
      .hc_hit_i           (hc_hit),
      .hc_ext_hit_i       (hc_ext_hit),
      .bs_addr_s1_i       (bs_addr_s1),
      .bs_data_s1_i       (bs_data_s1),
      .bs_ctrl_s1_i       (bs_ctrl_s1),
      .bs_extern_s1_i     (bs_extern_s1),
      .wp_rdata_i         (wp_rdata),
      .mb_h2c_full_i      (mb_h2c_full),
      .mb_c2h_full_i      (mb_c2h_full),
      .mb_h2c_overflow_i  (mb_h2c_overflow),
      .mb_c2h_empty_read_i(mb_c2h_empty_read),
      .mb_c2h_data_i      (mb_c2h_data),
      .aux_rdata_i        (aux_rdata_i),
      .dr_rdata_o         (dr_rdata),
      .dr_ctrl_q_o        (dr_ctrl_q),
      .dr_ctrl_d_o        (dr_ctrl_d),
      .dr_wp_cause_clr_o  (dr_wp_cause_clr),
      .dr_req_cause_clr_o (dr_req_cause_clr),
      .dr_ext_cause_clr_o (dr_ext_cause_clr),
      .dr_mon_clr_o       (dr_mon_clr),
      .dr_wp_wr_en_o      (dr_wp_wr_en),
      .dr_wp_sel_o        (dr_wp_sel),
      .dr_wp_wdata_o      (dr_wp_wdata),
      .dr_mb_push_o       (dr_mb_push),
      .dr_mb_pop_o        (dr_mb_pop),
      .dr_mb_wdata_o      (dr_mb_wdata),
      .dr_mb_flag_clr_o   (dr_mb_flag_clr),
      .dr_aux_valid_o     (aux_valid_o),
      .dr_aux_write_o     (aux_write_o),
      .dr_aux_addr_o      (aux_addr_o),
      .dr_aux_wdata_o     (aux_wdata_o)
  );

  iw_bus_sample #(
      .NUM_WP(NUM_WP),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .CTRL_W(CTRL_W)
  ) u_bus_sample (
      .clk_i           (clk_i),
      .rst_ni          (sys_rst_n),
      .bus_valid_i     (bus_valid_i),
      .bus_addr_i      (bus_addr_i),
      .bus_data_i      (bus_data_i),
      .bus_ctrl_i      (bus_ctrl_i),
      .bus_extern_i    (bus_extern_i),
      .ext_halt_i      (ext_halt_i),
      .bs_valid_s1_o   (bs_valid_s1),
      .bs_ext_halt_s1_o(bs_ext_halt_s1),
      .bs_addr_s1_o    (bs_addr_s1),
      .bs_data_s1_o    (bs_data_s1),
      .bs_ctrl_s1_o    (bs_ctrl_s1),
      .bs_extern_s1_o  (bs_extern_s1)
  );

  // Watchpoint n takes RANGE (match) and CHAIN (latch) from watchpoint n+1 and the
  // dependent's fire from watchpoint n-1; the ends of the row take 0.
  genvar wp_index;
  generate
    for (wp_index = 0; wp_index < NUM_WP; wp_index = wp_index + 1) begin : g_wp
      wire wp_range_in;
      wire wp_chain_in;
      wire wp_dep_fire_in;

      if (wp_index == NUM_WP - 1) begin : g_last
        assign wp_range_in = 1'b0;
        assign wp_chain_in = 1'b0;
      end else begin : g_next
        assign wp_range_in = wp_hit_s1[wp_index+1];
        assign wp_chain_in = wp_chain[wp_index+1];
      end

      if (wp_index == 0) begin : g_first
        assign wp_dep_fire_in = 1'b0;
      end else begin : g_prev
        assign wp_dep_fire_in = wp_fire_s1[wp_index-1];
      end

      iw_wp_unit #(
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W),
          .CTRL_W(CTRL_W)
      ) u_wp_unit (
          .clk_i         (clk_i),
          .rst_ni        (sys_rst_n),
          .dr_wp_wr_en_i (dr_wp_wr_en[wp_index]),
          .dr_wp_sel_i   (dr_wp_sel),
          .dr_wp_wdata_i (dr_wp_wdata),
          .dr_disable_i  (dr_ctrl_q[IW_CTRL_DISABLE]),
          .bs_valid_s1_i (bs_valid_s1),
          .bs_addr_s1_i  (bs_addr_s1),
          .bs_data_s1_i  (bs_data_s1),
          .bs_ctrl_s1_i  (bs_ctrl_s1),
          .bs_extern_s1_i(bs_extern_s1[wp_index]),
          .hc_halted_i   (hc_halted),
          .hc_halt_rise_i(hc_halt_rise),
          .wp_range_i    (wp_range_in),
          .wp_chain_i    (wp_chain_in),
          .wp_dep_fire_i (wp_dep_fire_in),
          .wp_rdata_o    (wp_rdata[wp_index*32+:32]),
          .wp_hit_s1_o   (wp_hit_s1[wp_index]),
          .wp_fire_s1_o  (wp_fire_s1[wp_index]),
          .wp_chain_o    (wp_chain[wp_index]),
          .wp_action_o   (wp_action[2*wp_index+:2])
      );
    end
  endgenerate

  iw_halt_ctrl #(
      .NUM_WP(NUM_WP)
  ) u_halt_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (sys_rst_n),
      .wp_fire_s1_i      (wp_fire_s1),
      .wp_action_i       (wp_action),
      .bs_ext_halt_s1_i  (bs_ext_halt_s1),
      .dr_ctrl_q_i       (dr_ctrl_q),
      .dr_ctrl_d_i       (dr_ctrl_d),
      .dr_wp_cause_clr_i (dr_wp_cause_clr),
      .dr_req_cause_clr_i(dr_req_cause_clr),
      .dr_ext_cause_clr_i(dr_ext_cause_clr),
      .dr_mon_clr_i      (dr_mon_clr),
      .break_o           (break_o),
      .freeze_o          (freeze_o),
      .dbgack_o          (dbgack_o),
      .intdis_o          (intdis_o),
      .monitor_irq_o     (monitor_irq_o),
      .trig_o            (trig_o),
      .hc_wp_cause_o     (hc_wp_cause),
      .hc_req_cause_o    (hc_req_cause),
      .hc_ext_cause_o    (hc_ext_cause),
      .hc_mon_event_o    (hc_mon_event),
      .hc_halted_o       (hc_halted),
      .hc_halt_rise_o    (hc_halt_rise),
      .hc_capture_o      (hc_capture),
      .hc_release_o      (hc_release),
      .hc_hit_o          (hc_hit),
      .hc_ext_hit_o      (hc_ext_hit)
  );

  iw_mailbox u_mailbox (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_n),
      .dr_mb_push_i       (dr_mb_push),
      .dr_mb_pop_i        (dr_mb_pop),
      .dr_mb_wdata_i      (dr_mb_wdata),
      .dr_mb_flag_clr_i   (dr_mb_flag_clr),
      .mbox_h2c_ready_i   (mbox_h2c_ready_i),
      .mbox_c2h_data_i    (mbox_c2h_data_i),
      .mbox_c2h_valid_i   (mbox_c2h_valid_i),
      .mbox_h2c_data_o    (mbox_h2c_data_o),
      .mbox_h2c_valid_o   (mbox_h2c_valid_o),
      .mbox_c2h_ready_o   (mbox_c2h_ready_o),
      .mb_h2c_full_o      (mb_h2c_full),
      .mb_c2h_full_o      (mb_c2h_full),
      .mb_h2c_overflow_o  (mb_h2c_overflow),
      .mb_c2h_empty_read_o(mb_c2h_empty_read),
      .mb_c2h_data_o      (mb_c2h_data)
  );

endmodule
