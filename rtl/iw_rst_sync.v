// imp-watch reset synchronizer: asserts its output asynchronously with rst_ni and
// releases it on the second clk_i rising edge after rst_ni rises, so every flop it
// resets leaves reset on one edge of its own clock with full recovery time. In scan
// test mode the output is rst_ni itself.
module iw_rst_sync (
    input  wire clk_i,
    input  wire rst_ni,
    input  wire test_mode_i,
    output wire rst_no
);
  `include "imp_watch_defs.vh"

  // The first flop may go metastable when rst_ni rises close to an edge; the second
  // gives it a full period to resolve before the release reaches any logic.
  reg rst_meta_q;
  reg rst_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_q      <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_q      <= rst_meta_q;
    end
  end

  iw_rst_mux u_rst_mux (
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
      .rst_func_ni(rst_q),
      .rst_no     (rst_no)
  );

endmodule
