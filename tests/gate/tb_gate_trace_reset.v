// Gate-level reset check of imp_trace (defaults) from X: rst_ni held low with clk_i running
// and released; a scan-test-mode pulse of rst_ni with no clock edge from a loaded state;
// a reset in operation with a fetch at the RAM. In and after each, every register reads
// its reset value ("Register map"), also with no read present: reg_rdata_o is the read of
// the addressed register whatever reg_valid_i and reg_write_i ("Register port").
`timescale 1ns / 1ps
module tb_gate_trace_reset;
  // clk_i at 500 MHz ("Clocks and resets"); the bench drives its inputs a drive delay
  // after each rising edge and samples reg_rdata_o shortly before the next one.
  localparam real TR_CLK_HALF = 1.0;
  localparam real TR_DRIVE = 0.5;
  localparam real TR_SAMPLE = 1.3;
  localparam real TR_TIMEOUT = 100000.0;
  // Clocks held in reset with the clock running (more than one sweep of the map), and
  // sweeps of every address after each release.
  localparam integer TR_RESET_CLOCKS = 300;
  localparam integer TR_AFTER_SWEEPS = 3;
  localparam integer TR_IDLE_CLOCKS = 64;
  // Register addresses ("Register map").
  localparam [7:0] TR_CONTROL = 8'h00;
  localparam [7:0] TR_CONFIG = 8'h01;
  localparam [7:0] TR_STATUS = 8'h02;
  localparam [7:0] TR_PRE = 8'h03;
  localparam [7:0] TR_POST = 8'h04;
  localparam [7:0] TR_TRIG_SEL = 8'h05;
  localparam [7:0] TR_QUAL_CTRL = 8'h06;
  localparam [7:0] TR_QUAL_ADDR = 8'h07;
  localparam [7:0] TR_QUAL_ADDR_MASK = 8'h08;
  localparam [7:0] TR_ID = 8'h0F;
  localparam [7:0] TR_RD_PTR = 8'h10;
  localparam [7:0] TR_RD_DATA = 8'h11;
  localparam [7:0] TR_SEG_INFO0_0 = 8'h40;
  localparam [7:0] TR_SEG_INFO1_0 = 8'h41;
  // Reset values: STATUS has RD_END (no segment closed), QUAL_CTRL has ALL, RD_DATA's
  // word 0 with READY = 0 shows END only; ID is version 0x01, log2(DEPTH) = 11,
  // log2(SEG_MAX) = 3, TS_W = 8 at the defaults.
  localparam [31:0] TR_STATUS_RESET = 32'h0000_0040;
  localparam [31:0] TR_QUAL_CTRL_RESET = 32'h0000_0001;
  localparam [31:0] TR_RD_DATA_RESET = 32'h4000_0000;
  localparam [31:0] TR_ID_VALUE = 32'h0803_0B01;
  // CONTROL strobes.
  localparam [31:0] TR_CMD_ARM = 32'h1;
  localparam [31:0] TR_CMD_TRIG = 32'h8;
  // The loaded state: two segments, PRE 2, POST 1, every source enabled, qualifier ALL with
  // other fields set, address value and mask set; a refused ARM (SEG_LOG2 = 4) after it.
  localparam [31:0] TR_LOAD_CONFIG = 32'h0000_0001;
  localparam [31:0] TR_LOAD_PRE = 32'h0000_0002;
  localparam [31:0] TR_LOAD_POST = 32'h0000_0001;
  localparam [31:0] TR_LOAD_TRIG_SEL = 32'h0000_001F;
  localparam [31:0] TR_LOAD_QUAL_CTRL = 32'h0015_0A01;
  localparam [31:0] TR_LOAD_QUAL_ADDR = 32'hDEAD_BEEF;
  localparam [31:0] TR_LOAD_QUAL_MASK = 32'h0F0F_0F0F;
  localparam [31:0] TR_BAD_CONFIG = 32'h0000_0004;
  // Written on the first clock edge after the scan-mode pulse.
  localparam [31:0] TR_SCAN_PRE = 32'h0000_1234;

  reg         clk_i;
  reg         rst_ni;
  reg         test_mode_i;
  reg         bus_valid_i;
  reg  [31:0] bus_addr_i;
  reg  [31:0] bus_data_i;
  reg  [ 4:0] bus_ctrl_i;
  reg         trig_break_i;
  reg  [ 2:0] trig_wp_i;
  reg         trig_pin_i;
  reg         reg_valid_i;
  reg         reg_write_i;
  reg  [ 7:0] reg_addr_i;
  reg  [31:0] reg_wdata_i;
  wire [31:0] reg_rdata_o;

  // The netlist is mapped with the default parameters and has none.
  imp_trace u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .bus_valid_i (bus_valid_i),
      .bus_addr_i  (bus_addr_i),
      .bus_data_i  (bus_data_i),
      .bus_ctrl_i  (bus_ctrl_i),
      .trig_break_i(trig_break_i),
      .trig_wp_i   (trig_wp_i),
      .trig_pin_i  (trig_pin_i),
      .reg_valid_i (reg_valid_i),
      .reg_write_i (reg_write_i),
      .reg_addr_i  (reg_addr_i),
      .reg_wdata_i (reg_wdata_i),
      .reg_rdata_o (reg_rdata_o)
  );

  // The specification's reset value of each address; reserved addresses and the segment
  // table (0 for every s, also s >= SEG_MAX) read 0.
  function [31:0] tr_reset_value;
    input [7:0] addr;
    begin
      case (addr)
        TR_STATUS:    tr_reset_value = TR_STATUS_RESET;
        TR_QUAL_CTRL: tr_reset_value = TR_QUAL_CTRL_RESET;
        TR_ID:        tr_reset_value = TR_ID_VALUE;
        TR_RD_DATA:   tr_reset_value = TR_RD_DATA_RESET;
        default:      tr_reset_value = 32'h0;
      endcase
    end
  endfunction

  // Reserved addresses: writes are ignored, so the idle clocks may write them.
  function tr_reserved;
    input [7:0] addr;
    begin
      tr_reserved = (addr >= 8'h09 && addr <= 8'h0E) || (addr >= 8'h12 && addr <= 8'h3F) ||
          (addr >= 8'h60);
    end
  endfunction

  integer            tr_unknown;
  integer            tr_wrong;
  integer            tr_checks;
  integer            tr_clk_edges;
  integer            tr_seed;
  reg     [8*48-1:0] tr_phase;

  task tr_compare;
    input [8*40-1:0] what;
    input [31:0] got;
    input [31:0] expected;
    begin
      tr_checks = tr_checks + 1;
      if ((^got) === 1'bx) begin
        if (tr_unknown < 20) begin
          $display("FAIL %0s: %0s reads %h (unknown bits), expected %h, at %0t ps", tr_phase, what,
                   got, expected, $time);
        end
        tr_unknown = tr_unknown + 1;
      end else if (got !== expected) begin
        if (tr_wrong < 20) begin
          $display("FAIL %0s: %0s reads %h, expected %h, at %0t ps", tr_phase, what, got, expected,
                   $time);
        end
        tr_wrong = tr_wrong + 1;
      end
    end
  endtask

  // A precondition: some bits of a loaded register, so that a reset has work to do.
  task tr_expect_loaded;
    input [8*40-1:0] what;
    input [31:0] got;
    input [31:0] mask;
    input [31:0] expected;
    begin
      tr_checks = tr_checks + 1;
      if ((got & mask) !== expected) begin
        $display("FAIL %0s: %0s reads %h, expected %h under mask %h, at %0t ps", tr_phase, what,
                 got, expected, mask, $time);
        tr_wrong = tr_wrong + 1;
      end
    end
  endtask

  // The clock can be stopped low: it toggles only while its run flag is set.
  reg tr_clk_run;
  always #(TR_CLK_HALF) if (tr_clk_run) clk_i = ~clk_i;
  always @(posedge clk_i) tr_clk_edges = tr_clk_edges + 1;

  initial begin
    #(TR_TIMEOUT);
    $display("FAIL gate_trace_reset: time-out at %0t ps", $time);
    $finish;
  end

  // Pseudo-random bus cycles and trigger sources on every clock while the traffic flag is
  // set; with the flag clear, the load flag drives a valid cycle on every clock with the
  // trigger sources at 0; otherwise the bus is idle.
  reg tr_traffic;
  reg tr_load_bus;
  always @(posedge clk_i) begin
    #(TR_DRIVE);
    if (tr_traffic) begin
      bus_valid_i                           = $random(tr_seed);
      bus_addr_i                            = $random(tr_seed);
      bus_data_i                            = $random(tr_seed);
      bus_ctrl_i                            = $random(tr_seed);
      {trig_break_i, trig_wp_i, trig_pin_i} = $random(tr_seed);
    end else begin
      bus_valid_i                           = tr_load_bus;
      bus_addr_i                            = $random(tr_seed);
      bus_data_i                            = $random(tr_seed);
      bus_ctrl_i                            = $random(tr_seed);
      {trig_break_i, trig_wp_i, trig_pin_i} = 5'b0;
    end
  end

  // One register access per clock: driven after a rising edge, sampled before the next
  // one, landing on it.
  task tr_access;
    input write;
    input [7:0] addr;
    input [31:0] wdata;
    output [31:0] rdata;
    begin
      @(posedge clk_i);
      #(TR_DRIVE);
      reg_valid_i = 1'b1;
      reg_write_i = write;
      reg_addr_i  = addr;
      reg_wdata_i = write ? wdata : $random(tr_seed);
      #(TR_SAMPLE);
      rdata = reg_rdata_o;
    end
  endtask

  // A write; reg_rdata_o on its clock reads the addressed register as it stands before
  // the write lands, `prior`.
  task tr_write;
    input [7:0] addr;
    input [31:0] wdata;
    input [31:0] prior;
    reg [31:0] rdata;
    begin
      tr_access(1'b1, addr, wdata, rdata);
      tr_compare("reg_rdata_o on a write", rdata, prior);
    end
  endtask

  task tr_read;
    input [7:0] addr;
    output [31:0] rdata;
    begin
      tr_access(1'b0, addr, 32'h0, rdata);
    end
  endtask

  task tr_idle;
    begin
      @(posedge clk_i);
      #(TR_DRIVE);
      reg_valid_i = 1'b0;
      reg_write_i = 1'b0;
    end
  endtask

  reg [8*40-1:0] tr_what;
  task tr_name;
    input [7:0] addr;
    begin
      $sformat(tr_what, "register 0x%h", addr);
    end
  endtask

  // Every address read once, back to back, each against its reset value.
  task tr_sweep;
    integer        addr;
    reg     [31:0] rdata;
    begin
      for (addr = 0; addr < 256; addr = addr + 1) begin
        tr_read(addr[7:0], rdata);
        tr_name(addr[7:0]);
        tr_compare(tr_what, rdata, tr_reset_value(addr[7:0]));
      end
    end
  endtask

  // The same with the clock stopped: reg_rdata_o is a combinational read of flops. Every
  // address is read with a read present, then with no access and with a write presented.
  task tr_sweep_static;
    integer addr;
    integer kind;
    begin
      for (kind = 0; kind < 3; kind = kind + 1) begin
        for (addr = 0; addr < 256; addr = addr + 1) begin
          reg_valid_i = kind != 1;
          reg_write_i = kind == 2;
          reg_addr_i  = addr[7:0];
          reg_wdata_i = $random(tr_seed);
          #(1.0);
          tr_name(addr[7:0]);
          tr_compare(tr_what, reg_rdata_o, tr_reset_value(addr[7:0]));
        end
      end
      reg_valid_i = 1'b0;
      reg_write_i = 1'b0;
      #(1.0);
    end
  endtask

  // Clocks with no read: no access, or a write to a reserved or read-only address (both
  // ignored); reg_rdata_o reads the addressed register's reset value on each.
  task tr_no_read_clocks;
    integer        cycle;
    reg     [ 7:0] addr;
    reg     [31:0] rdata;
    begin
      for (cycle = 0; cycle < TR_IDLE_CLOCKS; cycle = cycle + 1) begin
        if (cycle % 2 == 0) begin
          @(posedge clk_i);
          #(TR_DRIVE);
          reg_valid_i = 1'b0;
          reg_write_i = $random(tr_seed);
          reg_addr_i  = $random(tr_seed);
          reg_wdata_i = $random(tr_seed);
          #(TR_SAMPLE);
          tr_compare("reg_rdata_o with no access", reg_rdata_o, tr_reset_value(reg_addr_i));
        end else begin
          addr = $random(tr_seed);
          if (!tr_reserved(addr)) addr = (cycle % 4 == 1) ? TR_ID : 8'h20 + addr[4:0];
          tr_write(addr, $random(tr_seed), tr_reset_value(addr));
        end
      end
    end
  endtask

  // Clocks after a release: sweeps with traffic on the bus and the trigger sources (a
  // trigger in IDLE is ignored, nothing is stored outside capture), and clocks with no read.
  task tr_after_release;
    input [8*48-1:0] phase;
    integer sweep;
    begin
      tr_phase   = phase;
      tr_traffic = 1'b1;
      for (sweep = 0; sweep < TR_AFTER_SWEEPS; sweep = sweep + 1) begin
        tr_sweep;
        tr_no_read_clocks;
      end
      tr_idle;
      tr_traffic = 1'b0;
      repeat (2) @(posedge clk_i);
    end
  endtask

  // A run that leaves state in every register kind: configuration, qualifier, a closed
  // segment, CFG_ERR, capture in segment 1, and a window holding a partly read entry.
  task tr_load;
    input [8*48-1:0] phase;
    reg     [31:0] rdata;
    integer        polls;
    begin
      tr_phase = phase;
      // Each write's third argument: the register before it (reset values here, CONTROL
      // reads 0).
      tr_write(TR_CONFIG, TR_LOAD_CONFIG, 32'h0);
      tr_write(TR_PRE, TR_LOAD_PRE, 32'h0);
      tr_write(TR_POST, TR_LOAD_POST, 32'h0);
      tr_write(TR_TRIG_SEL, TR_LOAD_TRIG_SEL, 32'h0);
      tr_write(TR_QUAL_CTRL, TR_LOAD_QUAL_CTRL, TR_QUAL_CTRL_RESET);
      tr_write(TR_QUAL_ADDR, TR_LOAD_QUAL_ADDR, 32'h0);
      tr_write(TR_QUAL_ADDR_MASK, TR_LOAD_QUAL_MASK, 32'h0);
      tr_write(TR_CONTROL, TR_CMD_ARM, 32'h0);
      tr_load_bus = 1'b1;
      repeat (8) tr_idle;
      tr_write(TR_CONTROL, TR_CMD_TRIG, 32'h0);
      repeat (4) tr_idle;
      tr_load_bus = 1'b0;
      repeat (4) tr_idle;
      tr_write(TR_CONFIG, TR_BAD_CONFIG, TR_LOAD_CONFIG);
      tr_write(TR_CONTROL, TR_CMD_ARM, 32'h0);
      repeat (6) tr_idle;
      tr_read(TR_STATUS, rdata);
      // STATE PRE, CFG_ERR, CUR_SEG 1, segment 0 closed.
      tr_expect_loaded("STATUS", rdata, 32'h0001_0F0F, 32'h0001_0109);
      tr_read(TR_SEG_INFO0_0, rdata);
      tr_expect_loaded("SEG_INFO0(0)", rdata, 32'hC000_0000, 32'hC000_0000);
      tr_read(TR_SEG_INFO1_0, rdata);
      tr_expect_loaded("SEG_INFO1(0)", rdata, 32'hFFFF_FFFF, 32'h0002_0001);
      tr_read(TR_QUAL_ADDR, rdata);
      tr_expect_loaded("QUAL_ADDR", rdata, 32'hFFFF_FFFF, TR_LOAD_QUAL_ADDR);
      tr_write(TR_RD_PTR, 32'h0000_0000, 32'h0);
      polls = 0;
      rdata = 32'h0;
      while (rdata[31] !== 1'b1 && polls < 50) begin
        tr_read(TR_RD_DATA, rdata);
        polls = polls + 1;
      end
      tr_expect_loaded("RD_DATA word 0", rdata, 32'hC000_0000, 32'h8000_0000);
      tr_read(TR_STATUS, rdata);
      tr_expect_loaded("STATUS with an entry held", rdata, 32'h0000_0060, 32'h0000_0020);
    end
  endtask

  reg     [31:0] tr_rdata;
  integer        tr_edges_before;
  integer        tr_cycle;
  initial begin
    tr_unknown   = 0;
    tr_wrong     = 0;
    tr_checks    = 0;
    tr_clk_edges = 0;
    tr_seed      = 11;
    tr_phase     = "";
    tr_traffic   = 1'b0;
    tr_load_bus  = 1'b0;
    clk_i        = 1'b0;
    tr_clk_run   = 1'b1;
    test_mode_i  = 1'b0;
    rst_ni       = 1'b0;
    bus_valid_i  = 1'b0;
    bus_addr_i   = 32'h0;
    bus_data_i   = 32'h0;
    bus_ctrl_i   = 5'h0;
    trig_break_i = 1'b0;
    trig_wp_i    = 3'b0;
    trig_pin_i   = 1'b0;
    reg_valid_i  = 1'b0;
    reg_write_i  = 1'b0;
    reg_addr_i   = 8'h0;
    reg_wdata_i  = 32'h0;

    // 1. From X: rst_ni low with the clock running; every register read in reset, one per
    // clock, then released between edges.
    tr_phase     = "in reset from X";
    for (tr_cycle = 0; tr_cycle < TR_RESET_CLOCKS; tr_cycle = tr_cycle + 1) begin
      tr_read(tr_cycle[7:0], tr_rdata);
      tr_name(tr_cycle[7:0]);
      tr_compare(tr_what, tr_rdata, tr_reset_value(tr_cycle[7:0]));
    end
    tr_idle;
    #(0.3);
    rst_ni = 1'b1;
    tr_after_release("after the reset from X");

    // 2. Scan test mode: the loaded state, the clock stopped low, test_mode_i set, rst_ni
    // pulsed with no clock edge; the map read in the pulse and after it, then a write on
    // the first clock edge lands (the block is out of reset at once).
    tr_load("before the scan-mode pulse");
    tr_idle;
    @(negedge clk_i);
    tr_clk_run = 1'b0;
    #(4.0);
    test_mode_i     = 1'b1;
    tr_edges_before = tr_clk_edges;
    #(2.0);
    rst_ni = 1'b0;
    #(2.0);
    tr_phase = "scan-mode pulse, in reset";
    tr_sweep_static;
    rst_ni = 1'b1;
    #(2.0);
    tr_phase = "scan-mode pulse, released";
    tr_sweep_static;
    if (tr_clk_edges != tr_edges_before) begin
      $display("FAIL scan-mode pulse: %0d clock edges in the pulse",
               tr_clk_edges - tr_edges_before);
      tr_wrong = tr_wrong + 1;
    end
    reg_valid_i = 1'b1;
    reg_write_i = 1'b1;
    reg_addr_i  = TR_PRE;
    reg_wdata_i = TR_SCAN_PRE;
    #(1.0);
    clk_i = 1'b1;
    #(TR_CLK_HALF);
    clk_i       = 1'b0;
    reg_write_i = 1'b0;
    #(TR_CLK_HALF);
    tr_compare("PRE after the first clock edge", reg_rdata_o, TR_SCAN_PRE);
    reg_valid_i = 1'b0;
    #(1.0);

    // 3. Function again: rst_ni low, test_mode_i cleared while it is low, the clock
    // running; released, then the loaded state and a reset in operation with a fetch in
    // flight.
    rst_ni = 1'b0;
    #(1.0);
    test_mode_i = 1'b0;
    tr_clk_run  = 1'b1;
    tr_phase    = "in reset after scan mode";
    for (tr_cycle = 0; tr_cycle < 16; tr_cycle = tr_cycle + 1) begin
      tr_read(tr_cycle[7:0], tr_rdata);
      tr_name(tr_cycle[7:0]);
      tr_compare(tr_what, tr_rdata, tr_reset_value(tr_cycle[7:0]));
    end
    tr_idle;
    #(0.3);
    rst_ni = 1'b1;
    tr_after_release("after the reset following scan mode");
    tr_load("before the reset in operation");
    // RD_PTR lands at edge E; with no write the fetch enters the RAM inputs at E+2, the RAM
    // reads at E+3 and HELD would be set at E+4 ("Readout"): rst_ni falls between the two.
    // RD_PTR still (0, 0): only word 0 of entry 0 was read.
    tr_write(TR_RD_PTR, 32'h0000_0001, 32'h0);
    tr_idle;
    repeat (3) @(posedge clk_i);
    #(0.6);
    rst_ni   = 1'b0;
    tr_phase = "reset in operation, in reset";
    for (tr_cycle = 0; tr_cycle < TR_RESET_CLOCKS; tr_cycle = tr_cycle + 1) begin
      tr_read(tr_cycle[7:0], tr_rdata);
      tr_name(tr_cycle[7:0]);
      tr_compare(tr_what, tr_rdata, tr_reset_value(tr_cycle[7:0]));
    end
    tr_idle;
    #(0.3);
    rst_ni = 1'b1;
    tr_after_release("after the reset in operation");

    if (tr_unknown == 0 && tr_wrong == 0) begin
      $display("PASS gate_trace_reset: %0s, %0d checks in and after 3 resets and a scan pulse",
               "every register at its reset value and reg_rdata_o known", tr_checks);
    end else begin
      $display("FAIL gate_trace_reset: %0d unknown and %0d wrong values in %0d checks", tr_unknown,
               tr_wrong, tr_checks);
    end
    $finish;
  end
endmodule
