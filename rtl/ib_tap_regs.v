// imp_bscan TAP registers: instruction register and mode flops, BYPASS, IDCODE, the
// boundary register's qualified decodes, and TDO retimed on falling TCK.
module ib_tap_regs #(
    parameter [31:0] IDCODE_VALUE = 32'h1B5C0A3D
) (
    input  wire tck_i,
    input  wire trst_ni,
    input  wire tdi_i,
    input  wire tf_reset_i,
    input  wire tf_capture_dr_i,
    input  wire tf_shift_dr_i,
    input  wire tf_update_dr_i,
    input  wire tf_capture_ir_i,
    input  wire tf_shift_ir_i,
    input  wire tf_update_ir_i,
    input  wire ib_chain_tdo_i,
    output wire tdo_o,
    output wire tdo_oe_o,
    output wire ib_capture_dr_o,
    output wire ib_shift_dr_o,
    output wire ib_update_dr_o,
    output wire ib_extest_o,
    output wire ib_clamp_o,
    output wire ib_highz_o
);
  `include "imp_bscan_defs.vh"

  // IEEE 1149.1 requires IDCODE bit 0 set; any other value stops elaboration on a
  // module that does not exist.
  generate
    if (IDCODE_VALUE[0] != 1'b1) begin : g_unsupported_parameter
      ib_unsupported_parameter u_unsupported_parameter ();
    end
  endgenerate

  reg  [IB_IR_W-1:0] ib_ir_shift_q;
  reg  [IB_IR_W-1:0] ib_ir_q;
  reg                ib_extest_q;
  reg                ib_clamp_q;
  reg                ib_highz_q;
  reg                ib_bypass_q;
  reg  [       31:0] ib_idcode_shift_q;
  reg                ib_tdo_q;
  reg                ib_tdo_oe_q;
  reg                ib_tdo_d;

  // Decode of the falling-edge IR: steady over every rising edge and over the falling
  // edge of Update-DR. EXTEST and SAMPLE/PRELOAD place the boundary register between
  // TDI and TDO; IDCODE the identification register; every other opcode BYPASS.
  wire               ib_sel_bsr = (ib_ir_q == IB_IR_EXTEST) || (ib_ir_q == IB_IR_SAMPLE);
  wire               ib_sel_idcode = (ib_ir_q == IB_IR_IDCODE);
  wire               ib_sel_bypass = !ib_sel_bsr && !ib_sel_idcode;

  // Instruction shift register: captures the fixed pattern, shifts LSB first.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_ir_shift_q <= IB_IR_CAPTURE;
    end else if (tf_capture_ir_i) begin
      ib_ir_shift_q <= IB_IR_CAPTURE;
    end else if (tf_shift_ir_i) begin
      ib_ir_shift_q <= {tdi_i, ib_ir_shift_q[IB_IR_W-1:1]};
    end
  end

  // IR and mode flops load together on falling TCK in Update-IR; the mode lines are
  // flops so that the pin muxes they drive never see a decode glitch.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_ir_q     <= IB_IR_IDCODE;
      ib_extest_q <= 1'b0;
      ib_clamp_q  <= 1'b0;
      ib_highz_q  <= 1'b0;
    end else if (tf_reset_i) begin
      ib_ir_q     <= IB_IR_IDCODE;
      ib_extest_q <= 1'b0;
      ib_clamp_q  <= 1'b0;
      ib_highz_q  <= 1'b0;
    end else if (tf_update_ir_i) begin
      ib_ir_q     <= ib_ir_shift_q;
      ib_extest_q <= (ib_ir_shift_q == IB_IR_EXTEST);
      ib_clamp_q  <= (ib_ir_shift_q == IB_IR_CLAMP);
      ib_highz_q  <= (ib_ir_shift_q == IB_IR_HIGHZ);
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_bypass_q <= 1'b0;
    end else if (ib_sel_bypass && tf_capture_dr_i) begin
      ib_bypass_q <= 1'b0;
    end else if (ib_sel_bypass && tf_shift_dr_i) begin
      ib_bypass_q <= tdi_i;
    end
  end

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_idcode_shift_q <= IDCODE_VALUE;
    end else if (ib_sel_idcode && tf_capture_dr_i) begin
      ib_idcode_shift_q <= IDCODE_VALUE;
    end else if (ib_sel_idcode && tf_shift_dr_i) begin
      ib_idcode_shift_q <= {tdi_i, ib_idcode_shift_q[31:1]};
    end
  end

  // TDO: bit 0 of the IR in Shift-IR, else of the selected data register.
  always @(*) begin
    ib_tdo_d = ib_bypass_q;
    if (tf_shift_ir_i) begin
      ib_tdo_d = ib_ir_shift_q[0];
    end else if (ib_sel_bsr) begin
      ib_tdo_d = ib_chain_tdo_i;
    end else if (ib_sel_idcode) begin
      ib_tdo_d = ib_idcode_shift_q[0];
    end
  end

  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_tdo_q    <= 1'b0;
      ib_tdo_oe_q <= 1'b0;
    end else begin
      ib_tdo_q    <= ib_tdo_d;
      ib_tdo_oe_q <= tf_shift_ir_i || tf_shift_dr_i;
    end
  end

  assign tdo_o           = ib_tdo_q;
  assign tdo_oe_o        = ib_tdo_oe_q;
  assign ib_capture_dr_o = tf_capture_dr_i && ib_sel_bsr;
  assign ib_shift_dr_o   = tf_shift_dr_i && ib_sel_bsr;
  assign ib_update_dr_o  = tf_update_dr_i && ib_sel_bsr;
  assign ib_extest_o     = ib_extest_q;
  assign ib_clamp_o      = ib_clamp_q;
  assign ib_highz_o      = ib_highz_q;

endmodule
