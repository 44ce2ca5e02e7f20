// imp-watch formal wrapper for iw_jchan_tck: four-phase order of req against the
// synchronized ack, payload stable while a request is in flight (and written only with
// a rising req), a launch on a free channel always sent, and no JTAG error event lost.
module iw_jchan_tck_fv (
    input wire        tck_i,
    input wire        rst_ni,
    input wire        trst_ni,
    input wire [37:0] fv_record_d_i,
    input wire        fv_launch_d_i,
    input wire        fv_overrun_d_i,
    input wire        fv_len_err_d_i,
    input wire        jc_ack_i
);
  `include "imp_watch_defs.vh"

  wire        jc_req_o;
  wire [40:0] jc_payload_o;
  wire        jc_ready_o;

  // The TAP side as iw_tap_regs drives it: the record is its debug-chain shift register
  // and the three decodes come from rising-edge flops (their falling-edge inputs, IR and
  // select, do not change in Update-DR; proved in the iw_tap_regs task), all cleared by
  // TRST_n. So each changes only on a rising TCK edge or by TRST_n, to any value.
  reg  [37:0] tr_record_i;
  reg         tr_launch_i;
  reg         tr_overrun_i;
  reg         tr_len_err_i;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_record_i  <= 38'd0;
      tr_launch_i  <= 1'b0;
      tr_overrun_i <= 1'b0;
      tr_len_err_i <= 1'b0;
    end else begin
      tr_record_i  <= fv_record_d_i;
      tr_launch_i  <= fv_launch_d_i;
      tr_overrun_i <= fv_overrun_d_i;
      tr_len_err_i <= fv_len_err_d_i;
    end
  end

  // iw_sync is read as its formal model (iw_sync_fv.sv): a change of ack reaches the
  // TCK domain after two or three rising edges, at the model's free choice.
  iw_jchan_tck u_dut (
      .tck_i       (tck_i),
      .rst_ni      (rst_ni),
      .tr_record_i (tr_record_i),
      .tr_launch_i (tr_launch_i),
      .tr_overrun_i(tr_overrun_i),
      .tr_len_err_i(tr_len_err_i),
      .jc_ack_i    (jc_ack_i),
      .jc_req_o    (jc_req_o),
      .jc_payload_o(jc_payload_o),
      .jc_ready_o  (jc_ready_o)
  );

  wire        fv_rst_n = u_dut.jc_rst_n;
  wire        fv_ack_sync = u_dut.jc_ack_sync;
  wire        fv_in_flight = fv_ack_sync || jc_req_o;
  wire        fv_pend_len = u_dut.jc_pend_len_q;
  wire        fv_pend_ovr = u_dut.jc_pend_ovr_q;

  // Values before the last TCK edge: each is sampled on one edge, and the level of TCK
  // tells which edge came last. Between edges only the reset changes anything, and
  // every property below is checked only with the channel out of reset at that edge.
  reg         fv_started_q;
  reg         fv_rst_n_rise_q;
  reg         fv_rst_n_fall_q;
  reg         fv_req_rise_q;
  reg         fv_req_fall_q;
  reg         fv_in_flight_rise_q;
  reg         fv_in_flight_fall_q;
  reg  [40:0] fv_payload_rise_q;
  reg  [40:0] fv_payload_fall_q;
  // The record before the last rising edge.
  reg  [37:0] fv_record_rise_q;
  // Inputs and state seen by the last falling edge, the edge that launches.
  reg         fv_launch_fall_q;
  reg         fv_free_fall_q;
  reg  [37:0] fv_record_fall_q;
  reg         fv_len_fall_q;
  reg         fv_ovr_fall_q;
  initial fv_started_q = 1'b0;
  always @(posedge tck_i) begin
    fv_started_q        <= 1'b1;
    fv_rst_n_rise_q     <= fv_rst_n;
    fv_req_rise_q       <= jc_req_o;
    fv_in_flight_rise_q <= fv_in_flight;
    fv_payload_rise_q   <= jc_payload_o;
    fv_record_rise_q    <= tr_record_i;
  end
  always @(negedge tck_i) begin
    fv_rst_n_fall_q     <= fv_rst_n;
    fv_req_fall_q       <= jc_req_o;
    fv_in_flight_fall_q <= fv_in_flight;
    fv_payload_fall_q   <= jc_payload_o;
    fv_launch_fall_q    <= tr_launch_i;
    fv_free_fall_q      <= !fv_in_flight;
    fv_record_fall_q    <= tr_record_i;
    fv_len_fall_q       <= tr_len_err_i || fv_pend_len;
    fv_ovr_fall_q       <= tr_overrun_i || (tr_launch_i && fv_in_flight) || fv_pend_ovr;
  end
  wire        fv_rst_n_prev = tck_i ? fv_rst_n_rise_q : fv_rst_n_fall_q;
  wire        fv_req_prev = tck_i ? fv_req_rise_q : fv_req_fall_q;
  wire        fv_in_flight_prev = tck_i ? fv_in_flight_rise_q : fv_in_flight_fall_q;
  wire [40:0] fv_payload_prev = tck_i ? fv_payload_rise_q : fv_payload_fall_q;
  wire        fv_live = fv_started_q && fv_rst_n && fv_rst_n_prev;
  wire        fv_req_rose = jc_req_o && !fv_req_prev;
  wire        fv_req_fell = !jc_req_o && fv_req_prev;
  // Only a falling edge changes req and the payload, so after one TCK is low.
  wire        fv_after_fall = !tck_i;

  // Assumptions:
  // - the system reset is asserted until the first rising TCK edge (power-on reset; the
  //   channel has no initial values); afterwards rst_ni, TRST_n and the ack are free;
  // - while a launch is decoded, the record did not change on the rising edge that
  //   entered Update-DR (the chain holds in Exit-DR; proved in the iw_tap_regs task).
  // No ordering or exclusion of the decodes is assumed.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    if (fv_started_q && tr_launch_i) begin
      fv_m_record_held_into_update : assume (tr_record_i == fv_record_rise_q);
    end
  end

  // Concurrent twins in iw_jchan_tck_chk: a_req_rise_needs_ack_low,
  // a_req_fall_needs_ack_seen, a_payload_stable_while_req, a_payload_written_only_at_launch,
  // a_launch_when_free, a_len_event_kept, a_overrun_event_kept, a_ready_decode. Payload
  // stability over the whole handshake (ack seen, req low) has none.
  always @(*) begin
    if (fv_live) begin
      // Four-phase order: req rises only on a falling edge that saw the synchronized
      // ack low, and falls only on one that saw it high.
      if (fv_req_rose) begin
        fv_a_req_rise_ack_low : assert (fv_after_fall && !fv_ack_sync);
      end
      if (fv_req_fell) begin
        fv_a_req_fall_ack_high : assert (fv_after_fall && fv_ack_sync);
      end
      // The payload is stable while req is high and on the edge req falls.
      if (jc_req_o || fv_req_prev) begin
        fv_a_payload_stable_req : assert (fv_req_rose || jc_payload_o == fv_payload_prev);
      end
      // The payload is not written again until the handshake has returned to idle, so
      // the system side never reads it torn: no edge with a request in flight changes it.
      if (fv_in_flight_prev) begin
        fv_a_payload_stable_in_flight : assert (jc_payload_o == fv_payload_prev);
      end
      // Stronger, from the interface table (falling-edge flops written with req): the
      // payload changes only on the edge that raises req.
      if (!fv_req_rose) begin
        fv_a_payload_only_at_launch : assert (jc_payload_o == fv_payload_prev);
      end
      // After a falling edge: a launch that found the channel free raised req with its
      // record and the ACCESS bit; pending events rode on the request or stay pending.
      if (fv_after_fall && fv_launch_fall_q && fv_free_fall_q) begin
        fv_a_launch_sent :
        assert (fv_req_rose && jc_payload_o[IW_PAY_ACCESS_BIT] &&
                jc_payload_o[IW_REC_W-1:0] == fv_record_fall_q);
      end
      if (fv_after_fall && fv_len_fall_q) begin
        fv_a_len_event_kept :
        assert (fv_pend_len || (fv_req_rose && jc_payload_o[IW_PAY_LEN_ERR_BIT]));
      end
      if (fv_after_fall && fv_ovr_fall_q) begin
        fv_a_overrun_event_kept :
        assert (fv_pend_ovr || (fv_req_rose && jc_payload_o[IW_PAY_OVERRUN_BIT]));
      end
      // READY as the TAP captures it: no request, or its ack seen.
      fv_a_ready : assert (jc_ready_o == (!jc_req_o || fv_ack_sync));
    end
  end

  // Reachability: a request raised and completed, and a launch refused while in flight.
  always @(*) begin
    fv_c_req_rose : cover (fv_live && fv_req_rose && jc_payload_o[IW_PAY_ACCESS_BIT]);
    fv_c_req_fell : cover (fv_live && fv_req_fell);
    fv_c_overrun_pending : cover (fv_live && fv_pend_ovr && jc_req_o);
  end

endmodule
