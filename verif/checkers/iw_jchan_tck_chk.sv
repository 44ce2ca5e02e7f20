// imp-watch request channel checker, TCK half: four-phase order, payload stability and
// event bookkeeping (no JTAG error event lost, no launch dropped), bound into every
// iw_jchan_tck.
module iw_jchan_tck_chk (
    input wire        tck_i,
    input wire [37:0] tr_record_i,
    input wire        tr_launch_i,
    input wire        tr_overrun_i,
    input wire        tr_len_err_i,
    input wire        jc_req_o,
    input wire [40:0] jc_payload_o,
    input wire        jc_ready_o,
    input wire        jc_rst_n,
    input wire        jc_ack_sync,
    input wire        jc_in_flight,
    input wire        jc_pend_len_q,
    input wire        jc_pend_ovr_q
);
  `include "imp_watch_defs.vh"

  // Sampled on rising TCK, req (a falling-edge flop) shows the value the falling edge
  // before wrote, and ack_sync the value that edge saw.
  a_req_rise_needs_ack_low :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n) $rose(jc_req_o) |-> !jc_ack_sync);
  a_req_fall_needs_ack_seen :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n) $fell(jc_req_o) |-> jc_ack_sync);
  a_payload_stable_while_req :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n) jc_req_o && $past(
      jc_req_o
  ) |-> $stable(
      jc_payload_o
  ));
  // The payload has no reset, so a launch decode during channel reset may write it;
  // the check starts one edge after the release.
  a_payload_written_only_at_launch :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n) $past(
      jc_rst_n
  ) && !$stable(
      jc_payload_o
  ) |-> $rose(
      jc_req_o
  ));
  a_ready_decode :
  assert property (@(posedge tck_i) disable iff (!jc_rst_n)
      jc_ready_o == (!jc_req_o || jc_ack_sync));

  // Sampled on falling TCK: the inputs of this edge, then (|=>) what it wrote.
  a_no_launch_in_flight :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n) jc_in_flight |=> !$rose(jc_req_o));
  a_launch_when_free :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n) tr_launch_i && !jc_in_flight |=> $rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_ACCESS_BIT] && jc_payload_o[IW_REC_W-1:0] == $past(
      tr_record_i
  ));
  a_access_only_from_launch :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n) $rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_ACCESS_BIT] |-> $past(
      tr_launch_i
  ));
  a_len_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n)
      tr_len_err_i || jc_pend_len_q |=> jc_pend_len_q ||
      ($rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_LEN_ERR_BIT]));
  a_overrun_event_kept :
  assert property (@(negedge tck_i) disable iff (!jc_rst_n)
      tr_overrun_i || (tr_launch_i && jc_in_flight) || jc_pend_ovr_q |=> jc_pend_ovr_q ||
      ($rose(
      jc_req_o
  ) && jc_payload_o[IW_PAY_OVERRUN_BIT]));

endmodule

bind iw_jchan_tck iw_jchan_tck_chk u_iw_jchan_tck_chk (.*);
