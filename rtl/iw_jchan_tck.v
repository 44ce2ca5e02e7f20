// imp-watch JTAG request channel, TCK half: launches a 41-bit payload with a
// four-phase req/ack handshake to the system domain and holds JTAG error events that
// cannot be sent at once as pending bits, so that none is lost.
module iw_jchan_tck (
    input  wire        tck_i,
    input  wire        rst_ni,
    input  wire [37:0] tr_record_i,
    input  wire        tr_launch_i,
    input  wire        tr_overrun_i,
    input  wire        tr_len_err_i,
    input  wire        jc_ack_i,
    output wire        jc_req_o,
    output wire [40:0] jc_payload_o,
    output wire        jc_ready_o
);
  `include "imp_watch_defs.vh"

  // The channel resets with the system, never with TRST_n, so that both halves
  // always restart together and a launched request completes exactly once.
  wire                jc_rst_n;
  // Acknowledge from the system flop, synchronized on rising TCK.
  wire                jc_ack_sync;
  reg                 jc_req_q;
  // Payload: data, written only on the falling edge that raises req and read by the
  // system side only while req is high, so it needs no reset.
  reg  [IW_PAY_W-1:0] jc_payload_q;
  // Error events waiting for the channel to become free.
  reg                 jc_pend_len_q;
  reg                 jc_pend_ovr_q;
  reg                 jc_pend_len_d;
  reg                 jc_pend_ovr_d;
  // A request is in flight until its ack has been seen to fall again.
  wire                jc_in_flight;
  // A request (access or events only) is launched on this falling edge.
  reg                 jc_launch;

  iw_rst_sync u_rst_sync (
      .clk_i (tck_i),
      .rst_ni(rst_ni),
      .rst_no(jc_rst_n)
  );

  iw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i   (tck_i),
      .rst_ni  (jc_rst_n),
      .sync_d_i(jc_ack_i),
      .sync_q_o(jc_ack_sync)
  );

  assign jc_in_flight = jc_req_q | jc_ack_sync;

  // Events of this edge join the pending ones; a launch that finds the channel in
  // flight is not executed and becomes an overrun event. With the channel free, all
  // events leave at once, on the access request or on an event-only request.
  always @(*) begin
    jc_pend_len_d = jc_pend_len_q | tr_len_err_i;
    jc_pend_ovr_d = jc_pend_ovr_q | tr_overrun_i | (tr_launch_i & jc_in_flight);
    jc_launch     = !jc_in_flight & (tr_launch_i | jc_pend_len_d | jc_pend_ovr_d);
  end

  always @(negedge tck_i or negedge jc_rst_n) begin
    if (!jc_rst_n) begin
      jc_req_q      <= 1'b0;
      jc_pend_len_q <= 1'b0;
      jc_pend_ovr_q <= 1'b0;
    end else begin
      if (jc_launch) begin
        jc_req_q      <= 1'b1;
        jc_pend_len_q <= 1'b0;
        jc_pend_ovr_q <= 1'b0;
      end else begin
        if (jc_req_q && jc_ack_sync) begin
          jc_req_q <= 1'b0;
        end
        jc_pend_len_q <= jc_pend_len_d;
        jc_pend_ovr_q <= jc_pend_ovr_d;
      end
    end
  end

  always @(negedge tck_i) begin
    if (jc_launch) begin
      jc_payload_q <= {jc_pend_ovr_d, jc_pend_len_d, tr_launch_i, tr_record_i};
    end
  end

  assign jc_req_o     = jc_req_q;
  assign jc_payload_o = jc_payload_q;
  // READY as the TAP captures it: no request, or the request's ack already seen.
  assign jc_ready_o   = !jc_req_q | jc_ack_sync;

endmodule
