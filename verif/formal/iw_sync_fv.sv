// imp-watch formal model of iw_sync, read in its place: two flops per bit, where the
// first may resolve to the old value on an input change. It allows every behaviour of
// the two-flop synchronizer, of its simulation jitter model and of a metastable first
// flop: a change arrives after two or three edges, as the crossing budget counts.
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

  // Free choice, one per bit and edge: left undriven, so the proof flow makes it an
  // unconstrained input. On an edge the first flop takes the input (a clean capture)
  // or the input as it stood at the previous edge (a change just before this edge that
  // resolved to the old value, as the simulation jitter does).
  wire    [WIDTH-1:0] fv_take_last;

  reg     [WIDTH-1:0] fv_meta_q;
  reg     [WIDTH-1:0] fv_last_q;
  reg     [WIDTH-1:0] fv_sync_q;
  integer             bit_index;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_meta_q <= RESET_VALUE;
      fv_last_q <= RESET_VALUE;
      fv_sync_q <= RESET_VALUE;
    end else begin
      fv_last_q <= sync_d_i;
      fv_sync_q <= fv_meta_q;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if (fv_take_last[bit_index]) begin
          fv_meta_q[bit_index] <= fv_last_q[bit_index];
        end else begin
          fv_meta_q[bit_index] <= sync_d_i[bit_index];
        end
      end
    end
  end

  assign sync_q_o = fv_sync_q;

endmodule
