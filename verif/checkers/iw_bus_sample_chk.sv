// imp-watch bus sample checker: valid and the sampled ext_halt_i reset to 0 and follow
// their inputs by one clock; the data fields follow theirs on every edge.
module iw_bus_sample_chk #(
    parameter integer NUM_WP = 2,
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
) (
    input wire              clk_i,
    input wire              rst_ni,
    input wire              bus_valid_i,
    input wire [ADDR_W-1:0] bus_addr_i,
    input wire [DATA_W-1:0] bus_data_i,
    input wire [CTRL_W-1:0] bus_ctrl_i,
    input wire [NUM_WP-1:0] bus_extern_i,
    input wire              ext_halt_i,
    input wire              bs_valid_s1_o,
    input wire              bs_ext_halt_s1_o,
    input wire [ADDR_W-1:0] bs_addr_s1_o,
    input wire [DATA_W-1:0] bs_data_s1_o,
    input wire [CTRL_W-1:0] bs_ctrl_s1_o,
    input wire [NUM_WP-1:0] bs_extern_s1_o
);
  // Counts the edges, so that $past never reaches back before the first edge.
  reg chk_started_q;
  initial chk_started_q = 1'b0;
  always @(posedge clk_i) chk_started_q <= 1'b1;

  // The assertions are wrapped by hand: the formatter would put each $past() argument on
  // a line of its own.
  // verilog_format: off
  // An edge that finds rst_ni low leaves valid and the sampled ext_halt_i at 0; checked
  // on the next edge, since a reset low from time 0 has no reset edge in simulation.
  a_valid_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !bs_valid_s1_o && !bs_ext_halt_s1_o);
  // Out of reset, valid and ext_halt_i are registered on the same edge as the bus cycle.
  a_valid_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> bs_valid_s1_o == $past(bus_valid_i));
  a_ext_halt_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> bs_ext_halt_s1_o == $past(ext_halt_i));
  // The data flops have no reset and load on every edge.
  a_addr_follows :
  assert property (@(posedge clk_i) chk_started_q |=> bs_addr_s1_o == $past(bus_addr_i));
  a_data_follows :
  assert property (@(posedge clk_i) chk_started_q |=> bs_data_s1_o == $past(bus_data_i));
  a_ctrl_follows :
  assert property (@(posedge clk_i) chk_started_q |=> bs_ctrl_s1_o == $past(bus_ctrl_i));
  a_extern_follows :
  assert property (@(posedge clk_i) chk_started_q |=> bs_extern_s1_o == $past(bus_extern_i));
  // verilog_format: on

endmodule

bind iw_bus_sample iw_bus_sample_chk #(
    .NUM_WP(NUM_WP),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .CTRL_W(CTRL_W)
) u_iw_bus_sample_chk (.*);
