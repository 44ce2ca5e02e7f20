// Gate-level reset check of imp_bscan from X, with trst_ni driven from a power-on reset
// ANDed with a TRST_n pin ("Resets"; imp-watch's "Power-up of the TAP"). Three resets, each
// with TMS high: the power-on reset with TCK running; the TRST_n pin from EXTEST with TCK
// running; the TRST_n pin with TCK stopped in Shift-DR of an EXTEST scan. In and after each,
// every pin output and enable follows the core, the core sees the pins and tdo_oe_o is 0.
`timescale 1ns / 1ps
module tb_gate_imp_bscan_reset;
  // TRST_n as a chip makes it: its power-on reset ANDed with the TRST_n pin.
  reg  ir_por_n;
  reg  ir_trst_pin_n;
  wire trst_ni = ir_por_n & ir_trst_pin_n;
  // The default configuration's pins and the netlist, shared by the imp_bscan benches.
  `include "tests/gate/gate_bscan_pins.vh"

  // TCK at 50 MHz; the bench's pins change a quarter period after a falling TCK edge and
  // are compared a settling time after every edge and every change.
  localparam real IR_TCK_HALF = 10.0;
  localparam real IR_TMS_DELAY = 2.5;
  localparam real IR_PIN_DELAY = 5.0;
  localparam real IR_SETTLE = 1.0;
  localparam real IR_TIMEOUT = 100000.0;
  // TCK periods held in reset, and checked after each release.
  localparam integer IR_RESET_PERIODS = 6;
  localparam integer IR_AFTER_PERIODS = 10;
  localparam [3:0] IR_IR_EXTEST = 4'b0000;
  localparam [3:0] IR_IR_SAMPLE = 4'b0011;
  // Preloaded patterns by chain position (bit p = position p): every enable 1 and every
  // data bit the complement of what the core drives while they are loaded, so each pin
  // differs from its function value before the reset.
  localparam [GB_L-1:0] IR_PATTERN_A = 13'b0000_1111_1001_1;
  localparam [GB_L-1:0] IR_PATTERN_B = 13'b0000_0101_0110_1;
  // Core and board values held while a pattern is loaded (the complement of the patterns'
  // data): outputs 0,1,1,0 then 1,0,0,1, enables 0, bidirectional data 0,0 then 1,1.
  localparam [GB_NUM_OUT-1:0] IR_CORE_OUT_A = 4'b0110;
  localparam [GB_NUM_OUT-1:0] IR_CORE_OUT_B = 4'b1001;

  // Expected outputs ("Pin muxes"): in function the core's values (enable cell 0 serves
  // every output); with extest set, the update stage. The bidirectional pads' feedback is
  // taken from the expected drive and the board levels; tdo_oe_o is 0 in every check here.
  function [18:0] ir_expected_outputs;
    input extest;
    input [GB_L-1:0] update_stage;
    reg     [  GB_NUM_OUT-1:0] out_data;
    reg     [  GB_NUM_OUT-1:0] out_en;
    reg     [GB_NUM_BIDIR-1:0] bidir_data;
    reg     [GB_NUM_BIDIR-1:0] bidir_en;
    reg     [GB_NUM_BIDIR-1:0] bidir_pin;
    integer                    index;
    begin
      for (index = 0; index < GB_NUM_OUT; index = index + 1) begin
        out_data[index] = extest ? update_stage[gb_position_of(GB_CELL_OUT+index)] :
            core_out_i[index];
        out_en[index] = extest ? update_stage[gb_position_of(GB_CELL_OUT_EN)] : core_out_en_i[0];
      end
      for (index = 0; index < GB_NUM_BIDIR; index = index + 1) begin
        bidir_data[index] = extest ? update_stage[gb_position_of(GB_CELL_BIDIR+2*index)] :
            core_bidir_out_i[index];
        bidir_en[index] = extest ? update_stage[gb_position_of(GB_CELL_BIDIR+2*index+1)] :
            core_bidir_en_i[index];
        bidir_pin[index] = bidir_en[index] ? bidir_data[index] : gb_board_bidir[index];
      end
      ir_expected_outputs = {out_data, out_en, bidir_data, bidir_en, pad_in_i, bidir_pin, 1'b0};
    end
  endfunction

  integer            ir_unknown;
  integer            ir_wrong;
  integer            ir_checks;
  integer            ir_window_checks;
  // Set from the first reset's assertion to the end of the checks after a release; in
  // reset, tdo_o must also be 0 ("TDO ... reset to 0 on trst_ni"), after it known.
  reg                ir_window;
  reg     [8*40-1:0] ir_phase;

  task ir_check_outputs;
    reg     [18:0] expected;
    integer        bit_index;
    begin
      expected         = ir_expected_outputs(1'b0, {GB_L{1'b0}});
      ir_window_checks = ir_window_checks + 1;
      for (bit_index = 0; bit_index < 19; bit_index = bit_index + 1) begin
        if (gb_outputs[bit_index] !== 1'b0 && gb_outputs[bit_index] !== 1'b1) begin
          if (ir_unknown < 20) begin
            $display("FAIL %0s: outputs %b have bit %0d at %b, at %0t ps", ir_phase, gb_outputs,
                     bit_index, gb_outputs[bit_index], $time);
          end
          ir_unknown = ir_unknown + 1;
        end else if (gb_outputs[bit_index] !== expected[bit_index]) begin
          if (ir_wrong < 20) begin
            $display("FAIL %0s: outputs %b, expected %b (function), at %0t ps", ir_phase,
                     gb_outputs, expected, $time);
          end
          ir_wrong = ir_wrong + 1;
        end
      end
      if (trst_ni === 1'b0 && tdo_o !== 1'b0) begin
        if (ir_wrong < 20)
          $display("FAIL %0s: tdo_o is %b in reset, at %0t ps", ir_phase, tdo_o, $time);
        ir_wrong = ir_wrong + 1;
      end else if (tdo_o !== 1'b0 && tdo_o !== 1'b1) begin
        if (ir_unknown < 20) $display("FAIL %0s: tdo_o is %b, at %0t ps", ir_phase, tdo_o, $time);
        ir_unknown = ir_unknown + 1;
      end
    end
  endtask

  // Inside a window every output is compared a settling time after each TCK edge, each
  // trst_ni change and each change of an input driven by the bench.
  always @(tck_i or trst_ni or pad_in_i or core_out_i or core_out_en_i or core_bidir_out_i or
           core_bidir_en_i or gb_board_bidir) begin
    #(IR_SETTLE);
    if (ir_window) ir_check_outputs;
  end

  // Precondition of a reset: the pins are driven from a pattern, not in function.
  task ir_expect_pattern;
    input [8*40-1:0] what;
    input [GB_L-1:0] pattern;
    input tdo_oe;
    reg [18:0] expected;
    begin
      #(IR_SETTLE);
      expected    = ir_expected_outputs(1'b1, pattern);
      expected[0] = tdo_oe;
      ir_checks   = ir_checks + 1;
      if (gb_outputs !== expected) begin
        $display("FAIL %0s: outputs %b, expected %b, at %0t ps", what, gb_outputs, expected, $time);
        ir_wrong = ir_wrong + 1;
      end
      ir_checks = ir_checks + 1;
      if (gb_outputs === ir_expected_outputs(1'b0, {GB_L{1'b0}})) begin
        $display("FAIL %0s: pins already equal the function values, at %0t ps", what, $time);
        ir_wrong = ir_wrong + 1;
      end
    end
  endtask

  // TCK can be stopped low: it toggles only while its run flag is set.
  reg ir_tck_run;
  always #(IR_TCK_HALF) if (ir_tck_run) tck_i = ~tck_i;

  initial begin
    #(IR_TIMEOUT);
    $display("FAIL gate_imp_bscan_reset: time-out at %0t ps", $time);
    $finish;
  end

  // One TCK period: TMS and TDI change after the falling edge.
  task ir_tck_step;
    input tms;
    input tdi;
    begin
      @(negedge tck_i);
      #(IR_TMS_DELAY);
      tms_i = tms;
      tdi_i = tdi;
      @(posedge tck_i);
    end
  endtask

  task ir_shift;
    input integer length;
    input [GB_L-1:0] data_in;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < length; bit_index = bit_index + 1) begin
        ir_tck_step(bit_index == length - 1, data_in[bit_index]);
      end
    end
  endtask

  // From Run-Test/Idle through an IR scan and Update-IR back to Run-Test/Idle.
  task ir_ir_scan;
    input [3:0] ir_in;
    begin
      ir_tck_step(1'b1, 1'b0);
      ir_tck_step(1'b1, 1'b0);
      ir_tck_step(1'b0, 1'b0);
      ir_tck_step(1'b0, 1'b0);
      ir_shift(4, {9'h0, ir_in});
      ir_tck_step(1'b1, 1'b0);
      ir_tck_step(1'b0, 1'b0);
    end
  endtask

  // From Run-Test/Idle through a full boundary scan and Update-DR back to Run-Test/Idle.
  task ir_dr_scan;
    input [GB_L-1:0] data_in;
    begin
      ir_tck_step(1'b1, 1'b0);
      ir_tck_step(1'b0, 1'b0);
      ir_tck_step(1'b0, 1'b0);
      ir_shift(GB_L, data_in);
      ir_tck_step(1'b1, 1'b0);
      ir_tck_step(1'b0, 1'b0);
    end
  endtask

  // New pseudo-random core and pin values every TCK period while the flag is set, a
  // quarter period after the falling edge.
  reg     ir_traffic;
  integer ir_seed;
  always @(negedge tck_i) begin
    if (ir_traffic) begin
      #(IR_PIN_DELAY);
      {pad_in_i, core_out_i, core_out_en_i, core_bidir_out_i, core_bidir_en_i, gb_board_bidir} =
          $random(ir_seed);
    end
  end

  // Core values steady for a preload: outputs and bidirectional data the complement of
  // the pattern, enables 0, board levels equal to the core's bidirectional data.
  task ir_hold_core;
    input [GB_NUM_OUT-1:0] core_out;
    input [GB_NUM_BIDIR-1:0] bidir;
    begin
      ir_traffic = 1'b0;
      @(negedge tck_i);
      #(IR_PIN_DELAY + 1.0);
      pad_in_i         = 4'b0101;
      core_out_i       = core_out;
      core_out_en_i    = 1'b0;
      core_bidir_out_i = bidir;
      core_bidir_en_i  = 2'b00;
      gb_board_bidir   = bidir;
    end
  endtask

  // Releases a reset between TCK edges with TMS high, then checks for a number of periods
  // with traffic on the core's values, and closes the window.
  task ir_after_release;
    input [8*40-1:0] phase;
    begin
      ir_phase = phase;
      repeat (IR_AFTER_PERIODS) @(posedge tck_i);
      @(negedge tck_i);
      #(IR_PIN_DELAY + 2.0);
      ir_window = 1'b0;
    end
  endtask

  initial begin
    ir_unknown       = 0;
    ir_wrong         = 0;
    ir_checks        = 0;
    ir_window_checks = 0;
    ir_window        = 1'b0;
    ir_traffic       = 1'b0;
    ir_seed          = 7;
    ir_phase         = "";
    tck_i            = 1'b0;
    ir_tck_run       = 1'b1;
    ir_por_n         = 1'b1;
    ir_trst_pin_n    = 1'b1;
    tms_i            = 1'b1;
    tdi_i            = 1'b0;
    pad_in_i         = 4'b0000;
    core_out_i       = 4'b0000;
    core_out_en_i    = 1'b0;
    core_bidir_out_i = 2'b00;
    core_bidir_en_i  = 2'b00;
    gb_board_bidir   = 2'b00;

    // 1. From X with TCK running and TMS high: the power-on reset asserted between edges,
    // checked at once (no TCK edge yet) and for the periods it is held, then released.
    #(2.5 * IR_TCK_HALF);
    ir_phase   = "power-on reset";
    ir_por_n   = 1'b0;
    ir_window  = 1'b1;
    ir_traffic = 1'b1;
    #(IR_SETTLE);
    ir_check_outputs;
    repeat (IR_RESET_PERIODS) @(posedge tck_i);
    #(0.5 * IR_TCK_HALF);
    ir_por_n = 1'b1;
    ir_after_release("after the power-on reset");

    // 2. EXTEST driving pattern A, then the TRST_n pin with TCK running: TMS is set high as
    // the pin falls, so no TCK edge can explain the pins' return before the first check.
    ir_hold_core(IR_CORE_OUT_A, 2'b00);
    ir_tck_step(1'b0, 1'b0);
    ir_ir_scan(IR_IR_SAMPLE);
    ir_dr_scan(IR_PATTERN_A);
    ir_ir_scan(IR_IR_EXTEST);
    ir_expect_pattern("EXTEST pattern A before TRST_n", IR_PATTERN_A, 1'b0);
    @(negedge tck_i);
    #(0.5 * IR_TCK_HALF);
    ir_phase      = "TRST_n pin from EXTEST, TCK running";
    ir_trst_pin_n = 1'b0;
    tms_i         = 1'b1;
    ir_window     = 1'b1;
    #(IR_SETTLE);
    ir_check_outputs;
    ir_traffic = 1'b1;
    repeat (IR_RESET_PERIODS) @(posedge tck_i);
    #(0.5 * IR_TCK_HALF);
    ir_trst_pin_n = 1'b1;
    ir_after_release("after the TRST_n pin from EXTEST");

    // 3. EXTEST driving pattern B, TCK stopped low in Shift-DR of a boundary scan (tdo_oe_o
    // 1), then the TRST_n pin with no TCK edge; TCK restarts with TMS high.
    ir_hold_core(IR_CORE_OUT_B, 2'b11);
    ir_tck_step(1'b0, 1'b0);
    ir_ir_scan(IR_IR_SAMPLE);
    ir_dr_scan(IR_PATTERN_B);
    ir_ir_scan(IR_IR_EXTEST);
    ir_tck_step(1'b1, 1'b0);
    ir_tck_step(1'b0, 1'b0);
    ir_tck_step(1'b0, 1'b0);
    ir_tck_step(1'b0, 1'b1);
    ir_tck_step(1'b0, 1'b0);
    @(negedge tck_i);
    ir_tck_run = 1'b0;
    #(IR_TMS_DELAY);
    tms_i = 1'b1;
    ir_expect_pattern("EXTEST pattern B in Shift-DR, TCK stopped", IR_PATTERN_B, 1'b1);
    #(2.0 * IR_TCK_HALF);
    ir_phase      = "TRST_n pin in Shift-DR, TCK stopped";
    ir_trst_pin_n = 1'b0;
    ir_window     = 1'b1;
    #(IR_SETTLE);
    ir_check_outputs;
    #(2.0 * IR_TCK_HALF);
    ir_trst_pin_n = 1'b1;
    #(2.0 * IR_TCK_HALF);
    ir_check_outputs;
    ir_tck_run = 1'b1;
    ir_traffic = 1'b1;
    ir_after_release("after the TRST_n pin with TCK stopped");

    if (ir_window_checks == 0) begin
      $display("FAIL gate_imp_bscan_reset: no output was checked in a reset window");
      ir_wrong = ir_wrong + 1;
    end
    if (ir_unknown == 0 && ir_wrong == 0) begin
      $display("PASS gate_imp_bscan_reset: %0s, %0d output samples in and after 3 resets, %0d %0s",
               "pins follow the core and tdo_oe_o is 0", ir_window_checks, ir_checks,
               "precondition checks");
    end else begin
      $display("FAIL gate_imp_bscan_reset: %0d unknown and %0d wrong output samples in %0d, %0s",
               ir_unknown, ir_wrong, ir_window_checks + ir_checks, "precondition checks included");
    end
    $finish;
  end
endmodule
