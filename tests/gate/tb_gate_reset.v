// Gate-level reset check from X, with trst_ni driven from a power-on reset ANDed with a
// TRST_n pin ("Power-up of the TAP"). Scan test mode first: clocks stopped, rst_ni and the
// power-on reset pulsed with no clock edge, the block out of reset on the first clk_i
// edge; then, after JTAG writes in scan test mode, a second rst_ni pulse with no clock
// edge; then function: both resets held low with clk_i and TCK running and SCLK idle,
// then released. Every control output and the auxiliary port's outputs must be known and
// at the specification's reset value in and after each reset, except mbox_c2h_ready_o,
// which rises on the first clk_i edge after the mailbox leaves reset.
`timescale 1ns / 1ps
module tb_gate_reset;
  // Clock periods in ns ("Clocks and resets"); SCLK idles low between frames (mode 0).
  localparam real GR_CLK_HALF = 1.0;
  localparam real GR_TCK_HALF = 10.0;
  // Checked outputs, in the order of gr_name: break_o down to spi_miso_oe_o, then
  // trig_o[1:0], aux_valid_o, aux_write_o, aux_addr_o[7:0] and aux_wdata_o[31:0].
  localparam integer GR_NUM_CTRL = 53;
  // Reset values: halt cause, control and mailbox registers all 0, and mbox_c2h_ready_o
  // is a flop with reset value 0, so every checked output is 0; the TAP is in
  // Test-Logic-Reset or Run-Test/Idle and CS_n is high. Watchpoints come out disabled, so
  // trig_o is 0; no access is in flight, so aux_valid_o, aux_write_o and aux_wdata_o are 0
  // ("Auxiliary register port": 0 between accesses), and aux_addr_o is AUX_ADDR's INDEX,
  // reset 0.
  localparam [GR_NUM_CTRL-1:0] GR_RESET_VALUE = {9'b000000000, 2'b00, 1'b0, 1'b0, 8'h00, 32'h0};
  // Out of reset with C2H empty, after the first clk_i edge: as at reset but
  // mbox_c2h_ready_o (NOT C2H_FULL as after the edge) is 1.
  localparam [GR_NUM_CTRL-1:0] GR_READY_VALUE = {9'b000000100, 2'b00, 1'b0, 1'b0, 8'h00, 32'h0};
  // Rising clk_i edges after a functional rst_ni release until mbox_c2h_ready_o is 1: the
  // reset synchronizer releases the mailbox on the second ("Clocks and resets"), ready
  // rises on the next.
  localparam integer GR_READY_RISE_EDGE = 3;
  // After control 0x3F (DBGRQ, DBGACK, INTDIS, MON_EN, DISABLE), a host word waiting and a
  // chip word taken: halted, so break_o, freeze_o, dbgack_o and intdis_o are 1; no MON
  // bit (DISABLE blocks every hit); H2C_FULL and C2H_FULL set; TAP in Run-Test/Idle. No
  // watchpoint fires (DISABLE, and halted), no access is in flight and AUX_ADDR was not
  // written, so the auxiliary port is as at reset.
  localparam [GR_NUM_CTRL-1:0] GR_LOADED_VALUE = {9'b111101000, 2'b00, 1'b0, 1'b0, 8'h00, 32'h0};
  // System clocks checked after the release: more than two TCK periods.
  localparam integer GR_CHECK_CYCLES = 48;
  localparam [3:0] GR_IR_SCAN_N = 4'b0010;
  localparam [3:0] GR_IR_INTEST = 4'b1100;
  localparam [3:0] GR_SELECT_DEBUG = 4'd2;
  // Debug chain frames {write, address[4:0], data[31:0]}.
  localparam [37:0] GR_WRITE_CONTROL = {1'b1, 5'h00, 32'h0000003F};
  localparam [37:0] GR_WRITE_MAILBOX = {1'b1, 5'h05, 32'h5A5AA5A5};

  reg         clk_i;
  reg         rst_ni;
  reg         test_mode_i;
  reg         tck_i;
  reg         tms_i;
  reg         tdi_i;
  // TRST_n as the chip makes it: its power-on reset ANDed with the TRST_n pin.
  reg         gr_por_n;
  reg         gr_trst_pin_n;
  wire        trst_ni = gr_por_n & gr_trst_pin_n;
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
  wire [ 1:0] trig_o;
  wire        aux_valid_o;
  wire        aux_write_o;
  wire [ 7:0] aux_addr_o;
  wire [31:0] aux_wdata_o;

  // The netlist is mapped with NUM_WP = 2 and the default widths, and has no parameters.
  imp_watch u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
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
    spi_miso_oe_o,
    trig_o,
    aux_valid_o,
    aux_write_o,
    aux_addr_o,
    aux_wdata_o
  };

  // The port of a bit of gr_ctrl; gr_port_bit gives the bit within that port.
  function [8*16-1:0] gr_name;
    input integer bit_index;
    begin
      if (bit_index < 32) gr_name = "aux_wdata_o";
      else if (bit_index < 40) gr_name = "aux_addr_o";
      else if (bit_index < 44) begin
        case (bit_index)
          40: gr_name = "aux_write_o";
          41: gr_name = "aux_valid_o";
          default: gr_name = "trig_o";
        endcase
      end else begin
        case (bit_index)
          52: gr_name = "break_o";
          51: gr_name = "freeze_o";
          50: gr_name = "dbgack_o";
          49: gr_name = "intdis_o";
          48: gr_name = "monitor_irq_o";
          47: gr_name = "mbox_h2c_valid_o";
          46: gr_name = "mbox_c2h_ready_o";
          45: gr_name = "tdo_oe_o";
          default: gr_name = "spi_miso_oe_o";
        endcase
      end
    end
  endfunction

  function integer gr_port_bit;
    input integer bit_index;
    begin
      if (bit_index < 32) gr_port_bit = bit_index;
      else if (bit_index < 40) gr_port_bit = bit_index - 32;
      else if (bit_index == 42 || bit_index == 43) gr_port_bit = bit_index - 42;
      else gr_port_bit = 0;
    end
  endfunction

  integer gr_unknown;
  integer gr_wrong;
  integer gr_checks;
  integer gr_clk_edges;
  integer gr_clk_rises;

  // Counts each control output that is X or Z, and each known one off its expected value.
  task gr_check_value;
    input [8*32-1:0] phase;
    input [GR_NUM_CTRL-1:0] expected;
    integer bit_index;
    begin
      gr_checks = gr_checks + 1;
      for (bit_index = 0; bit_index < GR_NUM_CTRL; bit_index = bit_index + 1) begin
        if (gr_ctrl[bit_index] !== 1'b0 && gr_ctrl[bit_index] !== 1'b1) begin
          if (gr_unknown < 20) begin
            $display("FAIL %0s: %0s[%0d] is %b at %0t ps", phase, gr_name(bit_index), gr_port_bit(
                     bit_index), gr_ctrl[bit_index], $time);
          end
          gr_unknown = gr_unknown + 1;
        end else if (gr_ctrl[bit_index] !== expected[bit_index]) begin
          if (gr_wrong < 20) begin
            $display("FAIL %0s: %0s[%0d] is %b, expected %b, at %0t ps", phase, gr_name(bit_index),
                     gr_port_bit(bit_index), gr_ctrl[bit_index], expected[bit_index], $time);
          end
          gr_wrong = gr_wrong + 1;
        end
      end
    end
  endtask

  task gr_check;
    input [8*32-1:0] phase;
    begin
      gr_check_value(phase, GR_RESET_VALUE);
    end
  endtask

  // Clocks that can be stopped low: clk_i and TCK toggle only while their run flag is set.
  reg gr_clk_run;
  reg gr_tck_run;
  always #(GR_CLK_HALF) if (gr_clk_run) clk_i = ~clk_i;
  always #(GR_TCK_HALF) if (gr_tck_run) tck_i = ~tck_i;
  always @(clk_i or tck_i) gr_clk_edges = gr_clk_edges + 1;
  always @(posedge clk_i) gr_clk_rises = gr_clk_rises + 1;
  // Time of the last clk_i edge, to check that the functional release is away from it.
  realtime gr_clk_edge_time;
  always @(clk_i) gr_clk_edge_time = $realtime;

  // One TCK period: TMS and TDI change after the falling edge.
  task gr_tck_step;
    input tms;
    input tdi;
    begin
      @(negedge tck_i);
      tms_i = tms;
      tdi_i = tdi;
      @(posedge tck_i);
    end
  endtask

  // Shifts length bits from Shift-IR or Shift-DR, bit 0 first, and ends in Exit1.
  task gr_shift;
    input integer length;
    input [37:0] data_in;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < length; bit_index = bit_index + 1) begin
        gr_tck_step(bit_index == length - 1, data_in[bit_index]);
      end
    end
  endtask

  // From Run-Test/Idle through an IR scan and back, one TCK in Run-Test/Idle.
  task gr_ir_scan;
    input [3:0] ir_in;
    begin
      gr_tck_step(1'b1, 1'b0);
      gr_tck_step(1'b1, 1'b0);
      gr_tck_step(1'b0, 1'b0);
      gr_tck_step(1'b0, 1'b0);
      gr_shift(4, {34'h0, ir_in});
      gr_tck_step(1'b1, 1'b0);
      gr_tck_step(1'b0, 1'b0);
    end
  endtask

  // From Run-Test/Idle through a DR scan and Update-DR back to Run-Test/Idle, then four
  // TCKs there: the request lands well within them.
  task gr_dr_scan;
    input integer length;
    input [37:0] data_in;
    begin
      gr_tck_step(1'b1, 1'b0);
      gr_tck_step(1'b0, 1'b0);
      gr_tck_step(1'b0, 1'b0);
      gr_shift(length, data_in);
      gr_tck_step(1'b1, 1'b0);
      gr_tck_step(1'b0, 1'b0);
      repeat (4) gr_tck_step(1'b0, 1'b0);
    end
  endtask

  // Stops clk_i and TCK low, each just after a falling edge.
  task gr_stop_clocks;
    begin
      @(negedge tck_i);
      gr_tck_run = 1'b0;
      @(negedge clk_i);
      gr_clk_run = 1'b0;
      #(4.0 * GR_TCK_HALF);
    end
  endtask

  integer cycle;
  integer edges_before;
  initial begin
    gr_unknown       = 0;
    gr_wrong         = 0;
    gr_checks        = 0;
    gr_clk_edges     = 0;
    gr_clk_rises     = 0;
    gr_clk_edge_time = 0.0;
    gr_clk_run       = 1'b0;
    gr_tck_run       = 1'b0;
    clk_i            = 1'b0;
    tck_i            = 1'b0;
    rst_ni           = 1'b1;
    test_mode_i      = 1'b1;
    gr_por_n         = 1'b1;
    gr_trst_pin_n    = 1'b1;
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

    // Scan test mode from X, clocks stopped: rst_ni and the power-on reset pulsed with no
    // clock edge; the derived resets are rst_ni itself, the TAP is reset by TRST_n.
    #(5.0);
    edges_before = gr_clk_edges;
    rst_ni       = 1'b0;
    gr_por_n     = 1'b0;
    #(5.0);
    gr_check("scan reset from X, in reset");
    gr_por_n = 1'b1;
    #(1.0);
    rst_ni = 1'b1;
    #(5.0);
    gr_check("scan reset from X, released");
    if (gr_clk_edges != edges_before) begin
      $display("FAIL scan reset from X: %0d clock edges in the pulse", gr_clk_edges - edges_before);
      gr_wrong = gr_wrong + 1;
    end
    // Out of reset at once (in function the reset synchronizer would hold the mailbox in
    // reset for two more edges). A chip word offered before the first clk_i edge meets
    // ready 0 on that edge and is not taken; ready rises on it, C2H being empty. On the
    // second edge valid and ready are both 1, so the word is taken, C2H_FULL is set and
    // ready falls.
    mbox_c2h_data_i  = 32'hC3C3_3C3C;
    mbox_c2h_valid_i = 1'b1;
    #(1.0);
    clk_i = 1'b1;
    #(GR_CLK_HALF);
    clk_i = 1'b0;
    #(GR_CLK_HALF);
    gr_check_value("scan reset from X, first edge", GR_READY_VALUE);
    clk_i = 1'b1;
    #(GR_CLK_HALF);
    clk_i            = 1'b0;
    mbox_c2h_valid_i = 1'b0;
    #(GR_CLK_HALF);
    gr_check_value("scan reset from X, second edge", GR_RESET_VALUE);

    // Still in scan test mode, clocks running: the TAP to Run-Test/Idle, the debug chain
    // selected, control 0x3F and a mailbox word written; the chip word is still waiting.
    gr_clk_run = 1'b1;
    gr_tck_run = 1'b1;
    repeat (6) gr_tck_step(1'b1, 1'b0);
    gr_tck_step(1'b0, 1'b0);
    gr_ir_scan(GR_IR_SCAN_N);
    gr_dr_scan(4, {34'h0, GR_SELECT_DEBUG});
    gr_ir_scan(GR_IR_INTEST);
    gr_dr_scan(38, GR_WRITE_CONTROL);
    gr_dr_scan(38, GR_WRITE_MAILBOX);
    repeat (4) @(negedge clk_i);
    gr_check_value("scan test mode, loaded", GR_LOADED_VALUE);

    // The clocks stopped, rst_ni pulsed in scan test mode with no clock edge.
    gr_stop_clocks;
    edges_before = gr_clk_edges;
    rst_ni       = 1'b0;
    #(5.0);
    gr_check("scan reset of loaded state, in reset");
    rst_ni = 1'b1;
    #(5.0);
    gr_check("scan reset of loaded state, released");
    if (gr_clk_edges != edges_before) begin
      $display("FAIL scan reset of loaded state: %0d clock edges in the pulse",
               gr_clk_edges - edges_before);
      gr_wrong = gr_wrong + 1;
    end

    // Function: rst_ni low, test_mode_i 0 while it is low, TRST_n pin low with the
    // power-on reset high, clk_i and TCK running; four TCK periods in reset, so the
    // TCK-side reset synchronizer is clocked too.
    rst_ni = 1'b0;
    #(1.0);
    test_mode_i   = 1'b0;
    gr_trst_pin_n = 1'b0;
    tms_i         = 1'b1;
    gr_clk_run    = 1'b1;
    gr_tck_run    = 1'b1;
    #(8.0 * GR_TCK_HALF);
    gr_check("in reset");
    // Releases away from both clocks' edges: TRST_n first with TMS high, then rst_ni.
    #(0.3);
    gr_trst_pin_n = 1'b1;
    #(3.1 * GR_TCK_HALF);
    if ($realtime - gr_clk_edge_time < 0.2 * GR_CLK_HALF ||
        $realtime - gr_clk_edge_time > 0.8 * GR_CLK_HALF) begin
      $display("FAIL after reset: rst_ni released %0.3f ns after a clk_i edge, %0s",
               $realtime - gr_clk_edge_time, "not away from the edges");
      gr_wrong = gr_wrong + 1;
    end
    rst_ni       = 1'b1;
    gr_clk_rises = 0;
    // The mailbox leaves reset on the second rising edge and mbox_c2h_ready_o rises on
    // the third, then stays 1 with no chip word offered.
    for (cycle = 0; cycle < GR_CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk_i);
      if (gr_clk_rises >= GR_READY_RISE_EDGE) gr_check_value("after reset", GR_READY_VALUE);
      else gr_check("after reset");
    end
    if (gr_unknown == 0 && gr_wrong == 0) begin
      $display(
          "PASS gate_reset: %0d output bits known and at the specification's value, %0d checks",
          GR_NUM_CTRL, gr_checks);
    end else begin
      $display("FAIL gate_reset: %0d unknown and %0d wrong output samples in %0d checks",
               gr_unknown, gr_wrong, gr_checks);
    end
    $finish;
  end
endmodule
