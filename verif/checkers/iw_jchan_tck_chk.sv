// imp-watch request channel checker, TCK half: two-phase order, record and event
// loading while free and freezing while busy, READY, the launch of a scan that captured
// READY=1, and event bookkeeping (no JTAG error event lost or sent inside the access
// window, one overrun event per run of dropped scans), bound into every iw_jchan_tck.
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

  // Two-phase: the channel is busy from a change of req until the synchronized ack
  // shows the same value again.
  wire                         chk_free = jc_req_o == jc_ack_sync;

  // The TAP's record as the last rising edge saw it: at a launch, the edge that entered
  // Update-DR, the last one on which the channel loads the record.
  reg  [         IW_REC_W-1:0] chk_record_at_rise_q;
  // READY, the window and the channel's state as the last rising edge saw them (before
  // it): the record was loaded there when the channel was free.
  reg                          chk_ready_at_rise_q;
  reg                          chk_window_at_rise_q;
  reg                          chk_free_at_rise_q;
  always @(posedge tck_i) begin
    chk_record_at_rise_q <= tr_record_i;
    chk_free_at_rise_q   <= chk_free;
    chk_ready_at_rise_q  <= jc_ready_o;
    chk_window_at_rise_q <= tr_window_i;
  end

  // A 38-bit Update-DR is executed when it finds the channel free, and dropped when its
  // capture showed READY=0 or it finds the channel busy.
  wire chk_taken = tr_launch_i && chk_free;
  wire chk_drop = tr_overrun_i || (tr_launch_i && !chk_free);
  wire chk_update = tr_launch_i || tr_overrun_i || tr_len_err_i;

  // Sampled on falling TCK: a request launched on the previous falling edge.
  reg  chk_req_prev_q;
  wire chk_new_req = jc_req_o != chk_req_prev_q;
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

  // This falling edge's event decodes {OVERRUN, LEN, ACCESS}: pending events and this
  // edge's own, the overrun only for the first drop of a run.
  wire [2:0] chk_event_decode = {
    jc_pend_ovr_q || (chk_drop && !chk_dropped_q), jc_pend_len_q || tr_len_err_i, chk_taken
  };
  // Shadow of the event bits: the decodes of the last falling edge that found the
  // channel free. Neither it nor the event bits are reset.
  reg [2:0] chk_event_shadow_q;
  reg chk_event_shadow_valid_q;
  initial chk_event_shadow_valid_q = 1'b0;
  always @(negedge tck_i) begin
    if (chk_free) begin
      chk_event_shadow_q       <= chk_event_decode;
      chk_event_shadow_valid_q <= 1'b1;
    end
  end

  // The access window opened on a rising edge that captured READY=1, and no Update-DR
  // decode has been seen since: the Update-DR of that scan is still to come.
  reg chk_win_ready_q;
  initial chk_win_ready_q = 1'b0;
  always @(negedge tck_i) begin
    if (!tr_window_i || chk_update) begin
      chk_win_ready_q <= 1'b0;
    end else if (!chk_window_at_rise_q) begin
      chk_win_ready_q <= chk_ready_at_rise_q;
    end
  end

  // READY as the TAP captures it: the channel out of reset and free. A scan captured
  // while this half is held in reset is dropped without a flag, so it must capture 0.
  a_ready_decode :
  assert property (@(posedge tck_i) jc_ready_o == (jc_rst_n && chk_free));
  // No request in reset: a falling TCK edge in reset clears req, also when the reset
  // was low from the start with no edge of its own, as at the start of a simulation.
  a_no_req_in_reset :
  assert property (@(negedge tck_i) !jc_rst_n |=> !jc_req_o);
  // Sampled on rising TCK, $past(chk_free) is the channel's state as the previous rising
  // edge saw it: the record is loaded there from the TAP's shift register when it was
  // free, and frozen when it was busy.
  a_record_loaded_while_free :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $past(
      chk_free
  ) |-> chk_record == $past(
      tr_record_i
  ));
  a_record_frozen_while_busy :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n || chk_unclocked_rise) $past(
      !chk_free
  ) |-> $stable(
      chk_record
  ));

  // Sampled on falling TCK: the inputs of this edge, then (|=>) what it wrote.
  a_req_changes_only_when_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) !chk_free |=> $stable(
      jc_req_o
  ));
  a_events_loaded_while_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) chk_free |=> chk_events == $past(
      chk_event_decode
  ));
  a_events_frozen_while_busy :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) !chk_free |=> $stable(
      chk_events
  ));
  // The event bits always hold the decodes of the last free falling edge, so ACCESS = 1
  // goes out only as the decode of the edge that changed req.
  a_events_are_last_free_decodes :
  assert property (@(negedge tck_i) chk_event_shadow_valid_q |-> chk_events == chk_event_shadow_q);
  // A launch on a free channel changes req with ACCESS; it carries its own scan's record
  // when the channel was free also on the rising edge that entered Update-DR, as it is
  // for every scan that captured READY=1.
  a_launch_when_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) chk_taken |=> $changed(
      jc_req_o
  ) && jc_payload_o[IW_PAY_ACCESS_BIT]);
  a_launch_record :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_taken && chk_free_at_rise_q |=> chk_record == $past(
      chk_record_at_rise_q
  ));
  a_access_only_from_launch :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) chk_new_req && jc_payload_o[IW_PAY_ACCESS_BIT] |-> $past(
      chk_taken
  ));
  // The Update-DR of a scan that captured READY=1 finds the channel free, with its own
  // record: the window holds every other request between that capture and it.
  a_launch_finds_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      tr_launch_i && chk_win_ready_q |-> chk_free);
  a_launch_own_record :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      tr_launch_i && chk_win_ready_q |=> chk_record == $past(
      chk_record_at_rise_q
  ));
  // Events are held while the access window is open: no request on an edge that sees
  // it open, except on the window's own Update-DR, so none can occupy the channel at the
  // Update-DR of a scan that captured READY=1.
  a_no_launch_in_window :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall) tr_window_i && !chk_update |=> $stable(
      jc_req_o
  ));
  // With the channel free and the window closed, pending events leave on this edge;
  // so do the events of an Update-DR with no access.
  a_events_leave_when_window_closed :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_free && !tr_window_i && (jc_pend_len_q || jc_pend_ovr_q) |=> $changed(
      jc_req_o
  ));
  a_update_events_leave :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_free && (tr_len_err_i || (tr_overrun_i && !chk_dropped_q)) |=> $changed(
      jc_req_o
  ));
  a_len_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      tr_len_err_i || jc_pend_len_q |=> jc_pend_len_q ||
      ($changed(
      jc_req_o
  ) && jc_payload_o[IW_PAY_LEN_ERR_BIT]));
  a_len_only_from_error :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      !tr_len_err_i && !jc_pend_len_q |=> !jc_pend_len_q && !($changed(
      jc_req_o
  ) && jc_payload_o[IW_PAY_LEN_ERR_BIT]));
  // A request takes every pending event with it.
  a_pending_sent_on_launch :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_new_req |-> !jc_pend_len_q && !jc_pend_ovr_q);
  // The first drop after an access (or after reset) raises an overrun event, which is
  // held until a request carries it.
  a_overrun_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      (chk_drop && !chk_dropped_q) || jc_pend_ovr_q |=> jc_pend_ovr_q ||
      ($changed(
      jc_req_o
  ) && jc_payload_o[IW_PAY_OVERRUN_BIT]));
  // Further drops before the next access raise none, and nothing but a drop raises one.
  a_overrun_once_per_run :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      !jc_pend_ovr_q && !(chk_drop && !chk_dropped_q) |=> !jc_pend_ovr_q && !($changed(
      jc_req_o
  ) && jc_payload_o[IW_PAY_OVERRUN_BIT]));
  // Seen on the requests: at most one carries OVERRUN between two access requests
  // (an access request may carry the event of the run before it).
  a_overrun_sent_once_between_accesses :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n || chk_unclocked_fall)
      chk_new_req && jc_payload_o[IW_PAY_OVERRUN_BIT] |-> !chk_ovr_sent_q);

endmodule

bind iw_jchan_tck iw_jchan_tck_chk u_iw_jchan_tck_chk (.*);
