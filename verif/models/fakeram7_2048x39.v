// Simulation model of the ASAP7 platform's fakeram7_2048x39 one-port RAM, written from
// its Liberty view's pins for the gate-level benches: on a rising clk with ce_in, a
// write stores wd_in, a read puts the addressed word on rd_out. No write mask.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] fm_mem[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        fm_mem[addr_in] <= wd_in;
      end else begin
        rd_out <= fm_mem[addr_in];
      end
    end
  end

endmodule
