// imp_trace RAM arbiter: the flops in front of the one-port RAM. The capture's write
// wins every clock it has one; the readout's fetch takes a clock with none, so a read
// never delays a write and no bus cycle is ever dropped for the readout.
module it_ram_arb #(
    parameter integer AW      = 11,
    parameter integer ENTRY_W = 78
) (
    input  wire               clk_i,
    input  wire               rst_ni,
    input  wire               cp_wr_i,
    input  wire [     AW-1:0] cp_wr_addr_i,
    input  wire [ENTRY_W-1:0] cp_wr_data_i,
    input  wire               ro_rd_req_i,
    input  wire [     AW-1:0] ro_rd_addr_i,
    // The read enters the RAM input flops on this edge
    output wire               ar_rd_grant_o,
    // RAM inputs, all flops
    output reg                ar_ce_q_o,
    output reg                ar_we_q_o,
    output reg  [     AW-1:0] ar_addr_q_o,
    output reg  [ENTRY_W-1:0] ar_wdata_q_o
);
  `include "imp_trace_defs.vh"

  assign ar_rd_grant_o = ro_rd_req_i & ~cp_wr_i;

  // The enables decide every RAM access, so they leave reset as "no access".
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ce_q_o <= 1'b0;
      ar_we_q_o <= 1'b0;
    end else begin
      ar_ce_q_o <= cp_wr_i | ar_rd_grant_o;
      ar_we_q_o <= cp_wr_i;
    end
  end

  // Address and data matter only with the enables, so they need no reset; the data flop
  // loads every clock, which keeps the write decision off its 78 enables.
  always @(posedge clk_i) begin
    ar_addr_q_o  <= cp_wr_i ? cp_wr_addr_i : ro_rd_addr_i;
    ar_wdata_q_o <= cp_wr_data_i;
  end

endmodule
