// Gate-level top-level test of imp_bscan over its JTAG pins: IDCODE, SAMPLE/PRELOAD of a
// pattern, EXTEST driving it and capturing pins set by the bench, CLAMP, HIGHZ, and the
// safe values of Test-Logic-Reset by TMS and of trst_ni. Expected values come from the
// specification's default chain order and safe values, as the BSDL boundary register
// lists them, and a TAP model written from the specification.
`timescale 1ns / 1ps
module tb_gate_imp_bscan_extest;
  reg trst_ni;
  // The default configuration's pins and the netlist, shared by the imp_bscan benches.
  `include "tests/gate/gate_bscan_pins.vh"

  // TCK at 50 MHz; TMS, TDI and the bench's pins change well away from TCK edges, and the
  // pins are compared a settling time after every edge and every change of an input.
  localparam real IE_TCK_HALF = 10.0;
  localparam real IE_TMS_DELAY = 2.5;
  localparam real IE_PIN_DELAY = 5.0;
  localparam real IE_SETTLE = 1.0;
  localparam real IE_TIMEOUT = 200000.0;
  localparam [GB_L-1:0] IE_SAFE_VALUE = 13'h004A;
  localparam [31:0] IE_IDCODE = 32'h1B5C0A3D;
  // Instructions ("Instructions").
  localparam [3:0] IE_IR_CAPTURE = 4'b0001;
  localparam [3:0] IE_IR_EXTEST = 4'b0000;
  localparam [3:0] IE_IR_SAMPLE = 4'b0011;
  localparam [3:0] IE_IR_CLAMP = 4'b0101;
  localparam [3:0] IE_IR_HIGHZ = 4'b0111;
  localparam [3:0] IE_IR_IDCODE = 4'b1110;
  // An unassigned opcode (BYPASS), every bit the complement of IDCODE's.
  localparam [3:0] IE_IR_UNASSIGNED = 4'b0001;
  // Pin modes ("Pin muxes").
  localparam [1:0] IE_MODE_FUNCTION = 2'd0;
  localparam [1:0] IE_MODE_EXTEST = 2'd1;
  localparam [1:0] IE_MODE_CLAMP = 2'd2;
  localparam [1:0] IE_MODE_HIGHZ = 2'd3;
  // TAP states (IEEE 1149.1), the bench's own numbering.
  localparam [3:0] IE_TLR = 4'd0;
  localparam [3:0] IE_RTI = 4'd1;
  localparam [3:0] IE_SEL_DR = 4'd2;
  localparam [3:0] IE_CAP_DR = 4'd3;
  localparam [3:0] IE_SH_DR = 4'd4;
  localparam [3:0] IE_EX1_DR = 4'd5;
  localparam [3:0] IE_PA_DR = 4'd6;
  localparam [3:0] IE_EX2_DR = 4'd7;
  localparam [3:0] IE_UPD_DR = 4'd8;
  localparam [3:0] IE_SEL_IR = 4'd9;
  localparam [3:0] IE_CAP_IR = 4'd10;
  localparam [3:0] IE_SH_IR = 4'd11;
  localparam [3:0] IE_EX1_IR = 4'd12;
  localparam [3:0] IE_PA_IR = 4'd13;
  localparam [3:0] IE_EX2_IR = 4'd14;
  localparam [3:0] IE_UPD_IR = 4'd15;
  // Patterns by chain position (bit p = position p, position 0 nearest TDO):
  // PRELOAD: outputs 1,0,0,1 enabled; bidirectional pin 0 driven at 1, pin 1 off.
  localparam [GB_L-1:0] IE_PATTERN_PRELOAD = 13'b1101_1100_1001_1;
  // EXTEST scan 1: outputs 0,1,1,0 disabled; bidirectional pin 0 off, pin 1 driven at 0.
  localparam [GB_L-1:0] IE_PATTERN_SCAN1 = 13'b0010_1001_0110_0;
  // EXTEST scan 2: every enable 1; outputs 1,0,0,1; bidirectional pins driven 0 and 1.
  localparam [GB_L-1:0] IE_PATTERN_SCAN2 = 13'b0101_0111_1001_1;
  // Every cell with an update stage at the complement of its safe value.
  localparam [GB_L-1:0] IE_PATTERN_NOT_SAFE = 13'h01B5;
  // BYPASS scans: eight bits in, expected out as captured 0 followed by the bits delayed.
  localparam [7:0] IE_BYPASS_IN = 8'b1011_0011;

  // Expected outputs for a pin mode and update stage ("Pin muxes"), with the bidirectional
  // pads' feedback taken from the expected pin drive and the board levels.
  function [18:0] ie_expected_outputs;
    input [1:0] mode;
    input [GB_L-1:0] update_stage;
    input tdo_oe;
    reg     [  GB_NUM_OUT-1:0] out_data;
    reg     [  GB_NUM_OUT-1:0] out_en;
    reg     [GB_NUM_BIDIR-1:0] bidir_data;
    reg     [GB_NUM_BIDIR-1:0] bidir_en;
    reg     [GB_NUM_BIDIR-1:0] bidir_pin;
    integer                    index;
    begin
      for (index = 0; index < GB_NUM_OUT; index = index + 1) begin
        if (mode == IE_MODE_FUNCTION) begin
          out_data[index] = core_out_i[index];
          out_en[index]   = core_out_en_i[0];
        end else begin
          out_data[index] = update_stage[gb_position_of(GB_CELL_OUT+index)];
          out_en[index] = (mode == IE_MODE_HIGHZ) ? 1'b0 :
              update_stage[gb_position_of(GB_CELL_OUT_EN)];
        end
      end
      for (index = 0; index < GB_NUM_BIDIR; index = index + 1) begin
        if (mode == IE_MODE_FUNCTION) begin
          bidir_data[index] = core_bidir_out_i[index];
          bidir_en[index]   = core_bidir_en_i[index];
        end else begin
          bidir_data[index] = update_stage[gb_position_of(GB_CELL_BIDIR+2*index)];
          bidir_en[index] = (mode == IE_MODE_HIGHZ) ? 1'b0 :
              update_stage[gb_position_of(GB_CELL_BIDIR+2*index+1)];
        end
        bidir_pin[index] = bidir_en[index] ? bidir_data[index] : gb_board_bidir[index];
      end
      ie_expected_outputs = {out_data, out_en, bidir_data, bidir_en, pad_in_i, bidir_pin, tdo_oe};
    end
  endfunction

  // Capture-DR values by position ("Cells"): inputs and bidirectional data cells take the
  // pins, output, enable and bidirectional control cells the core's values.
  function [GB_L-1:0] ie_expected_capture;
    input [GB_NUM_BIDIR-1:0] bidir_pin;
    integer position;
    integer cell_index;
    begin
      for (position = 0; position < GB_L; position = position + 1) begin
        cell_index = gb_cell_at(position);
        if (cell_index < GB_CELL_OUT) begin
          ie_expected_capture[position] = pad_in_i[cell_index];
        end else if (cell_index < GB_CELL_OUT_EN) begin
          ie_expected_capture[position] = core_out_i[cell_index-GB_CELL_OUT];
        end else if (cell_index == GB_CELL_OUT_EN) begin
          ie_expected_capture[position] = core_out_en_i[0];
        end else if ((cell_index - GB_CELL_BIDIR) % 2 == 0) begin
          ie_expected_capture[position] = bidir_pin[(cell_index-GB_CELL_BIDIR)/2];
        end else begin
          ie_expected_capture[position] = core_bidir_en_i[(cell_index-GB_CELL_BIDIR)/2];
        end
      end
    end
  endfunction

  // Capture-DR values with the bidirectional pins as a mode and update stage drive them.
  function [GB_L-1:0] ie_capture_for;
    input [1:0] mode;
    input [GB_L-1:0] update_stage;
    reg [18:0] outputs;
    begin
      outputs        = ie_expected_outputs(mode, update_stage, 1'b0);
      ie_capture_for = ie_expected_capture(outputs[2:1]);
    end
  endfunction

  // ---- TAP and boundary register model ("Instructions", "Cells", "Resets") ----
  reg  [     3:0] ie_m_state;
  reg  [     3:0] ie_m_ir_shift;
  reg  [     3:0] ie_m_ir;
  reg  [     1:0] ie_m_mode;
  reg  [GB_L-1:0] ie_m_shift;
  reg  [GB_L-1:0] ie_m_update;
  reg             ie_m_tdo_oe;
  // The model starts at the first trst_ni pulse; before it the block's state is unknown.
  reg             ie_m_known;
  wire            ie_m_boundary = (ie_m_ir == IE_IR_EXTEST) || (ie_m_ir == IE_IR_SAMPLE);
  reg  [    18:0] ie_m_outputs;

  function [3:0] ie_next_state;
    input [3:0] state;
    input tms;
    begin
      case (state)
        IE_TLR:    ie_next_state = tms ? IE_TLR : IE_RTI;
        IE_RTI:    ie_next_state = tms ? IE_SEL_DR : IE_RTI;
        IE_SEL_DR: ie_next_state = tms ? IE_SEL_IR : IE_CAP_DR;
        IE_CAP_DR: ie_next_state = tms ? IE_EX1_DR : IE_SH_DR;
        IE_SH_DR:  ie_next_state = tms ? IE_EX1_DR : IE_SH_DR;
        IE_EX1_DR: ie_next_state = tms ? IE_UPD_DR : IE_PA_DR;
        IE_PA_DR:  ie_next_state = tms ? IE_EX2_DR : IE_PA_DR;
        IE_EX2_DR: ie_next_state = tms ? IE_UPD_DR : IE_SH_DR;
        IE_UPD_DR: ie_next_state = tms ? IE_SEL_DR : IE_RTI;
        IE_SEL_IR: ie_next_state = tms ? IE_TLR : IE_CAP_IR;
        IE_CAP_IR: ie_next_state = tms ? IE_EX1_IR : IE_SH_IR;
        IE_SH_IR:  ie_next_state = tms ? IE_EX1_IR : IE_SH_IR;
        IE_EX1_IR: ie_next_state = tms ? IE_UPD_IR : IE_PA_IR;
        IE_PA_IR:  ie_next_state = tms ? IE_EX2_IR : IE_PA_IR;
        IE_EX2_IR: ie_next_state = tms ? IE_UPD_IR : IE_SH_IR;
        default:   ie_next_state = tms ? IE_SEL_DR : IE_RTI;
      endcase
    end
  endfunction

  function [1:0] ie_mode_of;
    input [3:0] opcode;
    begin
      case (opcode)
        IE_IR_EXTEST: ie_mode_of = IE_MODE_EXTEST;
        IE_IR_CLAMP:  ie_mode_of = IE_MODE_CLAMP;
        IE_IR_HIGHZ:  ie_mode_of = IE_MODE_HIGHZ;
        default:      ie_mode_of = IE_MODE_FUNCTION;
      endcase
    end
  endfunction

  always @(negedge trst_ni) ie_m_known <= 1'b1;

  // Rising TCK: the TAP state, the IR shift stage and the boundary register's shift stage.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ie_m_state    <= IE_TLR;
      ie_m_ir_shift <= 4'h0;
      ie_m_shift    <= {GB_L{1'b0}};
    end else begin
      if (ie_m_state == IE_CAP_IR) ie_m_ir_shift <= IE_IR_CAPTURE;
      if (ie_m_state == IE_SH_IR) ie_m_ir_shift <= {tdi_i, ie_m_ir_shift[3:1]};
      if (ie_m_state == IE_CAP_DR && ie_m_boundary) begin
        ie_m_shift <= ie_capture_for(ie_m_mode, ie_m_update);
      end
      if (ie_m_state == IE_SH_DR && ie_m_boundary) ie_m_shift <= {tdi_i, ie_m_shift[GB_L-1:1]};
      ie_m_state <= ie_next_state(ie_m_state, tms_i);
    end
  end

  // Falling TCK: IR, mode, update stage and tdo_oe_o.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ie_m_ir     <= IE_IR_IDCODE;
      ie_m_mode   <= IE_MODE_FUNCTION;
      ie_m_update <= IE_SAFE_VALUE;
      ie_m_tdo_oe <= 1'b0;
    end else begin
      ie_m_tdo_oe <= (ie_m_state == IE_SH_IR) || (ie_m_state == IE_SH_DR);
      if (ie_m_state == IE_TLR) begin
        ie_m_ir     <= IE_IR_IDCODE;
        ie_m_mode   <= IE_MODE_FUNCTION;
        ie_m_update <= IE_SAFE_VALUE;
      end
      if (ie_m_state == IE_UPD_IR) begin
        ie_m_ir   <= ie_m_ir_shift;
        ie_m_mode <= ie_mode_of(ie_m_ir_shift);
      end
      if (ie_m_state == IE_UPD_DR && ie_m_boundary) ie_m_update <= ie_m_shift;
    end
  end

  // ---- checks ----
  integer ie_errors;
  integer ie_checks;
  integer ie_pin_checks;
  integer ie_pin_errors;
  reg     ie_tdo_bit;

  // Compares a value, X and Z included, against the specification's value.
  task ie_expect;
    input [8*48-1:0] what;
    input [63:0] got;
    input [63:0] expected;
    begin
      ie_checks = ie_checks + 1;
      if (got !== expected) begin
        $display("FAIL %0s: got 0x%h, expected 0x%h, at %0t ps", what, got, expected, $time);
        ie_errors = ie_errors + 1;
      end
    end
  endtask

  // Every output against the model, a settling time after each TCK edge, each trst_ni
  // change and each change of an input driven by the bench.
  always @(tck_i or trst_ni or pad_in_i or core_out_i or core_out_en_i or core_bidir_out_i or
           core_bidir_en_i or gb_board_bidir) begin
    #(IE_SETTLE);
    if (ie_m_known) begin
      // Computed here: a function's reads of the bench's inputs are not in any sensitivity.
      ie_m_outputs  = ie_expected_outputs(ie_m_mode, ie_m_update, ie_m_tdo_oe);
      ie_pin_checks = ie_pin_checks + 1;
      if (gb_outputs !== ie_m_outputs) begin
        if (ie_pin_errors < 20) begin
          $display("FAIL outputs {pad_out, pad_out_en, bidir_out, bidir_en, core_in, %0s",
                   "core_bidir_in, tdo_oe}");
          $display("     are %b, expected %b (mode %0d, state %0d), at %0t ps", gb_outputs,
                   ie_m_outputs, ie_m_mode, ie_m_state, $time);
        end
        ie_pin_errors = ie_pin_errors + 1;
      end
    end
  end

  // ---- JTAG pin sequences ----
  // TCK can be stopped low: it toggles only while its run flag is set.
  reg ie_tck_run;
  initial begin
    tck_i      = 1'b0;
    ie_tck_run = 1'b1;
    forever #(IE_TCK_HALF) if (ie_tck_run) tck_i = ~tck_i;
  end

  initial begin
    #(IE_TIMEOUT);
    $display("FAIL gate_imp_bscan_extest: time-out at %0t ps", $time);
    $finish;
  end

  // One TCK period: TMS and TDI change after the falling edge; TDO (a falling-edge flop) is
  // taken at the rising edge that samples them.
  task ie_tck_step;
    input tms;
    input tdi;
    begin
      @(negedge tck_i);
      #(IE_TMS_DELAY);
      tms_i = tms;
      tdi_i = tdi;
      @(posedge tck_i);
      ie_tdo_bit = tdo_o;
    end
  endtask

  // Shifts length bits from Shift-IR or Shift-DR, bit 0 first, and ends in Exit1.
  task ie_shift;
    input integer length;
    input [63:0] data_in;
    output [63:0] data_out;
    integer bit_index;
    begin
      data_out = 64'h0;
      for (bit_index = 0; bit_index < length; bit_index = bit_index + 1) begin
        ie_tck_step(bit_index == length - 1, data_in[bit_index]);
        data_out[bit_index] = ie_tdo_bit;
      end
    end
  endtask

  // From Run-Test/Idle through an IR scan and Update-IR back to Run-Test/Idle.
  task ie_ir_scan;
    input [3:0] ir_in;
    output [3:0] ir_out;
    reg [63:0] shifted_out;
    begin
      ie_tck_step(1'b1, 1'b0);
      ie_tck_step(1'b1, 1'b0);
      ie_tck_step(1'b0, 1'b0);
      ie_tck_step(1'b0, 1'b0);
      ie_shift(4, {60'h0, ir_in}, shifted_out);
      ir_out = shifted_out[3:0];
      ie_tck_step(1'b1, 1'b0);
      ie_tck_step(1'b0, 1'b0);
    end
  endtask

  // From Run-Test/Idle through Capture-DR, Shift-DR and Update-DR back to Run-Test/Idle.
  task ie_dr_scan;
    input integer length;
    input [63:0] data_in;
    output [63:0] data_out;
    begin
      ie_tck_step(1'b1, 1'b0);
      ie_tck_step(1'b0, 1'b0);
      ie_tck_step(1'b0, 1'b0);
      ie_shift(length, data_in, data_out);
      ie_tck_step(1'b1, 1'b0);
      ie_tck_step(1'b0, 1'b0);
    end
  endtask

  // An IR scan with the Capture-IR value checked.
  task ie_load_ir;
    input [3:0] opcode;
    reg [3:0] ir_captured;
    begin
      ie_ir_scan(opcode, ir_captured);
      ie_expect("Capture-IR value", {60'h0, ir_captured}, {60'h0, IE_IR_CAPTURE});
    end
  endtask

  // New values on the bench's pins and core outputs, after a falling edge, away from edges.
  task ie_set_inputs;
    input [GB_NUM_IN-1:0] pad_in;
    input [GB_NUM_OUT-1:0] core_out;
    input core_out_en;
    input [GB_NUM_BIDIR-1:0] core_bidir_out;
    input [GB_NUM_BIDIR-1:0] core_bidir_en;
    input [GB_NUM_BIDIR-1:0] board_bidir;
    begin
      @(negedge tck_i);
      #(IE_PIN_DELAY);
      pad_in_i         = pad_in;
      core_out_i       = core_out;
      core_out_en_i    = core_out_en;
      core_bidir_out_i = core_bidir_out;
      core_bidir_en_i  = core_bidir_en;
      gb_board_bidir   = board_bidir;
    end
  endtask

  // Pins against a pattern in the update stage, computed here from the chain order.
  task ie_expect_pins;
    input [8*48-1:0] what;
    input [1:0] mode;
    input [GB_L-1:0] update_stage;
    begin
      #(IE_SETTLE);
      ie_expect(what, {45'h0, gb_outputs}, {45'h0, ie_expected_outputs(mode, update_stage, 1'b0)});
    end
  endtask

  // BYPASS on the path: captures 0, then TDI one bit late; pins unchanged by its Update-DR.
  task ie_expect_bypass;
    input [8*48-1:0] what;
    reg [63:0] shifted_out;
    begin
      ie_dr_scan(8, {56'h0, IE_BYPASS_IN}, shifted_out);
      ie_expect(what, shifted_out, {56'h0, IE_BYPASS_IN[6:0], 1'b0});
    end
  endtask

  reg     [    63:0] ie_captured;
  reg     [GB_L-1:0] ie_capture_expected;
  integer            step;
  initial begin
    ie_errors        = 0;
    ie_checks        = 0;
    ie_pin_checks    = 0;
    ie_pin_errors    = 0;
    ie_m_known       = 1'b0;
    trst_ni          = 1'bx;
    tms_i            = 1'b1;
    tdi_i            = 1'b0;
    pad_in_i         = 4'b1100;
    core_out_i       = 4'b0110;
    core_out_en_i    = 1'b1;
    core_bidir_out_i = 2'b01;
    core_bidir_en_i  = 2'b10;
    gb_board_bidir   = 2'b11;
    // From unknown flops: trst_ni low for four TCK periods, released between edges with
    // TMS high, then Test-Logic-Reset for six TCKs and on to Run-Test/Idle.
    #(0.5 * IE_TCK_HALF);
    trst_ni = 1'b0;
    #(8.0 * IE_TCK_HALF);
    trst_ni = 1'b1;
    repeat (6) ie_tck_step(1'b1, 1'b0);
    ie_tck_step(1'b0, 1'b0);

    // IDCODE is the instruction after Test-Logic-Reset, and again when loaded.
    ie_dr_scan(32, 64'h0, ie_captured);
    ie_expect("IDCODE after reset", {32'h0, ie_captured[31:0]}, {32'h0, IE_IDCODE});
    ie_load_ir(IE_IR_IDCODE);
    ie_dr_scan(32, 64'h0, ie_captured);
    ie_expect("IDCODE loaded", {32'h0, ie_captured[31:0]}, {32'h0, IE_IDCODE});

    // SAMPLE/PRELOAD: the pins and core values captured in function, the pattern loaded
    // into the update stage while the pins keep following the core.
    ie_load_ir(IE_IR_SAMPLE);
    ie_capture_expected = ie_capture_for(IE_MODE_FUNCTION, IE_SAFE_VALUE);
    ie_dr_scan(GB_L, {51'h0, IE_PATTERN_PRELOAD}, ie_captured);
    ie_expect("SAMPLE capture", ie_captured, {51'h0, ie_capture_expected});
    ie_expect_pins("pins in function after PRELOAD", IE_MODE_FUNCTION, IE_PATTERN_PRELOAD);
    ie_set_inputs(4'b0011, 4'b1001, 1'b0, 2'b10, 2'b01, 2'b00);
    ie_expect_pins("pins follow the core after PRELOAD", IE_MODE_FUNCTION, IE_PATTERN_PRELOAD);

    // EXTEST: the preloaded pattern at the pins from the Update-IR; the core's values no
    // longer reach them.
    ie_load_ir(IE_IR_EXTEST);
    ie_expect_pins("EXTEST pins from the preloaded pattern", IE_MODE_EXTEST, IE_PATTERN_PRELOAD);
    ie_set_inputs(4'b0101, 4'b0110, 1'b1, 2'b01, 2'b10, 2'b00);
    ie_expect_pins("EXTEST pins with the core changed", IE_MODE_EXTEST, IE_PATTERN_PRELOAD);

    // EXTEST scan 1: inputs captured as the bench drives them, bidirectional pin 0 read back
    // at its driven level, pin 1 at the board's; the new pattern drives at Update-DR.
    ie_capture_expected = ie_capture_for(IE_MODE_EXTEST, IE_PATTERN_PRELOAD);
    ie_dr_scan(GB_L, {51'h0, IE_PATTERN_SCAN1}, ie_captured);
    ie_expect("EXTEST capture 1", ie_captured, {51'h0, ie_capture_expected});
    ie_expect_pins("EXTEST pins after scan 1", IE_MODE_EXTEST, IE_PATTERN_SCAN1);

    // EXTEST scan 2: every input at the other level, pin 1 read back driven at 0 against a
    // board level of 1.
    ie_set_inputs(4'b1010, 4'b1001, 1'b0, 2'b10, 2'b01, 2'b11);
    ie_capture_expected = ie_capture_for(IE_MODE_EXTEST, IE_PATTERN_SCAN1);
    ie_dr_scan(GB_L, {51'h0, IE_PATTERN_SCAN2}, ie_captured);
    ie_expect("EXTEST capture 2", ie_captured, {51'h0, ie_capture_expected});
    ie_expect_pins("EXTEST pins after scan 2", IE_MODE_EXTEST, IE_PATTERN_SCAN2);

    // CLAMP: pins held from the update stage, BYPASS on the path, Update-DR without effect.
    ie_load_ir(IE_IR_CLAMP);
    ie_expect_pins("CLAMP pins held", IE_MODE_CLAMP, IE_PATTERN_SCAN2);
    ie_expect_bypass("BYPASS path in CLAMP");
    ie_expect_pins("CLAMP pins after a DR scan", IE_MODE_CLAMP, IE_PATTERN_SCAN2);

    // HIGHZ: every enable 0 though the update stage has every enable at 1.
    ie_load_ir(IE_IR_HIGHZ);
    ie_expect_pins("HIGHZ pins", IE_MODE_HIGHZ, IE_PATTERN_SCAN2);
    ie_expect("HIGHZ enables", {56'h0, pad_out_en_o, pad_bidir_en_o}, {56'h0, 6'b000000});
    ie_expect_bypass("BYPASS path in HIGHZ");
    ie_expect_pins("HIGHZ pins after a DR scan", IE_MODE_HIGHZ, IE_PATTERN_SCAN2);

    // TMS high from Run-Test/Idle: the pins stay in HIGHZ up to the falling edge in
    // Test-Logic-Reset, then follow the core.
    for (step = 0; step < 5; step = step + 1) begin
      ie_tck_step(1'b1, 1'b0);
    end
    ie_expect_pins("pins in function after Test-Logic-Reset", IE_MODE_FUNCTION, IE_SAFE_VALUE);
    ie_set_inputs(4'b0110, 4'b0101, 1'b1, 2'b11, 2'b11, 2'b00);
    ie_expect_pins("pins follow the core after Test-Logic-Reset", IE_MODE_FUNCTION, IE_SAFE_VALUE);
    ie_tck_step(1'b0, 1'b0);

    // Test-Logic-Reset set IDCODE and loaded the safe values: EXTEST with no DR scan
    // drives them.
    ie_dr_scan(32, 64'h0, ie_captured);
    ie_expect("IDCODE after Test-Logic-Reset", {32'h0, ie_captured[31:0]}, {32'h0, IE_IDCODE});
    ie_load_ir(IE_IR_EXTEST);
    ie_expect_pins("EXTEST pins from the safe values", IE_MODE_EXTEST, IE_SAFE_VALUE);
    for (step = 0; step < 5; step = step + 1) begin
      ie_tck_step(1'b1, 1'b0);
    end
    ie_expect_pins("pins in function after the TMS reset", IE_MODE_FUNCTION, IE_SAFE_VALUE);
    ie_tck_step(1'b0, 1'b0);

    // trst_ni alone sets IDCODE and loads the safe values: PRELOAD of their complement, an
    // opcode that is IDCODE's complement, TCK stopped low, trst_ni pulsed, TCK restarted
    // with TMS low, so the TAP leaves Test-Logic-Reset on its first rising edge with no
    // falling edge there; a DR scan reads IDCODE, then EXTEST drives the safe values.
    ie_load_ir(IE_IR_SAMPLE);
    ie_dr_scan(GB_L, {51'h0, IE_PATTERN_NOT_SAFE}, ie_captured);
    ie_load_ir(IE_IR_UNASSIGNED);
    ie_expect_bypass("BYPASS path of an unassigned opcode");
    @(negedge tck_i);
    ie_tck_run = 1'b0;
    #(1.5 * IE_TCK_HALF);
    trst_ni = 1'b0;
    #(2.0 * IE_TCK_HALF);
    trst_ni = 1'b1;
    #(1.0 * IE_TCK_HALF);
    ie_tck_run = 1'b1;
    ie_dr_scan(32, 64'h0, ie_captured);
    ie_expect("IDCODE after trst_ni alone", {32'h0, ie_captured[31:0]}, {32'h0, IE_IDCODE});
    ie_load_ir(IE_IR_EXTEST);
    ie_expect_pins("EXTEST pins from the safe values of trst_ni", IE_MODE_EXTEST, IE_SAFE_VALUE);
    for (step = 0; step < 5; step = step + 1) begin
      ie_tck_step(1'b1, 1'b0);
    end
    ie_expect_pins("pins in function after the last reset", IE_MODE_FUNCTION, IE_SAFE_VALUE);
    repeat (2) @(negedge tck_i);

    if (ie_pin_checks == 0) begin
      $display("FAIL gate_imp_bscan_extest: the outputs were never compared with the model");
      ie_errors = ie_errors + 1;
    end
    if (ie_errors == 0 && ie_pin_errors == 0) begin
      $display("PASS gate_imp_bscan_extest: %0s; %0d checks, %0d output samples against the model",
               "IDCODE, SAMPLE/PRELOAD, EXTEST, CLAMP, HIGHZ, safe values of TMS reset and trst_ni",
               ie_checks, ie_pin_checks);
    end else begin
      $display("FAIL gate_imp_bscan_extest: %0d of %0d checks and %0d of %0d output samples wrong",
               ie_errors, ie_checks, ie_pin_errors, ie_pin_checks);
    end
    $finish;
  end
endmodule
