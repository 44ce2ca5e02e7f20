// System-domain core of imp-watch, wired as the top level wires it, with the JTAG and
// SPI sides of the host arbiter driven from the testbench (no crossings, no reset
// synchronizer). Bus ports are 32 bits wide; the low ADDR_W/DATA_W/NUM_WP bits are used.
// Watchpoint n takes RANGE and CHAIN from watchpoint n+1 (0 for the highest) and the
// dependent fire from watchpoint n-1 (0 for watchpoint 0), as "Match" and "Chain latch"
// of the specification say.
module tb_sysside #(
    parameter integer NUM_WP    = 2,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 32,
    parameter integer EXT_BSCAN = 0
) (
    input  wire        clk_i,
    input  wire        rst_ni,
    // JTAG side, as iw_jchan_sys presents it
    input  wire        js_acc_valid_i,
    input  wire        js_acc_write_i,
    input  wire [ 4:0] js_acc_addr_i,
    input  wire [31:0] js_acc_wdata_i,
    input  wire        js_active_i,
    input  wire        js_len_err_i,
    input  wire        js_overrun_i,
    // SPI side, as iw_spi_port presents it
    input  wire        sp_req_i,
    input  wire        sp_write_i,
    input  wire [ 4:0] sp_addr_i,
    input  wire [31:0] sp_wdata_i,
    input  wire        sp_frame_active_i,
    input  wire        sp_frame_err_i,
    // Sequencer bus
    input  wire        bus_valid_i,
    input  wire [31:0] bus_addr_i,
    input  wire [31:0] bus_data_i,
    input  wire [ 4:0] bus_ctrl_i,
    input  wire [ 2:0] bus_extern_i,
    input  wire        ext_halt_i,
    // Halt and debug outputs
    output wire        break_o,
    output wire        freeze_o,
    output wire        dbgack_o,
    output wire        intdis_o,
    output wire        monitor_irq_o,
    output wire [ 2:0] trig_o,
    // Auxiliary register port
    output wire        aux_valid_o,
    output wire        aux_write_o,
    output wire [ 7:0] aux_addr_o,
    output wire [31:0] aux_wdata_o,
    input  wire [31:0] aux_rdata_i,
    // Mailbox, chip side
    output wire [31:0] mbox_h2c_data_o,
    output wire        mbox_h2c_valid_o,
    input  wire        mbox_h2c_ready_i,
    input  wire [31:0] mbox_c2h_data_i,
    input  wire        mbox_c2h_valid_i,
    output wire        mbox_c2h_ready_o,
    // Observation: arbitrated access, its read data, the SPI verdict, the build's sizes
    output wire        ha_acc_valid_o,
    output wire        ha_acc_write_o,
    output wire [ 4:0] ha_acc_addr_o,
    output wire [31:0] ha_acc_wdata_o,
    output wire        ha_spi_grant_o,
    output wire        ha_spi_refuse_o,
    output wire [31:0] dr_rdata_o,
    output wire [ 7:0] num_wp_o,
    output wire [ 7:0] addr_w_o,
    output wire [ 7:0] data_w_o,
    output wire        ext_bscan_o
);
  `include "imp_watch_defs.vh"

  localparam integer CTRL_W = 5;

  assign num_wp_o    = NUM_WP[7:0];
  assign addr_w_o    = ADDR_W[7:0];
  assign data_w_o    = DATA_W[7:0];
  assign ext_bscan_o = EXT_BSCAN != 0;

  wire                   ha_acc_valid;
  wire                   ha_acc_write;
  wire [  IW_ADDR_W-1:0] ha_acc_addr;
  wire [           31:0] ha_acc_wdata;
  wire                   ha_spi_grant;
  wire                   ha_spi_refuse;
  wire [           31:0] dr_rdata;

  wire [  IW_CTRL_W-1:0] dr_ctrl_q;
  wire [  IW_CTRL_W-1:0] dr_ctrl_d;
  wire [     NUM_WP-1:0] dr_wp_cause_clr;
  wire                   dr_req_cause_clr;
  wire                   dr_ext_cause_clr;
  wire [     NUM_WP-1:0] dr_mon_clr;
  wire [     NUM_WP-1:0] dr_wp_wr_en;
  wire [IW_WP_SEL_W-1:0] dr_wp_sel;
  wire [           31:0] dr_wp_wdata;
  wire                   dr_mb_push;
  wire                   dr_mb_pop;
  wire [           31:0] dr_mb_wdata;
  wire [            1:0] dr_mb_flag_clr;
  wire [  NUM_WP*32-1:0] wp_rdata;

  wire                   bs_valid_s1;
  wire [     ADDR_W-1:0] bs_addr_s1;
  wire [     DATA_W-1:0] bs_data_s1;
  wire [     CTRL_W-1:0] bs_ctrl_s1;
  wire [     NUM_WP-1:0] bs_extern_s1;
  wire [     NUM_WP-1:0] wp_hit_s1;
  wire [     NUM_WP-1:0] wp_fire_s1;
  wire [     NUM_WP-1:0] wp_chain;
  wire [   2*NUM_WP-1:0] wp_action;
  wire                   bs_ext_halt_s1;
  // Neighbour inputs, padded with the 0 of the highest watchpoint and of watchpoint 0.
  wire [       NUM_WP:0] wp_hit_pad = {1'b0, wp_hit_s1};
  wire [       NUM_WP:0] wp_chain_pad = {1'b0, wp_chain};
  wire [       NUM_WP:0] wp_fire_pad = {wp_fire_s1, 1'b0};
  wire [     NUM_WP-1:0] trig;

  wire [     NUM_WP-1:0] hc_wp_cause;
  wire                   hc_req_cause;
  wire                   hc_ext_cause;
  wire                   hc_halt_start;
  wire                   hc_ext_hit;
  wire [     NUM_WP-1:0] hc_mon_event;
  wire                   hc_halted;
  wire                   hc_capture;
  wire                   hc_release;
  wire [     NUM_WP-1:0] hc_hit;

  wire                   mb_h2c_full;
  wire                   mb_c2h_full;
  wire                   mb_h2c_overflow;
  wire                   mb_c2h_empty_read;
  wire [           31:0] mb_c2h_data;

  assign ha_acc_valid_o  = ha_acc_valid;
  assign ha_acc_write_o  = ha_acc_write;
  assign ha_acc_addr_o   = ha_acc_addr;
  assign ha_acc_wdata_o  = ha_acc_wdata;
  assign ha_spi_grant_o  = ha_spi_grant;
  assign ha_spi_refuse_o = ha_spi_refuse;
  assign dr_rdata_o      = dr_rdata;
  assign trig_o          = 3'(trig);

  iw_host_arb u_host_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .js_acc_valid_i   (js_acc_valid_i),
      .js_acc_write_i   (js_acc_write_i),
      .js_acc_addr_i    (js_acc_addr_i),
      .js_acc_wdata_i   (js_acc_wdata_i),
      .js_active_i      (js_active_i),
      .sp_req_i         (sp_req_i),
      .sp_write_i       (sp_write_i),
      .sp_addr_i        (sp_addr_i),
      .sp_wdata_i       (sp_wdata_i),
      .sp_frame_active_i(sp_frame_active_i),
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
      .rst_ni             (rst_ni),
      .ha_acc_valid_i     (ha_acc_valid),
      .ha_acc_write_i     (ha_acc_write),
      .ha_acc_addr_i      (ha_acc_addr),
      .ha_acc_wdata_i     (ha_acc_wdata),
      .js_len_err_i       (js_len_err_i),
      .js_overrun_i       (js_overrun_i),
      .sp_frame_err_i     (sp_frame_err_i),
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
      .dr_aux_wdata_o     (aux_wdata_o),
      .dr_aux_addr_o      (aux_addr_o)
  );

  iw_bus_sample #(
      .NUM_WP(NUM_WP),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .CTRL_W(CTRL_W)
  ) u_bus_sample (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bus_valid_i     (bus_valid_i),
      .bus_addr_i      (bus_addr_i[ADDR_W-1:0]),
      .bus_data_i      (bus_data_i[DATA_W-1:0]),
      .bus_ctrl_i      (bus_ctrl_i),
      .bus_extern_i    (bus_extern_i[NUM_WP-1:0]),
      .ext_halt_i      (ext_halt_i),
      .bs_valid_s1_o   (bs_valid_s1),
      .bs_addr_s1_o    (bs_addr_s1),
      .bs_data_s1_o    (bs_data_s1),
      .bs_ctrl_s1_o    (bs_ctrl_s1),
      .bs_extern_s1_o  (bs_extern_s1),
      .bs_ext_halt_s1_o(bs_ext_halt_s1)
  );

  genvar wp_index;
  generate
    for (wp_index = 0; wp_index < NUM_WP; wp_index = wp_index + 1) begin : g_wp
      iw_wp_unit #(
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W),
          .CTRL_W(CTRL_W)
      ) u_wp_unit (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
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
          .hc_halt_rise_i(hc_halt_start),
          .wp_range_i    (wp_hit_pad[wp_index+1]),
          .wp_chain_i    (wp_chain_pad[wp_index+1]),
          .wp_dep_fire_i (wp_fire_pad[wp_index]),
          .wp_rdata_o    (wp_rdata[wp_index*32+:32]),
          .wp_hit_s1_o   (wp_hit_s1[wp_index]),
          .wp_fire_s1_o  (wp_fire_s1[wp_index]),
          .wp_chain_o    (wp_chain[wp_index]),
          .wp_action_o   (wp_action[wp_index*2+:2])
      );
    end
  endgenerate

  iw_halt_ctrl #(
      .NUM_WP(NUM_WP)
  ) u_halt_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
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
      .trig_o            (trig),
      .hc_wp_cause_o     (hc_wp_cause),
      .hc_req_cause_o    (hc_req_cause),
      .hc_ext_cause_o    (hc_ext_cause),
      .hc_mon_event_o    (hc_mon_event),
      .hc_halted_o       (hc_halted),
      .hc_halt_rise_o    (hc_halt_start),
      .hc_capture_o      (hc_capture),
      .hc_release_o      (hc_release),
      .hc_hit_o          (hc_hit),
      .hc_ext_hit_o      (hc_ext_hit)
  );

  iw_mailbox u_mailbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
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
