// System testbench: imp_watch with the trace buffer imp_trace on its auxiliary port
// (register port on aux_*, trigger inputs on break_o and trig_o, the same bus pins),
// with the observation outputs of tb_top so that the top-level harness drives it; the
// harness is built with the class prefix Vtb_top.
module tb_trace_sys #(
    parameter integer NUM_WP    = 2,
    parameter integer EXT_BSCAN = 0
) (
    input  wire              clk_i,
    input  wire              rst_ni,
    input  wire              test_mode_i,
    input  wire              tck_i,
    input  wire              tms_i,
    input  wire              tdi_i,
    input  wire              trst_ni,
    output wire              tdo_o,
    output wire              tdo_oe_o,
    input  wire              spi_sclk_i,
    input  wire              spi_cs_ni,
    input  wire              spi_mosi_i,
    output wire              spi_miso_o,
    output wire              spi_miso_oe_o,
    input  wire              bus_valid_i,
    input  wire [      31:0] bus_addr_i,
    input  wire [      31:0] bus_data_i,
    input  wire [       4:0] bus_ctrl_i,
    input  wire [NUM_WP-1:0] bus_extern_i,
    output wire              break_o,
    output wire              freeze_o,
    output wire              dbgack_o,
    output wire              intdis_o,
    output wire              monitor_irq_o,
    output wire [      31:0] mbox_h2c_data_o,
    output wire              mbox_h2c_valid_o,
    input  wire              mbox_h2c_ready_i,
    input  wire [      31:0] mbox_c2h_data_i,
    input  wire              mbox_c2h_valid_i,
    output wire              mbox_c2h_ready_o,
    output wire [NUM_WP-1:0] trig_o,
    input  wire              ext_halt_i,
    output wire              aux_valid_o,
    output wire              aux_write_o,
    output wire [       7:0] aux_addr_o,
    output wire [      31:0] aux_wdata_o,
    // Observation of the register file's access port and event inputs.
    output wire              obs_acc_valid_o,
    output wire              obs_acc_write_o,
    output wire [       4:0] obs_acc_addr_o,
    output wire [      31:0] obs_acc_wdata_o,
    output wire              obs_jtag_len_o,
    output wire              obs_jtag_overrun_o,
    output wire              obs_spi_frame_o,
    output wire              obs_spi_busy_o,
    output wire [       1:0] obs_num_wp_o,
    output wire              obs_ext_bscan_o,
    output wire [       3:0] obs_tap_state_o,
    // Observation of the derived resets and of the channels' reset state.
    output wire              obs_sys_rst_n_o,
    output wire              obs_jc_rst_n_o,
    output wire              obs_frame_rst_n_o,
    output wire [       5:0] obs_ss_count_o,
    output wire [       5:0] obs_ss_index_o,
    output wire              obs_jc_req_o,
    output wire              obs_jc_ack_sync_o,
    output wire [       1:0] obs_jc_pending_o,
    output wire              obs_jc_ovr_raised_o,
    output wire              obs_jc_ready_o,
    output wire              obs_js_ack_o,
    output wire [      36:0] obs_js_rsp_o,
    output wire [      39:0] obs_sp_rsp_o,
    // imp_trace's reg_rdata_o on every clock, for its compare outside reads.
    output wire [      31:0] obs_trace_rdata_o
);

  // imp_trace's read data, the companion's aux_rdata_i.
  wire [31:0] aux_rdata;
  wire [ 2:0] trig_wp;
  assign trig_wp = 3'(trig_o);

  imp_watch #(
      .NUM_WP   (NUM_WP),
      .EXT_BSCAN(EXT_BSCAN)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
      .tck_i           (tck_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .trst_ni         (trst_ni),
      .tdo_o           (tdo_o),
      .tdo_oe_o        (tdo_oe_o),
      .spi_sclk_i      (spi_sclk_i),
      .spi_cs_ni       (spi_cs_ni),
      .spi_mosi_i      (spi_mosi_i),
      .spi_miso_o      (spi_miso_o),
      .spi_miso_oe_o   (spi_miso_oe_o),
      .bus_valid_i     (bus_valid_i),
      .bus_addr_i      (bus_addr_i),
      .bus_data_i      (bus_data_i),
      .bus_ctrl_i      (bus_ctrl_i),
      .bus_extern_i    (bus_extern_i),
      .break_o         (break_o),
      .freeze_o        (freeze_o),
      .dbgack_o        (dbgack_o),
      .intdis_o        (intdis_o),
      .monitor_irq_o   (monitor_irq_o),
      .mbox_h2c_data_o (mbox_h2c_data_o),
      .mbox_h2c_valid_o(mbox_h2c_valid_o),
      .mbox_h2c_ready_i(mbox_h2c_ready_i),
      .mbox_c2h_data_i (mbox_c2h_data_i),
      .mbox_c2h_valid_i(mbox_c2h_valid_i),
      .mbox_c2h_ready_o(mbox_c2h_ready_o),
      .trig_o          (trig_o),
      .ext_halt_i      (ext_halt_i),
      .aux_valid_o     (aux_valid_o),
      .aux_write_o     (aux_write_o),
      .aux_addr_o      (aux_addr_o),
      .aux_wdata_o     (aux_wdata_o),
      .aux_rdata_i     (aux_rdata)
  );

  // The trace buffer: its register port on the auxiliary port, its trigger inputs on
  // break_o and trig_o, the same bus pins, clock and reset; PIN tied low.
  imp_trace u_trace (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .bus_valid_i (bus_valid_i),
      .bus_addr_i  (bus_addr_i),
      .bus_data_i  (bus_data_i),
      .bus_ctrl_i  (bus_ctrl_i),
      .trig_break_i(break_o),
      .trig_wp_i   (trig_wp),
      .trig_pin_i  (1'b0),
      .reg_valid_i (aux_valid_o),
      .reg_write_i (aux_write_o),
      .reg_addr_i  (aux_addr_o),
      .reg_wdata_i (aux_wdata_o),
      .reg_rdata_o (aux_rdata)
  );

  assign obs_acc_valid_o     = u_dut.u_dbg_regs.ha_acc_valid_i;
  assign obs_acc_write_o     = u_dut.u_dbg_regs.ha_acc_write_i;
  assign obs_acc_addr_o      = u_dut.u_dbg_regs.ha_acc_addr_i;
  assign obs_acc_wdata_o     = u_dut.u_dbg_regs.ha_acc_wdata_i;
  assign obs_jtag_len_o      = u_dut.u_dbg_regs.js_len_err_i;
  assign obs_jtag_overrun_o  = u_dut.u_dbg_regs.js_overrun_i;
  assign obs_spi_frame_o     = u_dut.u_dbg_regs.sp_frame_err_i;
  assign obs_spi_busy_o      = u_dut.u_dbg_regs.ha_spi_refuse_i;
  assign obs_num_wp_o        = 2'(NUM_WP);
  assign obs_ext_bscan_o     = EXT_BSCAN != 0;
  // For traces only: the TAP state flop, never used for an expected value.
  assign obs_tap_state_o     = u_dut.u_tap_fsm.tf_state_q;
  // The system reset synchronizer's output, the TCK channel's reset and the SPI frame
  // reset; the SCLK frame state (bit count, MISO bit index); the TCK half of the request
  // channel (req, ack synchronizer, pending events, overrun-raised flag, READY); the
  // system half's ack and JTAG response and the SPI response.
  assign obs_sys_rst_n_o     = u_dut.u_sys_rst_sync.rst_no;
  assign obs_jc_rst_n_o      = u_dut.u_jchan_tck.jc_rst_n;
  assign obs_frame_rst_n_o   = u_dut.u_spi_port.spi_frame_rst_no;
  assign obs_ss_count_o      = u_dut.u_spi_shift.ss_count_q;
  assign obs_ss_index_o      = u_dut.u_spi_shift.ss_index_q;
  assign obs_jc_req_o        = u_dut.u_jchan_tck.jc_req_q;
  assign obs_jc_ack_sync_o   = u_dut.u_jchan_tck.jc_ack_sync;
  assign obs_jc_pending_o    = {u_dut.u_jchan_tck.jc_pend_ovr_q, u_dut.u_jchan_tck.jc_pend_len_q};
  assign obs_jc_ovr_raised_o = u_dut.u_jchan_tck.jc_ovr_raised_q;
  assign obs_jc_ready_o      = u_dut.u_jchan_tck.jc_ready_o;
  assign obs_js_ack_o        = u_dut.u_jchan_sys.jc_ack_o;
  assign obs_js_rsp_o        = u_dut.u_jchan_sys.js_rsp_o;
  assign obs_sp_rsp_o        = u_dut.u_spi_port.sp_rsp_o;
  assign obs_trace_rdata_o   = aux_rdata;

endmodule
