// Gate-level worked example: from flops and resets at X, the JTAG pins read IDCODE, select
// the debug chain, write 0x3F to debug control and read back 0x37 while the design halts
// within the landing budget; then two SPI frames read the identification register. Then
// SPI frames write AUX_ADDR and two AUX_DATA words and read one, and JTAG resumes and arms
// a trigger-only and a halting watchpoint that fire on bus cycles, so that trig_o and
// every auxiliary port output move. Every expected value is taken from the specification.
`timescale 1ns / 1ps
module tb_gate_worked_example;
  // Clock periods in ns ("Clocks and resets"); TCK and SCLK start off the system clock's grid.
  localparam real GW_CLK_HALF = 1.0;
  localparam real GW_TCK_HALF = 10.0;
  localparam real GW_TCK_PHASE = 0.35;
  localparam real GW_SCLK_HALF = 20.0;
  localparam real GW_SCLK_PHASE = 0.7;
  // CS_n high time between frames: one SCLK period, above the 6-clock minimum.
  localparam real GW_CS_HIGH = 40.0;
  // Whole run bound in ns; the sequence needs about 40 us.
  localparam real GW_TIMEOUT = 200000.0;
  // "Crossings": a write reaches its register within 4 system clocks of the Update-DR fall,
  // and DBGRQ reaches DBGACK within the same budget.
  localparam integer GW_LANDING_BUDGET = 4;
  localparam [31:0] GW_IDCODE = 32'h2A3B4C5D;
  localparam [3:0] GW_IR_CAPTURE = 4'b0001;
  localparam [3:0] GW_IR_SCAN_N = 4'b0010;
  localparam [3:0] GW_IR_INTEST = 4'b1100;
  localparam [3:0] GW_SELECT_CAPTURE = 4'b1000;
  localparam [3:0] GW_SELECT_DEBUG = 4'd2;
  // Debug chain frames {write, address[4:0], data[31:0]}; captures {READY, address, data}.
  localparam [37:0] GW_WRITE_CONTROL = {1'b1, 5'h00, 32'h0000003F};
  localparam [37:0] GW_READ_CONTROL = {1'b0, 5'h00, 32'h00000000};
  localparam [37:0] GW_READY_IDLE = {1'b1, 5'h00, 32'h00000000};
  localparam [37:0] GW_READY_WRITTEN = {1'b1, 5'h00, 32'h00000000};
  // Control reads back 0x37: SBZ (bit 3) always reads 0.
  localparam [37:0] GW_READY_CONTROL = {1'b1, 5'h00, 32'h00000037};
  // SPI frames {2'b00, write, address[4:0], data[31:0]}; responses {BUSY, ERROR, DONE,
  // address, data}. Identification: version 0x02 in bits 7:0, NUM_WP = 2 in bits 11:8,
  // EXT_BSCAN = 0 in bit 16.
  localparam [39:0] GW_SPI_READ_ID = {2'b00, 1'b0, 5'h1F, 32'h00000000};
  localparam [39:0] GW_SPI_FIRST_RESPONSE = 40'h0;
  localparam [39:0] GW_SPI_ID_RESPONSE = {3'b001, 5'h1F, 32'h00000202};
  // Auxiliary register port: AUX_ADDR (0x0F) with AUTOINC (bit 31) and INDEX 0xFE, so the
  // accesses use INDEX 0xFE, 0xFF and 0x00 (modulo 256) and leave it at 0x01. The two
  // written words are complements, so every bit of aux_wdata_o is 1 in one of them.
  localparam [4:0] GW_AUX_ADDR = 5'h0F;
  localparam [4:0] GW_AUX_DATA = 5'h17;
  localparam [7:0] GW_AUX_INDEX = 8'hFE;
  localparam [31:0] GW_AUX_ADDR_VALUE = {1'b1, 23'h0, GW_AUX_INDEX};
  localparam [31:0] GW_AUX_WORD = 32'hA5C3_1E0F;
  localparam [31:0] GW_AUX_RDATA = 32'h3C96_5AE1;
  // Writes answer {DONE, address echo, data 0}; a read answers its data ("SPI slave").
  localparam integer GW_AUX_ACCESSES = 3;
  // Resume and watchpoints ("Halt protocol", "Watchpoint registers"): control 0, then W1C
  // of REQ (halt cause bit 3). Watchpoint n at 0x08 + 8n: address value (index 0), data
  // mask (3) all ones, control mask (5) 0xFF (every control bit ignored), control value
  // (4) ENABLE (bit 8) with ACTION (12:11) 10 trigger only for watchpoint 0 and 11 halt
  // for watchpoint 1.
  localparam [31:0] GW_CAUSE_REQ = 32'h0000_0008;
  localparam [31:0] GW_WP0_ADDR = 32'h0000_1000;
  localparam [31:0] GW_WP1_ADDR = 32'h0000_2000;
  localparam [31:0] GW_WP0_CONTROL = 32'h0000_1100;
  localparam [31:0] GW_WP1_CONTROL = 32'h0000_1900;
  localparam [31:0] GW_NO_WP_ADDR = 32'h0000_3000;

  reg         clk_i;
  reg         rst_ni;
  reg         tck_i;
  reg         tms_i;
  reg         tdi_i;
  reg         trst_ni;
  reg         spi_sclk_i;
  reg         spi_cs_ni;
  reg         spi_mosi_i;
  reg         bus_valid_i;
  reg  [31:0] bus_addr_i;
  reg  [31:0] bus_data_i;
  reg  [ 4:0] bus_ctrl_i;
  reg  [ 1:0] bus_extern_i;
  reg         mbox_h2c_ready_i;
  reg  [31:0] mbox_c2h_data_i;
  reg         mbox_c2h_valid_i;
  reg  [31:0] aux_rdata_i;
  wire        tdo_o;
  wire        tdo_oe_o;
  wire        spi_miso_o;
  wire        spi_miso_oe_o;
  wire        break_o;
  wire        freeze_o;
  wire        dbgack_o;
  wire        intdis_o;
  wire        monitor_irq_o;
  wire [31:0] mbox_h2c_data_o;
  wire        mbox_h2c_valid_o;
  wire        mbox_c2h_ready_o;
  wire [ 1:0] trig_o;
  wire        aux_valid_o;
  wire        aux_write_o;
  wire [ 7:0] aux_addr_o;
  wire [31:0] aux_wdata_o;

  // The netlist is mapped with NUM_WP = 2 and the default widths, and has no parameters.
  imp_watch u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (1'b0),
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
      .ext_halt_i      (1'b0),
      .aux_valid_o     (aux_valid_o),
      .aux_write_o     (aux_write_o),
      .aux_addr_o      (aux_addr_o),
      .aux_wdata_o     (aux_wdata_o),
      .aux_rdata_i     (aux_rdata_i)
  );

  integer gw_errors;
  integer gw_checks;
  integer gw_oe_errors;
  reg     gw_tdo_bit;

  // Compares a value, X and Z included, against the specification's value.
  task gw_expect;
    input [8*40-1:0] what;
    input [39:0] got;
    input [39:0] expected;
    begin
      gw_checks = gw_checks + 1;
      if (got !== expected) begin
        $display("FAIL %0s: got 0x%h, expected 0x%h, at %0t ps", what, got, expected, $time);
        gw_errors = gw_errors + 1;
      end
    end
  endtask

  // One TCK period: TMS and TDI change after the falling edge, TDO is taken at the rising
  // edge that samples them (TDO itself changes on falling TCK).
  task gw_tck_step;
    input tms;
    input tdi;
    begin
      @(negedge tck_i);
      tms_i = tms;
      tdi_i = tdi;
      @(posedge tck_i);
      gw_tdo_bit = tdo_o;
    end
  endtask

  // Shifts length bits from Shift-IR or Shift-DR, bit 0 first, and ends in Exit1;
  // tdo_oe_o must be 1 at every shifting edge.
  task gw_shift;
    input integer length;
    input [37:0] data_in;
    output [37:0] data_out;
    integer bit_index;
    begin
      data_out = 38'h0;
      for (bit_index = 0; bit_index < length; bit_index = bit_index + 1) begin
        gw_tck_step(bit_index == length - 1, data_in[bit_index]);
        data_out[bit_index] = gw_tdo_bit;
        if (tdo_oe_o !== 1'b1) begin
          if (gw_oe_errors == 0) begin
            $display("FAIL tdo_oe_o is %b while shifting, at %0t ps", tdo_oe_o, $time);
          end
          gw_oe_errors = gw_oe_errors + 1;
        end
      end
    end
  endtask

  // From Run-Test/Idle through an IR scan and back, one TCK in Run-Test/Idle.
  task gw_ir_scan;
    input [3:0] ir_in;
    output [3:0] ir_out;
    reg [37:0] shifted_out;
    begin
      gw_tck_step(1'b1, 1'b0);
      gw_tck_step(1'b1, 1'b0);
      gw_tck_step(1'b0, 1'b0);
      gw_tck_step(1'b0, 1'b0);
      gw_shift(4, {34'h0, ir_in}, shifted_out);
      ir_out = shifted_out[3:0];
      gw_tck_step(1'b1, 1'b0);
      gw_tck_step(1'b0, 1'b0);
    end
  endtask

  // From Run-Test/Idle through Capture-DR and Shift-DR into Update-DR.
  task gw_dr_scan;
    input integer length;
    input [37:0] data_in;
    output [37:0] data_out;
    begin
      gw_tck_step(1'b1, 1'b0);
      gw_tck_step(1'b0, 1'b0);
      gw_tck_step(1'b0, 1'b0);
      gw_shift(length, data_in, data_out);
      gw_tck_step(1'b1, 1'b0);
    end
  endtask

  // Leaves Update-DR for Run-Test/Idle; the falling edge in Update-DR launches the request.
  task gw_leave_update;
    begin
      gw_tck_step(1'b0, 1'b0);
    end
  endtask

  // Leaves Update-DR after the control write and watches the halt outputs over the system
  // edges that follow its falling edge: all 0 before, all 1 by the landing budget.
  task gw_leave_update_landing;
    integer clk_edge;
    integer break_edge;
    integer dbgack_edge;
    integer intdis_edge;
    begin
      break_edge  = 0;
      dbgack_edge = 0;
      intdis_edge = 0;
      @(negedge tck_i);
      tms_i = 1'b0;
      tdi_i = 1'b0;
      gw_expect("halt outputs at the Update-DR fall", {37'h0, break_o, dbgack_o, intdis_o}, 40'h0);
      for (clk_edge = 1; clk_edge <= GW_LANDING_BUDGET; clk_edge = clk_edge + 1) begin
        @(posedge clk_i);
        #(0.2);
        if (break_edge == 0 && break_o === 1'b1) break_edge = clk_edge;
        if (dbgack_edge == 0 && dbgack_o === 1'b1) dbgack_edge = clk_edge;
        if (intdis_edge == 0 && intdis_o === 1'b1) intdis_edge = clk_edge;
      end
      gw_expect("break_o, dbgack_o, intdis_o after edge 4", {37'h0, break_o, dbgack_o, intdis_o},
                40'h7);
      $display("landing: break_o at edge %0d, dbgack_o at %0d, intdis_o at %0d (0 = not by %0d)",
               break_edge, dbgack_edge, intdis_edge, GW_LANDING_BUDGET);
      @(posedge tck_i);
    end
  endtask

  // One mode-0 SPI frame, MSB first: MOSI changes after falling SCLK, MISO is taken just
  // before the rising edge; spi_miso_oe_o must be 1 while CS_n is low.
  task gw_spi_frame;
    input [39:0] mosi_frame;
    output [39:0] miso_frame;
    integer bit_index;
    begin
      miso_frame = 40'h0;
      spi_cs_ni  = 1'b0;
      for (bit_index = 39; bit_index >= 0; bit_index = bit_index - 1) begin
        spi_mosi_i = mosi_frame[bit_index];
        #(GW_SCLK_HALF);
        miso_frame[bit_index] = spi_miso_o;
        if (spi_miso_oe_o !== 1'b1) begin
          if (gw_oe_errors == 0) begin
            $display("FAIL spi_miso_oe_o is %b in a frame, at %0t ps", spi_miso_oe_o, $time);
          end
          gw_oe_errors = gw_oe_errors + 1;
        end
        spi_sclk_i = 1'b1;
        #(GW_SCLK_HALF);
        spi_sclk_i = 1'b0;
      end
      #(GW_SCLK_HALF);
      spi_cs_ni = 1'b1;
      #(GW_CS_HIGH);
    end
  endtask

  always #(GW_CLK_HALF) clk_i = ~clk_i;

  // Rising clk_i edges since the start, and after reset, at every falling edge (mid
  // cycle): trig_o and the auxiliary port known, each trig_o pulse and each aux_valid_o
  // cycle recorded with the edge that launched it.
  integer        gw_clk_edge;
  reg            gw_watch;
  integer        gw_unknown;
  integer        gw_trig_count[                0:1];
  integer        gw_trig_edge [                0:1];
  integer        gw_aux_count;
  reg            gw_aux_write [0:GW_AUX_ACCESSES-1];
  reg     [ 7:0] gw_aux_addr  [0:GW_AUX_ACCESSES-1];
  reg     [31:0] gw_aux_wdata [0:GW_AUX_ACCESSES-1];
  integer        gw_bit;
  initial gw_clk_edge = 0;
  always @(posedge clk_i) gw_clk_edge = gw_clk_edge + 1;
  always @(negedge clk_i) begin
    if (gw_watch) begin
      if (^{trig_o, aux_valid_o, aux_write_o, aux_addr_o, aux_wdata_o} === 1'bx) begin
        if (gw_unknown == 0) begin
          $display("FAIL trig_o %b, aux_valid_o %b, aux_write_o %b, aux_addr_o %h or %0s %h, %0s",
                   trig_o, aux_valid_o, aux_write_o, aux_addr_o, "aux_wdata_o", aux_wdata_o,
                   "unknown after reset");
        end
        gw_unknown = gw_unknown + 1;
      end
      for (gw_bit = 0; gw_bit < 2; gw_bit = gw_bit + 1) begin
        if (trig_o[gw_bit] === 1'b1) begin
          gw_trig_count[gw_bit] = gw_trig_count[gw_bit] + 1;
          gw_trig_edge[gw_bit]  = gw_clk_edge;
        end
      end
      if (aux_valid_o === 1'b1) begin
        if (gw_aux_count < GW_AUX_ACCESSES) begin
          gw_aux_write[gw_aux_count] = aux_write_o;
          gw_aux_addr[gw_aux_count]  = aux_addr_o;
          gw_aux_wdata[gw_aux_count] = aux_wdata_o;
        end
        gw_aux_count = gw_aux_count + 1;
      end
    end
  end

  // One debug-chain write over JTAG from Run-Test/Idle, back in Run-Test/Idle.
  task gw_jtag_write;
    input [4:0] address;
    input [31:0] data;
    reg [37:0] shifted_out;
    begin
      gw_dr_scan(38, {1'b1, address, data}, shifted_out);
      gw_leave_update;
      repeat (2) gw_tck_step(1'b0, 1'b0);
    end
  endtask

  // One bus cycle, sampled at the next rising clk_i edge (edge N, returned); the bus is
  // idle again from the falling edge after it.
  task gw_bus_cycle;
    input [31:0] address;
    output integer sample_edge;
    begin
      @(negedge clk_i);
      bus_valid_i = 1'b1;
      bus_addr_i  = address;
      bus_data_i  = ~address;
      bus_ctrl_i  = 5'h0B;
      @(posedge clk_i);
      // Read at the falling edge, after the rising edge has counted itself.
      @(negedge clk_i);
      sample_edge = gw_clk_edge;
      bus_valid_i = 1'b0;
      bus_addr_i  = 32'h0;
      bus_data_i  = 32'h0;
      bus_ctrl_i  = 5'h0;
      repeat (4) @(negedge clk_i);
    end
  endtask

  initial begin
    tck_i = 1'b0;
    #(GW_TCK_PHASE);
    forever #(GW_TCK_HALF) tck_i = ~tck_i;
  end

  initial begin
    #(GW_TIMEOUT);
    $display("FAIL gate_worked_example: time-out at %0t ps", $time);
    $finish;
  end

  reg     [37:0] gw_captured;
  reg     [ 3:0] gw_ir_captured;
  reg     [39:0] gw_miso;
  integer        gw_access;
  integer        gw_edge;
  reg     [39:0] gw_got;
  reg     [39:0] gw_want;
  initial begin
    gw_errors        = 0;
    gw_checks        = 0;
    gw_oe_errors     = 0;
    gw_watch         = 1'b0;
    gw_unknown       = 0;
    gw_trig_count[0] = 0;
    gw_trig_count[1] = 0;
    gw_trig_edge[0]  = 0;
    gw_trig_edge[1]  = 0;
    gw_aux_count     = 0;
    aux_rdata_i      = 32'h0;
    clk_i            = 1'b0;
    rst_ni           = 1'bx;
    trst_ni          = 1'bx;
    tms_i            = 1'b1;
    tdi_i            = 1'b0;
    spi_sclk_i       = 1'b0;
    spi_cs_ni        = 1'b1;
    spi_mosi_i       = 1'b0;
    bus_valid_i      = 1'b0;
    bus_addr_i       = 32'h0;
    bus_data_i       = 32'h0;
    bus_ctrl_i       = 5'h0;
    bus_extern_i     = 2'h0;
    mbox_h2c_ready_i = 1'b0;
    mbox_c2h_data_i  = 32'h0;
    mbox_c2h_valid_i = 1'b0;
    // Both resets start unknown, then are held low for four TCK periods with the clocks
    // running; TRST_n is released first with TMS high, then rst_ni.
    #(3.0 * GW_CLK_HALF);
    rst_ni  = 1'b0;
    trst_ni = 1'b0;
    #(8.0 * GW_TCK_HALF);
    trst_ni = 1'b1;
    #(3.1 * GW_TCK_HALF);
    rst_ni = 1'b1;
    @(negedge clk_i);
    gw_watch = 1'b1;
    // Test-Logic-Reset for six TCKs while the channel's TCK half leaves reset.
    repeat (6) gw_tck_step(1'b1, 1'b0);
    gw_tck_step(1'b0, 1'b0);

    // IDCODE is the instruction after Test-Logic-Reset.
    gw_dr_scan(32, 38'h0, gw_captured);
    gw_leave_update;
    gw_expect("IDCODE", {8'h0, gw_captured[31:0]}, {8'h0, GW_IDCODE});

    gw_ir_scan(GW_IR_SCAN_N, gw_ir_captured);
    gw_expect("Capture-IR before SCAN_N", {36'h0, gw_ir_captured}, {36'h0, GW_IR_CAPTURE});
    gw_dr_scan(4, {34'h0, GW_SELECT_DEBUG}, gw_captured);
    gw_leave_update;
    gw_expect("select capture", {36'h0, gw_captured[3:0]}, {36'h0, GW_SELECT_CAPTURE});
    gw_ir_scan(GW_IR_INTEST, gw_ir_captured);
    gw_expect("Capture-IR before INTEST", {36'h0, gw_ir_captured}, {36'h0, GW_IR_CAPTURE});

    // The worked example: write 0x3F to debug control (sets DBGRQ, so the design halts).
    gw_dr_scan(38, GW_WRITE_CONTROL, gw_captured);
    gw_leave_update_landing;
    gw_expect("capture before the write", {2'b0, gw_captured}, {2'b0, GW_READY_IDLE});
    gw_dr_scan(38, GW_READ_CONTROL, gw_captured);
    gw_leave_update;
    gw_expect("capture after the write", {2'b0, gw_captured}, {2'b0, GW_READY_WRITTEN});
    gw_dr_scan(38, GW_READ_CONTROL, gw_captured);
    gw_leave_update;
    gw_expect("capture of the control read", {2'b0, gw_captured}, {2'b0, GW_READY_CONTROL});
    gw_expect("halt outputs after the scans", {37'h0, break_o, dbgack_o, intdis_o}, 40'h7);

    // Four TCKs in Run-Test/Idle close the access window before the SPI frames.
    repeat (4) gw_tck_step(1'b0, 1'b0);
    #(GW_SCLK_PHASE);
    gw_spi_frame(GW_SPI_READ_ID, gw_miso);
    gw_expect("first SPI response", gw_miso, GW_SPI_FIRST_RESPONSE);
    gw_spi_frame(GW_SPI_READ_ID, gw_miso);
    gw_expect("SPI response of the identification read", gw_miso, GW_SPI_ID_RESPONSE);

    // Auxiliary port over SPI: nothing has moved it yet.
    gw_expect("aux_addr_o and trig_o before any access", {30'h0, aux_addr_o, trig_o}, 40'h0);
    gw_spi_frame({2'b00, 1'b1, GW_AUX_ADDR, GW_AUX_ADDR_VALUE}, gw_miso);
    gw_expect("SPI response before the AUX_ADDR write", gw_miso, GW_SPI_ID_RESPONSE);
    gw_expect("aux_addr_o after the AUX_ADDR write", {32'h0, aux_addr_o}, {32'h0, GW_AUX_INDEX});
    gw_expect("aux_valid_o cycles after AUX_ADDR write", gw_aux_count, 0);
    gw_spi_frame({2'b00, 1'b1, GW_AUX_DATA, GW_AUX_WORD}, gw_miso);
    gw_expect("SPI response of the AUX_ADDR write", gw_miso, {3'b001, GW_AUX_ADDR, 32'h0});
    gw_spi_frame({2'b00, 1'b1, GW_AUX_DATA, ~GW_AUX_WORD}, gw_miso);
    gw_expect("SPI response of AUX_DATA write 1", gw_miso, {3'b001, GW_AUX_DATA, 32'h0});
    // The companion answers the read from its own flops.
    aux_rdata_i = GW_AUX_RDATA;
    gw_spi_frame({2'b00, 1'b0, GW_AUX_DATA, 32'h0}, gw_miso);
    gw_expect("SPI response of AUX_DATA write 2", gw_miso, {3'b001, GW_AUX_DATA, 32'h0});
    gw_spi_frame(GW_SPI_READ_ID, gw_miso);
    aux_rdata_i = 32'h0;
    gw_expect("SPI response of the AUX_DATA read", gw_miso, {3'b001, GW_AUX_DATA, GW_AUX_RDATA});
    gw_expect("aux_addr_o after three accesses", {32'h0, aux_addr_o}, 40'h01);
    // One aux_valid_o cycle per access, with the write flag, INDEX and data of that access.
    gw_expect("aux_valid_o cycles", gw_aux_count, GW_AUX_ACCESSES);
    for (gw_access = 0; gw_access < GW_AUX_ACCESSES; gw_access = gw_access + 1) begin
      gw_got  = {31'h0, gw_aux_write[gw_access], gw_aux_addr[gw_access]};
      gw_want = {31'h0, gw_access < 2, GW_AUX_INDEX + gw_access[7:0]};
      gw_expect("aux_write_o and aux_addr_o of an access", gw_got, gw_want);
      if (gw_access < 2) begin
        gw_want = {8'h0, gw_access == 0 ? GW_AUX_WORD : ~GW_AUX_WORD};
        gw_expect("aux_wdata_o of a write", {8'h0, gw_aux_wdata[gw_access]}, gw_want);
      end
    end

    // Resume over JTAG: DBGRQ and DISABLE off, then REQ cleared; break_o falls.
    repeat (4) gw_tck_step(1'b0, 1'b0);
    gw_jtag_write(5'h00, 32'h0);
    gw_jtag_write(5'h02, GW_CAUSE_REQ);
    gw_expect("halt outputs after the resume", {37'h0, break_o, dbgack_o, intdis_o}, 40'h0);
    // Watchpoint 0 trigger only, watchpoint 1 halting; control value (ENABLE) last.
    gw_jtag_write(5'h08, GW_WP0_ADDR);
    gw_jtag_write(5'h0B, 32'hFFFF_FFFF);
    gw_jtag_write(5'h0D, 32'h0000_00FF);
    gw_jtag_write(5'h0C, GW_WP0_CONTROL);
    gw_jtag_write(5'h10, GW_WP1_ADDR);
    gw_jtag_write(5'h13, 32'hFFFF_FFFF);
    gw_jtag_write(5'h15, 32'h0000_00FF);
    gw_jtag_write(5'h14, GW_WP1_CONTROL);
    gw_expect("trig_o before any bus cycle", {38'h0, trig_o}, 40'h0);
    // A cycle that matches neither: no pulse.
    gw_bus_cycle(GW_NO_WP_ADDR, gw_edge);
    gw_got = {8'h0, gw_trig_count[0][15:0], gw_trig_count[1][15:0]};
    gw_expect("trig_o after a cycle matching none", gw_got, 40'h0);
    // Watchpoint 0 fires on the cycle sampled at edge N: trig_o[0] high for the one clock
    // from N+1, no halt.
    gw_bus_cycle(GW_WP0_ADDR, gw_edge);
    gw_expect("trig_o[0] pulses, clocks high", {8'h0, gw_trig_count[0]}, 40'h1);
    gw_expect("trig_o[0] edge after sampling edge", {8'h0, gw_trig_edge[0] - gw_edge}, 40'h1);
    gw_expect("trig_o[1] pulses after watchpoint 0", {8'h0, gw_trig_count[1]}, 40'h0);
    gw_expect("break_o after a trigger-only fire", {39'h0, break_o}, 40'h0);
    // Watchpoint 1 halts: trig_o[1] for one clock from N+1, break_o from N+1 on.
    gw_bus_cycle(GW_WP1_ADDR, gw_edge);
    gw_expect("trig_o[1] pulses, clocks high", {8'h0, gw_trig_count[1]}, 40'h1);
    gw_expect("trig_o[1] edge after sampling edge", {8'h0, gw_trig_edge[1] - gw_edge}, 40'h1);
    gw_expect("trig_o[0] pulses after watchpoint 1", {8'h0, gw_trig_count[0]}, 40'h1);
    gw_expect("break_o after a halting fire", {39'h0, break_o}, 40'h1);
    gw_expect("trig_o, aux outputs known after reset", {8'h0, gw_unknown}, 40'h0);
    gw_expect("aux_valid_o cycles at the end", gw_aux_count, GW_AUX_ACCESSES);

    if (gw_oe_errors != 0) begin
      gw_errors = gw_errors + 1;
    end
    if (gw_errors == 0) begin
      $display("PASS gate_worked_example: IDCODE, control 0x3F/0x37, halt, SPI ID, %0s; %0d checks",
               "AUX_ADDR and AUX_DATA, trig_o of both watchpoints", gw_checks);
    end else begin
      $display(
          "FAIL gate_worked_example: %0d of %0d checks failed, %0d output-enable samples wrong",
          gw_errors, gw_checks, gw_oe_errors);
    end
    $finish;
  end
endmodule
