// imp_trace bus sample stage (s1): registers the observed sequencer bus cycle, so that
// the qualifier and the capture step start from flops one clock after the pins.
module it_bus_sample (
    input  wire        clk_i,
    input  wire        rst_ni,
    input  wire        bus_valid_i,
    input  wire [31:0] bus_addr_i,
    input  wire [31:0] bus_data_i,
    input  wire [ 4:0] bus_ctrl_i,
    output reg         bs_valid_s1_o,
    output reg  [31:0] bs_addr_s1_o,
    output reg  [31:0] bs_data_s1_o,
    output reg  [ 4:0] bs_ctrl_s1_o
);
  `include "imp_trace_defs.vh"

  // The valid flag decides every store, so it comes out of reset as "no cycle".
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bs_valid_s1_o <= 1'b0;
    end else begin
      bs_valid_s1_o <= bus_valid_i;
    end
  end

  // The fields are stored only together with bs_valid_s1_o = 1, and valid is 0 until
  // a cycle has been sampled into them, so they need no reset.
  always @(posedge clk_i) begin
    bs_addr_s1_o <= bus_addr_i;
    bs_data_s1_o <= bus_data_i;
    bs_ctrl_s1_o <= bus_ctrl_i;
  end

endmodule
