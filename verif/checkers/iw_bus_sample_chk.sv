// imp-watch bus sample checker: valid and the sampled ext_halt_i reset to 0, and every
// field follows its input with one clock, bound into every iw_bus_sample.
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

  default clocking @(posedge clk_i);
  endclocking

  // The follow checks are off in reset and on the first clock after it, so that $past
  // never reaches back to a value sampled before the reset took effect.
  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  // valid and the sampled ext_halt_i are 0 after an edge that finds rst_ni low. (Checked on the next edge: a flop
  // whose reset has been low since time 0 holds its random initial value in simulation
  // until its first clock edge, as no reset edge ever came.)
  a_valid_reset :
  assert property (!rst_ni |=> !bs_valid_s1_o && !bs_ext_halt_s1_o);

  // Out of reset, valid is the input at the previous edge.
  a_valid_follows :
  assert property (disable iff (!rst_ni || !chk_started_q) 1'b1 |=> bs_valid_s1_o == $past(
      bus_valid_i
  ));

  // ext_halt_i is registered on the same edge as the bus cycle.
  a_ext_halt_follows :
  assert property (disable iff (!rst_ni || !chk_started_q) 1'b1 |=> bs_ext_halt_s1_o == $past(
      ext_halt_i
  ));

  // The data fields have no reset: each is its input at the previous edge (checked out
  // of reset, as the formal proof checks it at every edge).
  a_addr_follows :
  assert property (disable iff (!chk_started_q) 1'b1 |=> bs_addr_s1_o == $past(bus_addr_i));

  a_data_follows :
  assert property (disable iff (!chk_started_q) 1'b1 |=> bs_data_s1_o == $past(bus_data_i));

  a_ctrl_follows :
  assert property (disable iff (!chk_started_q) 1'b1 |=> bs_ctrl_s1_o == $past(bus_ctrl_i));

  a_extern_follows :
  assert property (disable iff (!chk_started_q) 1'b1 |=> bs_extern_s1_o == $past(bus_extern_i));

endmodule

bind iw_bus_sample iw_bus_sample_chk #(
    .NUM_WP(NUM_WP),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .CTRL_W(CTRL_W)
) u_iw_bus_sample_chk (.*);
