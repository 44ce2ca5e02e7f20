// imp-watch bus sample stage (s1): registers the observed sequencer bus cycle and the
// external halt request so that the watchpoint compare and the halt control start from
// flops and the break latency is counted from here.
module iw_bus_sample #(
    parameter integer NUM_WP = 2,
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
) (
    input  wire              clk_i,
    input  wire              rst_ni,
    input  wire              bus_valid_i,
    input  wire [ADDR_W-1:0] bus_addr_i,
    input  wire [DATA_W-1:0] bus_data_i,
    input  wire [CTRL_W-1:0] bus_ctrl_i,
    input  wire [NUM_WP-1:0] bus_extern_i,
    input  wire              ext_halt_i,
    output reg               bs_valid_s1_o,
    output reg               bs_ext_halt_s1_o,
    output reg  [ADDR_W-1:0] bs_addr_s1_o,
    output reg  [DATA_W-1:0] bs_data_s1_o,
    output reg  [CTRL_W-1:0] bs_ctrl_s1_o,
    output reg  [NUM_WP-1:0] bs_extern_s1_o
);
  `include "imp_watch_defs.vh"

  // The valid flag qualifies every hit, so it comes out of reset as "no cycle"; the
  // external halt request sets a cause bit by itself, so it resets too.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bs_valid_s1_o    <= 1'b0;
      bs_ext_halt_s1_o <= 1'b0;
    end else begin
      bs_valid_s1_o    <= bus_valid_i;
      bs_ext_halt_s1_o <= ext_halt_i;
    end
  end

  // The cycle's fields are used only together with bs_valid_s1_o = 1 (the compare is
  // gated by it) or with bs_ext_halt_s1_o = 1 (an external halt's capture), and both are
  // 0 until the pins have been sampled into them on the same edge, so they need no
  // reset: this keeps the reset tree off the compare's start points.
  always @(posedge clk_i) begin
    bs_addr_s1_o   <= bus_addr_i;
    bs_data_s1_o   <= bus_data_i;
    bs_ctrl_s1_o   <= bus_ctrl_i;
    bs_extern_s1_o <= bus_extern_i;
  end

endmodule
