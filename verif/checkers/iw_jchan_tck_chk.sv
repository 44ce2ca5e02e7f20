// imp-watch request channel checker, TCK half: four-phase order, record loading and
// stability, READY, and event bookkeeping (no JTAG error event lost or sent inside the
// access window, one overrun event per run of dropped scans, no launch on a free
// channel dropped), bound into every iw_jchan_tck.
module iw_jchan_tck_chk (
    input wire        tck_i,
    input wire [37:0] tr_record_i,
    input wire        tr_launch_i,
    input wire        tr_overrun_i,
    input wire        tr_len_err_i,
    input wire        tr_window_i,
    input wire        jc_req_o,
    input wire [40:0] jc_payload_o,
    input wire        jc_ready_o,
    input wire        jc_rst_n,
    input wire        jc_ack_sync,
    input wire        jc_in_flight,
    input wire        jc_pend_len_q,
    input wire        jc_pend_ovr_q
);

  // A channel reset with no TCK edge inside it (rst_ni pulsed in scan test mode) leaves
  // $past, $rose and $stable at values sampled before it, so the first TCK edge of each
  // kind after such a reset is not checked; a reset that spans edges of both kinds, as
  // its reset synchronizer makes it in function, disables nothing more.
  reg chk_reset_tgl_q;
  reg chk_rise_tgl_q;
  reg chk_fall_tgl_q;
  initial begin
    chk_reset_tgl_q = 1'b0;
    chk_rise_tgl_q  = 1'b0;
    chk_fall_tgl_q  = 1'b0;
  end
  always @(negedge jc_rst_n) begin
    chk_reset_tgl_q <= !chk_reset_tgl_q;
  end
  always @(posedge tck_i) begin
    chk_rise_tgl_q <= chk_reset_tgl_q;
  end
  always @(negedge tck_i) begin
    chk_fall_tgl_q <= chk_reset_tgl_q;
  end
  wire chk_unclocked_rise = chk_rise_tgl_q != chk_reset_tgl_q;
  wire chk_unclocked_fall = chk_fall_tgl_q != chk_reset_tgl_q;
  `include "imp_watch_defs.vh"

  wire [         IW_REC_W-1:0] chk_record = jc_payload_o[IW_REC_W-1:0];
  wire [IW_PAY_W-IW_REC_W-1:0] chk_events = jc_payload_o[IW_PAY_W-1:IW_REC_W];

  // The TAP's record as the last rising edge saw it: at a launch, the edge that entered
  // Update-DR, the last one on which the channel loads the record.
  reg  [         IW_REC_W-1:0] chk_record_at_rise_q;
  always @(posedge tck_i) begin
    chk_record_at_rise_q <= tr_record_i;
  end

  // A 38-bit Update-DR is executed when it finds the channel free, and dropped when its
  // capture showed READY=0 or it finds a request in flight.
  wire chk_taken = tr_launch_i && !jc_in_flight;
  wire chk_drop = tr_overrun_i || (tr_launch_i && jc_in_flight);

  // Sampled on falling TCK: a request launched on the previous falling edge.
  reg  chk_req_prev_q;
  wire chk_new_req = jc_req_o && !chk_req_prev_q;
  wire chk_new_access = chk_new_req && jc_payload_o[IW_PAY_ACCESS_BIT];
  // Run of dropped scans: set by a drop, cleared by a launched access. The launch shows
  // on the output one falling edge late, which is safe because two Update-DRs are at
  // least four TCKs apart.
  reg  chk_dropped_q;
  // An event-only request carried OVERRUN since the last access request.
  reg  chk_ovr_sent_q;
  always @(negedge tck_i or negedge jc_rst_n) begin
    if (!jc_rst_n) begin
      chk_req_prev_q <= 1'b0;
      chk_dropped_q  <= 1'b0;
      chk_ovr_sent_q <= 1'b0;
    end else begin
      chk_req_prev_q <= jc_req_o;
      if (chk_drop) begin
        chk_dropped_q <= 1'b1;
      end else if (chk_new_access) begin
        chk_dropped_q <= 1'b0;
      end
      if (chk_new_access) begin
        chk_ovr_sent_q <= 1'b0;
      end else if (chk_new_req && jc_payload_o[IW_PAY_OVERRUN_BIT]) begin
        chk_ovr_sent_q <= 1'b1;
      end
    end
  end

  // Sampled on rising TCK, req (a falling-edge flop) shows the value the falling edge
  // before wrote, and ack_sync the value that edge saw.
  a_req_rise_needs_ack_low :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $rose(
      jc_req_o
  ) |-> !jc_ack_sync);
  a_req_fall_needs_ack_seen :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $fell(
      jc_req_o
  ) |-> jc_ack_sync);
  a_payload_stable_while_req :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) jc_req_o && $past(
      jc_req_o
  ) |-> $stable(
      jc_payload_o
  ));
  // Sampled on rising TCK, $past(jc_req_o) is req as the previous rising edge saw it:
  // the record is loaded there from the TAP's shift register when req was low, and
  // frozen when it was high, whatever ack_sync shows.
  a_record_loaded_while_req_low :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $past(
      !jc_req_o
  ) |-> chk_record == $past(
      tr_record_i
  ));
  a_record_frozen_while_req_high :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $past(
      jc_req_o
  ) |-> $stable(
      chk_record
  ));
  // The event bits have no reset, so a launch decode during channel reset may write
  // them; the check starts one edge after the release.
  a_events_written_only_at_launch :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $past(
      jc_rst_n
  ) && !$stable(
      chk_events
  ) |-> $rose(
      jc_req_o
  ));
  a_ready_decode :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise)
      jc_ready_o == (!jc_req_o || jc_ack_sync));
  // A scan captured while this half is held in reset is dropped without a flag, so it
  // must capture READY=0.
  a_ready_low_in_reset :
  assert property (@(posedge tck_i) !jc_rst_n |-> !jc_ready_o);

  // Sampled on falling TCK: the inputs of this edge, then (|=>) what it wrote.
  a_no_launch_in_flight :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) jc_in_flight |=> !$rose(
      jc_req_o
  ));
  a_launch_when_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) chk_taken |=> $rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_ACCESS_BIT] && chk_record == $past(
      chk_record_at_rise_q
  ));
  a_access_only_from_launch :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) $rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_ACCESS_BIT] |-> $past(
      tr_launch_i
  ));
  // Events are held while the access window is open: no event-only request on an
  // edge that sees it open, except the window's own Update-DR when it has no access,
  // so none can occupy the channel at the Update-DR of a scan that captured READY=1.
  wire chk_update = tr_launch_i || tr_overrun_i || tr_len_err_i;
  a_no_event_only_launch_in_window :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) tr_window_i && !chk_update |=> !($rose(
      jc_req_o
  ) && !jc_payload_o[IW_PAY_ACCESS_BIT]));
  // With the channel free and the window closed, pending events leave on this edge;
  // so do the events of an Update-DR with no access.
  a_events_leave_when_window_closed :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      !jc_in_flight && !tr_window_i && (jc_pend_len_q || jc_pend_ovr_q) |=> $rose(
      jc_req_o
  ));
  a_update_events_leave :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      !jc_in_flight && (tr_len_err_i || (tr_overrun_i && !chk_dropped_q)) |=> $rose(
      jc_req_o
  ));
  a_len_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      tr_len_err_i || jc_pend_len_q |=> jc_pend_len_q ||
      ($rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_LEN_ERR_BIT]));
  // The first drop after an access (or after reset) raises an overrun event, which is
  // held until a request carries it.
  a_overrun_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      (chk_drop && !chk_dropped_q) || jc_pend_ovr_q |=> jc_pend_ovr_q ||
      ($rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_OVERRUN_BIT]));
  // Further drops before the next access raise none, and nothing but a drop raises one.
  a_overrun_once_per_run :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      !jc_pend_ovr_q && !(chk_drop && !chk_dropped_q) |=> !jc_pend_ovr_q && !($rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_OVERRUN_BIT]));
  // Seen on the requests: at most one carries OVERRUN between two access requests
  // (an access request may carry the event of the run before it).
  a_overrun_sent_once_between_accesses :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_new_req && jc_payload_o[IW_PAY_OVERRUN_BIT] |-> !chk_ovr_sent_q);

endmodule

bind iw_jchan_tck iw_jchan_tck_chk u_iw_jchan_tck_chk (.*);
