// Gate-level worked example: from flops and resets at X, the JTAG pins read IDCODE, select
// the debug chain, write 0x3F to debug control and read back 0x37 while the design halts
// within the landing budget; then two SPI frames read the identification register.
// Every expected value is taken from the specification.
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
  // Whole run bound in ns; the sequence needs about 10 us.
  localparam real GW_TIMEOUT = 100000.0;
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
      .trig_o          (),
      .ext_halt_i      (1'b0),
      .aux_valid_o     (),
      .aux_write_o     (),
      .aux_addr_o      (),
      .aux_wdata_o     (),
      .aux_rdata_i     (32'd0)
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

  reg [37:0] gw_captured;
  reg [ 3:0] gw_ir_captured;
  reg [39:0] gw_miso;
  initial begin
    gw_errors        = 0;
    gw_checks        = 0;
    gw_oe_errors     = 0;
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

    if (gw_oe_errors != 0) begin
      gw_errors = gw_errors + 1;
    end
    if (gw_errors == 0) begin
      $display("PASS gate_worked_example: IDCODE, control 0x3F/0x37, halt, SPI ID; %0d checks",
               gw_checks);
    end else begin
      $display(
          "FAIL gate_worked_example: %0d of %0d checks failed, %0d output-enable samples wrong",
          gw_errors, gw_checks, gw_oe_errors);
    end
    $finish;
  end
endmodule
