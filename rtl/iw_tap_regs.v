// imp-watch TAP registers: instruction register, BYPASS, IDCODE, scan-chain select,
// the 38-bit debug chain and its access decodes for the request channel, the external
// boundary-scan port's decodes and mode lines, and TDO.
module iw_tap_regs #(
    parameter         [31:0] IDCODE_VALUE = 32'h2A3B4C5D,
    parameter integer        EXT_BSCAN    = 0
) (
    input  wire        tck_i,
    input  wire        trst_ni,
    input  wire        tdi_i,
    input  wire        tf_reset_i,
    input  wire        tf_capture_dr_i,
    input  wire        tf_shift_dr_i,
    input  wire        tf_update_dr_i,
    input  wire        tf_capture_ir_i,
    input  wire        tf_shift_ir_i,
    input  wire        tf_update_ir_i,
    input  wire        jc_ready_i,
    input  wire [36:0] js_rsp_i,
    output reg         tdo_o,
    output reg         tdo_oe_o,
    output wire [37:0] tr_record_o,
    output wire        tr_launch_o,
    output wire        tr_overrun_o,
    output wire        tr_len_err_o,
    output wire        tr_window_o,
    input  wire        bscan_tdo_i,
    output wire        tr_bscan_select_o,
    output wire        tr_bscan_reset_o,
    output wire        tr_bscan_capture_dr_o,
    output wire        tr_bscan_shift_dr_o,
    output wire        tr_bscan_update_dr_o,
    output wire        tr_bscan_tdi_o,
    output wire        tr_bscan_extest_o,
    output wire        tr_bscan_clamp_o,
    output wire        tr_bscan_highz_o
);
  `include "imp_watch_defs.vh"

  // Lengths that make an Update-DR honoured.
  localparam [IW_DR_COUNT_W-1:0] TR_COUNT_SEL = IW_SEL_W[IW_DR_COUNT_W-1:0];
  localparam [IW_DR_COUNT_W-1:0] TR_COUNT_DEBUG = IW_REC_W[IW_DR_COUNT_W-1:0];

  // IEEE 1149.1 requires IDCODE bit 0 set, and EXT_BSCAN is 0 or 1; any other value
  // stops elaboration on a module that does not exist.
  generate
    if (IDCODE_VALUE[0] != 1'b1 || EXT_BSCAN < 0 || EXT_BSCAN > 1) begin : g_unsupported_parameter
      iw_unsupported_parameter u_unsupported_parameter ();
    end
  endgenerate

  reg  [      IW_IR_W-1:0] tr_ir_shift_q;
  reg  [      IW_IR_W-1:0] tr_ir_q;
  reg                      tr_bypass_q;
  reg  [             31:0] tr_idcode_shift_q;
  reg  [     IW_SEL_W-1:0] tr_sel_shift_q;
  reg  [     IW_SEL_W-1:0] tr_sel_q;
  reg  [     IW_REC_W-1:0] tr_dbg_shift_q;
  reg                      tr_cap_ready_q;
  reg  [IW_DR_COUNT_W-1:0] tr_count_q;
  reg                      tr_window_q;
  reg                      tr_tdo_d;
  reg                      tr_bscan_extest_q;
  reg                      tr_bscan_clamp_q;
  reg                      tr_bscan_highz_q;

  // The external port's opcodes decode only when the port is present; without it they
  // fall to BYPASS like every unassigned opcode.
  wire                     tr_ext_present = (EXT_BSCAN == 1);

  // Instruction decode; the IR and the select register change only on falling TCK in
  // Update-IR, Update-DR and Test-Logic-Reset, so these are steady over every rising
  // edge and over the falling edge of Update-DR.
  wire                     tr_sel_scan_n = (tr_ir_q == IW_IR_SCAN_N);
  wire                     tr_sel_intest = (tr_ir_q == IW_IR_INTEST);
  wire                     tr_sel_idcode = (tr_ir_q == IW_IR_IDCODE);
  wire                     tr_sel_debug = tr_sel_intest && (tr_sel_q == IW_CHAIN_DEBUG);
  // EXTEST and SAMPLE/PRELOAD place the external boundary register between TDI and TDO.
  wire                     tr_ir_ext = (tr_ir_q == IW_IR_EXTEST) || (tr_ir_q == IW_IR_SAMPLE);
  wire                     tr_sel_ext = tr_ext_present && tr_ir_ext;
  // BYPASS, every unassigned opcode, CLAMP, HIGHZ and INTEST of any chain but the debug
  // chain all place the one-bit register between TDI and TDO.
  wire                     tr_sel_chain = tr_sel_debug || tr_sel_ext;
  wire                     tr_sel_bypass = !tr_sel_scan_n && !tr_sel_idcode && !tr_sel_chain;

  wire                     tr_count_debug_ok = (tr_count_q == TR_COUNT_DEBUG);
  wire                     tr_count_sel_ok = (tr_count_q == TR_COUNT_SEL);

  // Instruction shift register: captures the fixed pattern, shifts LSB first.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_ir_shift_q <= IW_IR_CAPTURE;
    end else if (tf_capture_ir_i) begin
      tr_ir_shift_q <= IW_IR_CAPTURE;
    end else if (tf_shift_ir_i) begin
      tr_ir_shift_q <= {tdi_i, tr_ir_shift_q[IW_IR_W-1:1]};
    end
  end

  // Instruction register: updated on falling TCK so that it is steady over the rising
  // edges of the following DR scan.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_ir_q <= IW_IR_IDCODE;
    end else if (tf_reset_i) begin
      tr_ir_q <= IW_IR_IDCODE;
    end else if (tf_update_ir_i) begin
      tr_ir_q <= tr_ir_shift_q;
    end
  end

  // External port mode lines: flops loaded with the IR on falling TCK in Update-IR, from
  // the decode of the value the IR takes, so that the pin muxes they drive never see a
  // decode glitch; cleared in Test-Logic-Reset and by TRST_n.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_bscan_extest_q <= 1'b0;
      tr_bscan_clamp_q  <= 1'b0;
      tr_bscan_highz_q  <= 1'b0;
    end else if (tf_reset_i) begin
      tr_bscan_extest_q <= 1'b0;
      tr_bscan_clamp_q  <= 1'b0;
      tr_bscan_highz_q  <= 1'b0;
    end else if (tf_update_ir_i) begin
      tr_bscan_extest_q <= (tr_ir_shift_q == IW_IR_EXTEST);
      tr_bscan_clamp_q  <= (tr_ir_shift_q == IW_IR_CLAMP);
      tr_bscan_highz_q  <= (tr_ir_shift_q == IW_IR_HIGHZ);
    end
  end

  // Data registers: only the selected one captures and shifts, TDI into the MSB.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_bypass_q <= 1'b0;
    end else if (tr_sel_bypass && tf_capture_dr_i) begin
      tr_bypass_q <= 1'b0;
    end else if (tr_sel_bypass && tf_shift_dr_i) begin
      tr_bypass_q <= tdi_i;
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_idcode_shift_q <= IDCODE_VALUE;
    end else if (tr_sel_idcode && tf_capture_dr_i) begin
      tr_idcode_shift_q <= IDCODE_VALUE;
    end else if (tr_sel_idcode && tf_shift_dr_i) begin
      tr_idcode_shift_q <= {tdi_i, tr_idcode_shift_q[31:1]};
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_sel_shift_q <= IW_SEL_CAPTURE;
    end else if (tr_sel_scan_n && tf_capture_dr_i) begin
      tr_sel_shift_q <= IW_SEL_CAPTURE;
    end else if (tr_sel_scan_n && tf_shift_dr_i) begin
      tr_sel_shift_q <= {tdi_i, tr_sel_shift_q[IW_SEL_W-1:1]};
    end
  end

  // Select register: loaded on falling TCK in Update-DR only after exactly four shifts;
  // a wrong count leaves it unchanged and raises the length event instead.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_sel_q <= IW_SEL_RESET;
    end else if (tf_reset_i) begin
      tr_sel_q <= IW_SEL_RESET;
    end else if (tf_update_dr_i && tr_sel_scan_n && tr_count_sel_ok) begin
      tr_sel_q <= tr_sel_shift_q;
    end
  end

  // Debug chain: captures READY and, only when READY, the response of the last access,
  // which the system side holds static while no request is in flight; READY is kept
  // for the Update-DR of the same scan. The chain itself is the access record.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_dbg_shift_q <= {IW_REC_W{1'b0}};
      tr_cap_ready_q <= 1'b0;
    end else if (tr_sel_debug && tf_capture_dr_i) begin
      tr_dbg_shift_q <= jc_ready_i ? {1'b1, js_rsp_i} : {IW_REC_W{1'b0}};
      tr_cap_ready_q <= jc_ready_i;
    end else if (tr_sel_debug && tf_shift_dr_i) begin
      tr_dbg_shift_q <= {tdi_i, tr_dbg_shift_q[IW_REC_W-1:1]};
    end
  end

  // One shift counter for every DR, saturating so that an over-long scan stays wrong.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_count_q <= {IW_DR_COUNT_W{1'b0}};
    end else if (tf_reset_i || tf_capture_dr_i) begin
      tr_count_q <= {IW_DR_COUNT_W{1'b0}};
    end else if (tf_shift_dr_i && (tr_count_q != IW_DR_COUNT_MAX)) begin
      tr_count_q <= tr_count_q + 1'b1;
    end
  end

  // Access window: from the edge leaving Capture-DR of the debug chain to the edge
  // leaving Update-DR, or Test-Logic-Reset.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_window_q <= 1'b0;
    end else if (tf_reset_i || tf_update_dr_i) begin
      tr_window_q <= 1'b0;
    end else if (tr_sel_debug && tf_capture_dr_i) begin
      tr_window_q <= 1'b1;
    end
  end

  // TDO: bit 0 of the IR in Shift-IR, else of the selected data register, retimed on
  // falling TCK as IEEE 1149.1 requires.
  always @(*) begin
    tr_tdo_d = tr_bypass_q;
    if (tf_shift_ir_i) begin
      tr_tdo_d = tr_ir_shift_q[0];
    end else if (tr_sel_scan_n) begin
      tr_tdo_d = tr_sel_shift_q[0];
    end else if (tr_sel_idcode) begin
      tr_tdo_d = tr_idcode_shift_q[0];
    end else if (tr_sel_debug) begin
      tr_tdo_d = tr_dbg_shift_q[0];
    end else if (tr_sel_ext) begin
      tr_tdo_d = bscan_tdo_i;
    end
  end

  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_o    <= 1'b0;
      tdo_oe_o <= 1'b0;
    end else begin
      tdo_o    <= tr_tdo_d;
      tdo_oe_o <= tf_shift_ir_i || tf_shift_dr_i;
    end
  end

  // Update-DR decodes of rising-edge state and counter flops and of the falling-edge IR
  // and select register, none of which changes in Update-DR of the debug chain: steady
  // across the falling edge where the request channel samples them.
  assign tr_launch_o = tf_update_dr_i && tr_sel_debug && tr_count_debug_ok && tr_cap_ready_q;
  assign tr_overrun_o = tf_update_dr_i && tr_sel_debug && tr_count_debug_ok && !tr_cap_ready_q;
  assign tr_len_err_o = tf_update_dr_i &&
      ((tr_sel_debug && !tr_count_debug_ok) || (tr_sel_scan_n && !tr_count_sel_ok));
  assign tr_record_o = tr_dbg_shift_q;
  assign tr_window_o = tr_window_q;

  // External boundary-scan port: decodes of the state and the falling-edge IR, steady
  // across the edges the external register uses; all 0 without the port, whatever the
  // mode flops hold before their first reset.
  assign tr_bscan_select_o = tr_sel_ext;
  assign tr_bscan_reset_o = tr_ext_present && tf_reset_i;
  assign tr_bscan_capture_dr_o = tr_sel_ext && tf_capture_dr_i;
  assign tr_bscan_shift_dr_o = tr_sel_ext && tf_shift_dr_i;
  assign tr_bscan_update_dr_o = tr_sel_ext && tf_update_dr_i;
  assign tr_bscan_tdi_o = tr_ext_present && tdi_i;
  assign tr_bscan_extest_o = tr_ext_present && tr_bscan_extest_q;
  assign tr_bscan_clamp_o = tr_ext_present && tr_bscan_clamp_q;
  assign tr_bscan_highz_o = tr_ext_present && tr_bscan_highz_q;

endmodule
