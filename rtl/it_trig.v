// imp_trace trigger sources: BREAK and WP0..WP2 sampled with the bus cycle, PIN through
// a two-flop synchronizer, a rising-edge detector per source and the TRIG_SEL enables.
module it_trig (
    input  wire       clk_i,
    input  wire       rst_ni,
    input  wire       trig_break_i,
    input  wire [2:0] trig_wp_i,
    // Asynchronous chip pin
    input  wire       trig_pin_i,
    input  wire [4:0] rg_trig_sel_i,
    // Rising edge of each source at this slot, and of any enabled one
    output wire [4:0] tg_rise_o,
    output wire       tg_trigger_o
);
  `include "imp_trace_defs.vh"

  // Sources sampled on the edge that samples the bus cycle of the same slot.
  reg  [   IT_TRIG_WP_W:0] tg_src_s1;
  // Each source as it stood at the slot before.
  reg  [IT_TRIG_SRC_W-1:0] tg_prev_q;
  wire                     tg_pin_sync;
  wire [IT_TRIG_SRC_W-1:0] tg_now;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_src_s1 <= {(IT_TRIG_WP_W + 1) {1'b0}};
    end else begin
      tg_src_s1 <= {trig_wp_i, trig_break_i};
    end
  end

  iw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_pin_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sync_d_i(trig_pin_i),
      .sync_q_o(tg_pin_sync)
  );

  assign tg_now = {tg_pin_sync, tg_src_s1};

  // The detectors run whatever the capture state, so a level that is already high
  // when capture starts gives no edge until it has fallen and risen again.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_prev_q <= {IT_TRIG_SRC_W{1'b0}};
    end else begin
      tg_prev_q <= tg_now;
    end
  end

  assign tg_rise_o    = tg_now & ~tg_prev_q;
  assign tg_trigger_o = |(tg_rise_o & rg_trig_sel_i);

endmodule
