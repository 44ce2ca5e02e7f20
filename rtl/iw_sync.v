// imp-watch bit synchronizer: two flops per bit on the destination clock, reset to
// RESET_VALUE. Each bit is synchronized on its own, so only single-bit levels and
// handshakes may cross through it, never a multi-bit value.
module iw_sync #(
    parameter integer             WIDTH       = 1,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    input  wire [WIDTH-1:0] sync_d_i,
    output wire [WIDTH-1:0] sync_q_o
);
  `include "imp_watch_defs.vh"

  // First stage: may go metastable on an input change; the second stage gives it a
  // full destination period to resolve.
  reg  [WIDTH-1:0] sync_meta_q;
  reg  [WIDTH-1:0] sync_q;
  // Value the first stage takes on this edge.
  wire [WIDTH-1:0] sync_meta_d;

`ifndef SYNTHESIS
  // Simulation model of metastability: with +iw_sync_jitter, a bit that changed since
  // the last edge resolves to its old value on that edge at random, one cycle later
  // than a clean capture. Any multi-bit value wrongly crossing through independent
  // synchronizers then tears in simulation as it could in silicon.
  reg                 sync_jitter_en_q;
  reg     [WIDTH-1:0] sync_last_q;
  reg     [WIDTH-1:0] sync_coin_q;
  integer             bit_index;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_jitter_en_q <= $test$plusargs("iw_sync_jitter");
      sync_last_q      <= RESET_VALUE;
      sync_coin_q      <= {WIDTH{1'b0}};
    end else begin
      sync_last_q <= sync_d_i;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        sync_coin_q[bit_index] <= sync_jitter_en_q && (($random & 1) != 0);
      end
    end
  end

  // A changed bit whose coin is set keeps its old value for this edge.
  assign sync_meta_d = sync_d_i ^ (sync_coin_q & (sync_d_i ^ sync_last_q));
`else
  assign sync_meta_d = sync_d_i;
`endif

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q <= RESET_VALUE;
      sync_q      <= RESET_VALUE;
    end else begin
      sync_meta_q <= sync_meta_d;
      sync_q      <= sync_meta_q;
    end
  end

  assign sync_q_o = sync_q;

endmodule
