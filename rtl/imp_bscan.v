// imp_bscan standalone top: an IEEE 1149.1 boundary-scan register for the chip's pins
// with its own TAP (imp-watch's controller) and instruction register. Wiring only; the
// behaviour is in the boundary-scan specification.
module imp_bscan #(
    parameter integer NUM_IN = 4,
    parameter integer NUM_OUT = 4,
    parameter integer NUM_OUT_EN = 1,
    parameter integer NUM_BIDIR = 2,
    parameter [8*NUM_OUT-1:0] OUT_EN_MAP = {(8 * NUM_OUT) {1'b0}},
    parameter [8*(NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR)-1:0] CHAIN_ORDER = {
      8'd0, 8'd1, 8'd2, 8'd3, 8'd9, 8'd10, 8'd11, 8'd12, 8'd7, 8'd6, 8'd5, 8'd4, 8'd8
    },
    parameter [NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR-1:0] SAFE_VALUE = 13'h004A,
    parameter [31:0] IDCODE_VALUE = 32'h1B5C0A3D
) (
    // JTAG
    input  wire                  tck_i,
    input  wire                  tms_i,
    input  wire                  tdi_i,
    input  wire                  trst_ni,
    output wire                  tdo_o,
    output wire                  tdo_oe_o,
    // Pins and core
    input  wire [    NUM_IN-1:0] pad_in_i,
    output wire [    NUM_IN-1:0] core_in_o,
    input  wire [   NUM_OUT-1:0] core_out_i,
    input  wire [NUM_OUT_EN-1:0] core_out_en_i,
    output wire [   NUM_OUT-1:0] pad_out_o,
    output wire [   NUM_OUT-1:0] pad_out_en_o,
    input  wire [ NUM_BIDIR-1:0] core_bidir_out_i,
    input  wire [ NUM_BIDIR-1:0] core_bidir_en_i,
    output wire [ NUM_BIDIR-1:0] core_bidir_in_o,
    input  wire [ NUM_BIDIR-1:0] pad_bidir_in_i,
    output wire [ NUM_BIDIR-1:0] pad_bidir_out_o,
    output wire [ NUM_BIDIR-1:0] pad_bidir_en_o
);
  `include "imp_bscan_defs.vh"

  // TAP controller decodes.
  wire tf_reset;
  wire tf_capture_dr;
  wire tf_shift_dr;
  wire tf_update_dr;
  wire tf_capture_ir;
  wire tf_shift_ir;
  wire tf_update_ir;

  // Boundary register decodes, mode lines and serial output.
  wire ib_capture_dr;
  wire ib_shift_dr;
  wire ib_update_dr;
  wire ib_extest;
  wire ib_clamp;
  wire ib_highz;
  wire ib_chain_tdo;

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

  ib_tap_regs #(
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
      .ib_chain_tdo_i (ib_chain_tdo),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe_o),
      .ib_capture_dr_o(ib_capture_dr),
      .ib_shift_dr_o  (ib_shift_dr),
      .ib_update_dr_o (ib_update_dr),
      .ib_extest_o    (ib_extest),
      .ib_clamp_o     (ib_clamp),
      .ib_highz_o     (ib_highz)
  );

  imp_bscan_chain #(
      .NUM_IN     (NUM_IN),
      .NUM_OUT    (NUM_OUT),
      .NUM_OUT_EN (NUM_OUT_EN),
      .NUM_BIDIR  (NUM_BIDIR),
      .OUT_EN_MAP (OUT_EN_MAP),
      .CHAIN_ORDER(CHAIN_ORDER),
      .SAFE_VALUE (SAFE_VALUE)
  ) u_chain (
      .tck_i             (tck_i),
      .trst_ni           (trst_ni),
      .bscan_reset_i     (tf_reset),
      .bscan_capture_dr_i(ib_capture_dr),
      .bscan_shift_dr_i  (ib_shift_dr),
      .bscan_update_dr_i (ib_update_dr),
      .bscan_tdi_i       (tdi_i),
      .bscan_tdo_o       (ib_chain_tdo),
      .bscan_extest_i    (ib_extest),
      .bscan_clamp_i     (ib_clamp),
      .bscan_highz_i     (ib_highz),
      .pad_in_i          (pad_in_i),
      .core_in_o         (core_in_o),
      .core_out_i        (core_out_i),
      .core_out_en_i     (core_out_en_i),
      .pad_out_o         (pad_out_o),
      .pad_out_en_o      (pad_out_en_o),
      .core_bidir_out_i  (core_bidir_out_i),
      .core_bidir_en_i   (core_bidir_en_i),
      .core_bidir_in_o   (core_bidir_in_o),
      .pad_bidir_in_i    (pad_bidir_in_i),
      .pad_bidir_out_o   (pad_bidir_out_o),
      .pad_bidir_en_o    (pad_bidir_en_o)
  );

endmodule
