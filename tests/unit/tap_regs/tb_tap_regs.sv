// Test wrapper for the TAP registers: the decodes come from iw_tap_fsm or from the
// testbench's own TAP model, and a second instance runs with another IDCODE_VALUE.
module tb_tap_regs (
    input  wire        tck_i,
    input  wire        trst_ni,
    input  wire        tms_i,
    input  wire        tdi_i,
    input  wire        use_fsm_i,
    input  wire [ 6:0] tb_dec_i,
    input  wire        jc_ready_i,
    input  wire [36:0] js_rsp_i,
    output wire [ 6:0] fsm_dec_o,
    output wire        tdo_o,
    output wire        tdo_oe_o,
    output wire [37:0] tr_record_o,
    output wire        tr_launch_o,
    output wire        tr_overrun_o,
    output wire        tr_len_err_o,
    output wire        tr_window_o,
    output wire        alt_tdo_o,
    output wire        alt_tdo_oe_o,
    output wire [37:0] alt_tr_record_o,
    output wire        alt_tr_launch_o,
    output wire        alt_tr_overrun_o,
    output wire        alt_tr_len_err_o,
    output wire        alt_tr_window_o
);
  // Another legal identification code (bit 0 set) for the second instance.
  localparam [31:0] AltIdcode = 32'h4F1C_0E27;

  // Decode order in both vectors: reset, Capture-DR, Shift-DR, Update-DR, Capture-IR,
  // Shift-IR, Update-IR.
  wire [6:0] dec = use_fsm_i ? fsm_dec_o : tb_dec_i;

  iw_tap_fsm u_tap_fsm (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tf_reset_o     (fsm_dec_o[0]),
      .tf_capture_dr_o(fsm_dec_o[1]),
      .tf_shift_dr_o  (fsm_dec_o[2]),
      .tf_update_dr_o (fsm_dec_o[3]),
      .tf_capture_ir_o(fsm_dec_o[4]),
      .tf_shift_ir_o  (fsm_dec_o[5]),
      .tf_update_ir_o (fsm_dec_o[6])
  );

  // Default parameter: the specification's IDCODE_VALUE default is checked as built.
  iw_tap_regs u_tap_regs (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tdi_i          (tdi_i),
      .tf_reset_i     (dec[0]),
      .tf_capture_dr_i(dec[1]),
      .tf_shift_dr_i  (dec[2]),
      .tf_update_dr_i (dec[3]),
      .tf_capture_ir_i(dec[4]),
      .tf_shift_ir_i  (dec[5]),
      .tf_update_ir_i (dec[6]),
      .jc_ready_i     (jc_ready_i),
      .js_rsp_i       (js_rsp_i),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe_o),
      .tr_record_o    (tr_record_o),
      .tr_launch_o    (tr_launch_o),
      .tr_overrun_o   (tr_overrun_o),
      .tr_len_err_o   (tr_len_err_o),
      .tr_window_o    (tr_window_o)
  );

  iw_tap_regs #(
      .IDCODE_VALUE(AltIdcode)
  ) u_tap_regs_alt (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tdi_i          (tdi_i),
      .tf_reset_i     (dec[0]),
      .tf_capture_dr_i(dec[1]),
      .tf_shift_dr_i  (dec[2]),
      .tf_update_dr_i (dec[3]),
      .tf_capture_ir_i(dec[4]),
      .tf_shift_ir_i  (dec[5]),
      .tf_update_ir_i (dec[6]),
      .jc_ready_i     (jc_ready_i),
      .js_rsp_i       (js_rsp_i),
      .tdo_o          (alt_tdo_o),
      .tdo_oe_o       (alt_tdo_oe_o),
      .tr_record_o    (alt_tr_record_o),
      .tr_launch_o    (alt_tr_launch_o),
      .tr_overrun_o   (alt_tr_overrun_o),
      .tr_len_err_o   (alt_tr_len_err_o),
      .tr_window_o    (alt_tr_window_o)
  );
endmodule
