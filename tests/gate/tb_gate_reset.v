// Gate-level reset check: the mapped imp-watch netlist starts with every flop unknown,
// both resets are held low with clk_i and TCK running and SCLK idle, then released;
// every control output must be known in reset and on every system clock after it, and
// must show its reset value from the specification.
`timescale 1ns / 1ps
module tb_gate_reset;
  // Clock periods in ns ("Clocks and resets"); SCLK idles low between frames (mode 0).
  localparam real GR_CLK_HALF = 1.0;
  localparam real GR_TCK_HALF = 10.0;
  // Control outputs, in the order of gr_name: break_o down to spi_miso_oe_o.
  localparam integer GR_NUM_CTRL = 9;
  // Reset values: halt cause, control and mailbox registers all 0, so only
  // mbox_c2h_ready_o (NOT C2H_FULL) is 1; the TAP is in Test-Logic-Reset and CS_n is high.
  localparam [GR_NUM_CTRL-1:0] GR_RESET_VALUE = 9'b000000100;
  // System clocks checked after the release: more than two TCK periods.
  localparam integer GR_CHECK_CYCLES = 48;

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
  // tdo_o, spi_miso_o and mbox_h2c_data_o carry data, not control, and are not checked.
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

  wire [GR_NUM_CTRL-1:0] gr_ctrl = {
    break_o,
    freeze_o,
    dbgack_o,
    intdis_o,
    monitor_irq_o,
    mbox_h2c_valid_o,
    mbox_c2h_ready_o,
    tdo_oe_o,
    spi_miso_oe_o
  };

  function [8*16-1:0] gr_name;
    input integer bit_index;
    begin
      case (bit_index)
        8: gr_name = "break_o";
        7: gr_name = "freeze_o";
        6: gr_name = "dbgack_o";
        5: gr_name = "intdis_o";
        4: gr_name = "monitor_irq_o";
        3: gr_name = "mbox_h2c_valid_o";
        2: gr_name = "mbox_c2h_ready_o";
        1: gr_name = "tdo_oe_o";
        default: gr_name = "spi_miso_oe_o";
      endcase
    end
  endfunction

  integer gr_unknown;
  integer gr_wrong;
  integer gr_checks;

  // Counts each control output that is X or Z, and each known one off its reset value.
  task gr_check;
    input [8*16-1:0] phase;
    integer bit_index;
    begin
      gr_checks = gr_checks + 1;
      for (bit_index = 0; bit_index < GR_NUM_CTRL; bit_index = bit_index + 1) begin
        if (gr_ctrl[bit_index] !== 1'b0 && gr_ctrl[bit_index] !== 1'b1) begin
          if (gr_unknown < 20) begin
            $display("FAIL %0s: %0s is %b at %0t ps", phase, gr_name(bit_index),
                     gr_ctrl[bit_index], $time);
          end
          gr_unknown = gr_unknown + 1;
        end else if (gr_ctrl[bit_index] !== GR_RESET_VALUE[bit_index]) begin
          if (gr_wrong < 20) begin
            $display("FAIL %0s: %0s is %b, reset value %b, at %0t ps", phase, gr_name(bit_index),
                     gr_ctrl[bit_index], GR_RESET_VALUE[bit_index], $time);
          end
          gr_wrong = gr_wrong + 1;
        end
      end
    end
  endtask

  always #(GR_CLK_HALF) clk_i = ~clk_i;
  always #(GR_TCK_HALF) tck_i = ~tck_i;

  integer cycle;
  initial begin
    gr_unknown       = 0;
    gr_wrong         = 0;
    gr_checks        = 0;
    clk_i            = 1'b0;
    tck_i            = 1'b0;
    rst_ni           = 1'b0;
    trst_ni          = 1'b0;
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
    // Four TCK periods in reset, so the TCK-side reset synchronizer is clocked too.
    #(8.0 * GR_TCK_HALF);
    gr_check("in reset");
    // Releases away from both clocks' edges: TRST_n first with TMS high, then rst_ni.
    #(0.3);
    trst_ni = 1'b1;
    #(3.1 * GR_TCK_HALF);
    rst_ni = 1'b1;
    for (cycle = 0; cycle < GR_CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk_i);
      gr_check("after reset");
    end
    if (gr_unknown == 0 && gr_wrong == 0) begin
      $display("PASS gate_reset: %0d control outputs known and at reset value, %0d checks",
               GR_NUM_CTRL, gr_checks);
    end else begin
      $display("FAIL gate_reset: %0d unknown and %0d wrong output samples in %0d checks",
               gr_unknown, gr_wrong, gr_checks);
    end
    $finish;
  end
endmodule
