// imp_trace one-port RAM wrapper, no write mask: a write stores the word on the edge
// it is presented, a read returns the addressed word after that edge. The behavioural
// model is the default; IT_RAM_FAKERAM7, set only by the implementation flow, maps the
// 2048 x 78 shape to two ASAP7 fakeram7_2048x39 macros side by side.
module it_ram_1p #(
    parameter integer DEPTH = 2048,
    parameter integer WIDTH = 78,
    parameter integer AW    = 11
) (
    input  wire             clk_i,
    input  wire             ce_i,
    input  wire             we_i,
    input  wire [   AW-1:0] addr_i,
    input  wire [WIDTH-1:0] wdata_i,
    output wire [WIDTH-1:0] rdata_o
);
  `include "imp_trace_defs.vh"

`ifdef IT_RAM_FAKERAM7
  localparam integer RM_MACRO_DEPTH = 2048;
  localparam integer RM_MACRO_WIDTH = 39;

  // Any other shape has no macro mapping: elaboration stops on a module that does not
  // exist rather than leave a flop array in a macro flow.
  generate
    if (DEPTH != RM_MACRO_DEPTH || WIDTH != 2 * RM_MACRO_WIDTH) begin : g_no_macro
      it_ram_1p_no_macro_for_this_shape u_no_macro ();
    end else begin : g_fakeram7
      fakeram7_2048x39 u_ram_lo (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[RM_MACRO_WIDTH-1:0]),
          .rd_out (rdata_o[RM_MACRO_WIDTH-1:0])
      );
      fakeram7_2048x39 u_ram_hi (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[WIDTH-1:RM_MACRO_WIDTH]),
          .rd_out (rdata_o[WIDTH-1:RM_MACRO_WIDTH])
      );
    end
  endgenerate
`else
  // Behavioural model: the read data changes only on a read; the readout takes it only
  // on the edge after a read.
  reg [WIDTH-1:0] rm_mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rm_rdata_q;

  always @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        rm_mem[addr_i] <= wdata_i;
      end else begin
        rm_rdata_q <= rm_mem[addr_i];
      end
    end
  end

  assign rdata_o = rm_rdata_q;
`endif

endmodule
