// imp-watch JTAG request channel, TCK half: launches a 41-bit payload with a
// two-phase (toggle) req/ack handshake to the system domain and holds JTAG error events
// that cannot be sent at once as pending bits, so that none is lost.
module iw_jchan_tck (
    input  wire        tck_i,
    input  wire        rst_ni,
    input  wire        test_mode_i,
    input  wire [37:0] tr_record_i,
    input  wire        tr_launch_i,
    input  wire        tr_overrun_i,
    input  wire        tr_len_err_i,
    input  wire        tr_window_i,
    input  wire        jc_ack_i,
    output wire        jc_req_o,
    output wire [40:0] jc_payload_o,
    output wire        jc_ready_o
);
  `include "imp_watch_defs.vh"

  // The channel resets with the system, never with TRST_n, so that both halves
  // always restart together and a launched request completes exactly once.
  wire                         jc_rst_n;
  // Acknowledge from the system flop, synchronized on rising TCK.
  wire                         jc_ack_sync;
  // Each request is one change of req, each answer one change of ack.
  reg                          jc_req_q;
  // Record: data, loaded from the TAP's shift register on rising edges while the
  // channel is free, an enable made of channel flops only, and frozen while it is busy;
  // the system side reads it only on its service edge (req seen changed, ack not yet),
  // so it is never torn and needs no reset.
  reg  [         IW_REC_W-1:0] jc_record_q;
  // Access, length and overrun bits: data, loaded on every falling edge while the
  // channel is free and read only while it is busy.
  reg  [IW_PAY_W-IW_REC_W-1:0] jc_events_q;
  // Error events waiting for the channel to become free.
  reg                          jc_pend_len_q;
  reg                          jc_pend_ovr_q;
  reg                          jc_pend_len_d;
  reg                          jc_pend_ovr_d;
  // An overrun event was raised since the last access was launched.
  reg                          jc_ovr_raised_q;
  // A request is in flight from the change of req until the same change of ack is
  // seen here; there is no return phase.
  wire                         jc_busy;
  wire                         jc_free;
  // This falling edge launches the TAP's access, or drops it.
  reg                          jc_access;
  reg                          jc_drop;
  // This falling edge is an Update-DR of the debug chain or the select register.
  reg                          jc_update;
  // A request (access or events only) is launched on this falling edge.
  reg                          jc_launch;

  iw_rst_sync u_rst_sync (
      .clk_i      (tck_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (jc_rst_n)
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

  assign jc_busy = jc_req_q ^ jc_ack_sync;
  assign jc_free = !jc_busy;

  // The record follows the shift register on every rising edge with the channel free.
  // A scan that captured READY=1 found it free, and nothing launches before that scan's
  // Update-DR, so the record is loaded on every edge of the scan, last on the edge that
  // enters Update-DR: the launch carries its own scan's record. A reload after the ack
  // is seen is safe: the system side reads the payload again only after the next change
  // of req. TRST_n resets the TAP at any moment but not these flops: an assertion near
  // a rising edge may tear this load, and it also leaves the TAP in Test-Logic-Reset at
  // the next falling edge, where nothing is launched, so the torn record is never sent
  // and the next rising edge reloads it.
  always @(posedge tck_i) begin
    if (jc_free) begin
      jc_record_q <= tr_record_i;
    end
  end

  // A launch is taken whenever the channel is free; a 38-bit Update-DR whose capture
  // showed READY=0 is dropped, and so would be one that finds the channel busy, which
  // the TAP's access window rules out. Only the first drop after a launched access
  // raises an overrun event: the flag needs one, and an event-only request per retry
  // would keep the channel busy against a debugger that retries at a fixed interval
  // shorter than a handshake. Pending events are held while the TAP's access window is
  // open, so that an event-only request never holds the channel at the Update-DR of a
  // scan that captured READY=1; they ride on that scan's access. At an Update-DR with
  // no access (dropped or wrong length) they leave on their own on that same edge, as
  // early as the channel allows, so that the next scan after one Run-Test/Idle TCK
  // still finds the channel free.
  // The TAP inputs here are decodes of rising-edge flops, steady at the falling edge;
  // a TRST_n assertion near it can only decide how req and the event bits resolve this
  // edge's decodes (see below), over a record loaded half a TCK earlier (and, for the
  // window, whether an event-only request leaves on this falling edge or a later one).
  always @(*) begin
    jc_access = tr_launch_i & jc_free;
    jc_drop = tr_overrun_i | (tr_launch_i & jc_busy);
    jc_pend_len_d = jc_pend_len_q | tr_len_err_i;
    jc_pend_ovr_d = jc_pend_ovr_q | (jc_drop & !jc_ovr_raised_q);
    jc_update = tr_launch_i | tr_overrun_i | tr_len_err_i;
    jc_launch     = jc_free &
        (jc_access | ((!tr_window_i | jc_update) & (jc_pend_len_d | jc_pend_ovr_d)));
  end

  always @(negedge tck_i or negedge jc_rst_n) begin
    if (!jc_rst_n) begin
      jc_req_q        <= 1'b0;
      jc_pend_len_q   <= 1'b0;
      jc_pend_ovr_q   <= 1'b0;
      jc_ovr_raised_q <= 1'b0;
    end else begin
      if (jc_launch) begin
        jc_req_q      <= !jc_req_q;
        jc_pend_len_q <= 1'b0;
        jc_pend_ovr_q <= 1'b0;
      end else begin
        jc_pend_len_q <= jc_pend_len_d;
        jc_pend_ovr_q <= jc_pend_ovr_d;
      end
      if (jc_access) begin
        jc_ovr_raised_q <= 1'b0;
      end else if (jc_drop) begin
        jc_ovr_raised_q <= 1'b1;
      end
    end
  end

  // The event bits take this edge's decodes on every falling edge while the channel is
  // free, the same decodes that decide whether req changes, and are frozen while it is
  // busy. TRST_n clears the decodes asynchronously, so an assertion inside the setup
  // window of a falling edge can let req and these flops resolve them differently.
  // Loaded only with a launch, they would keep an old ACCESS = 1 between launches, and
  // such a race on an event-only launch would then send an access nobody launched.
  // Loaded on every free edge, they never hold an earlier edge's decodes: the race can
  // only send ACCESS = 0 or load bits that are never read, as req did not change.
  always @(negedge tck_i) begin
    if (jc_free) begin
      jc_events_q <= {jc_pend_ovr_d, jc_pend_len_d, jc_access};
    end
  end

  assign jc_req_o     = jc_req_q;
  assign jc_payload_o = {jc_events_q, jc_record_q};
  // READY as the TAP captures it: the channel free, so that the Update-DR of the same
  // scan is executed; and 0 while this half is held in reset, since a launch is then
  // dropped unflagged.
  assign jc_ready_o   = jc_rst_n & jc_free;

endmodule
