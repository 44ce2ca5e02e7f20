// imp-watch top-level checker: the scan test mode pin is static, so test_mode_i changes
// only while rst_ni is low, bound into imp_watch.
module imp_watch_chk (
    input wire clk_i,
    input wire rst_ni,
    input wire test_mode_i
);

  // Any edge of test_mode_i with rst_ni high, clock or no clock. The pins' first values
  // at time zero are an initialization, not a change, and are not checked.
  always @(posedge test_mode_i or negedge test_mode_i) begin
    if ($time > 0) begin
      a_test_mode_changes_in_reset :
      assert (rst_ni !== 1'b1)
      else $error("test_mode_i changed to %b while rst_ni is high", test_mode_i);
    end
  end

  // test_mode_i as it stood when rst_ni last rose; no rise seen yet at time zero.
  reg chk_mode_q;
  reg chk_released_q;
  initial chk_released_q = 1'b0;
  always @(posedge rst_ni) begin
    chk_mode_q     <= test_mode_i;
    chk_released_q <= 1'b1;
  end

  // On every system clock out of reset, the mode is the one the reset was released in.
  a_test_mode_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_released_q)
      test_mode_i == chk_mode_q);

endmodule

bind imp_watch imp_watch_chk u_imp_watch_chk (.*);
