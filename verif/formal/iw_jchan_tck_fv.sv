// imp-watch formal wrapper for iw_jchan_tck: four-phase order of req against the
// synchronized ack, the record loaded while req is low and frozen while it is high, the
// event bits written only with a rising req, READY, a launch on a free channel always
// sent with its own record, no event-only request inside the access window, no JTAG
// error event lost, and one overrun event per run of dropped scans.
module iw_jchan_tck_fv (
    input wire        tck_i,
    input wire        rst_ni,
    input wire        trst_ni,
    input wire [37:0] fv_record_d_i,
    input wire        fv_launch_d_i,
    input wire        fv_overrun_d_i,
    input wire        fv_len_err_d_i,
    input wire        fv_window_d_i,
    input wire        jc_ack_i
);
  `include "imp_watch_defs.vh"

  wire        jc_req_o;
  wire [40:0] jc_payload_o;
  wire        jc_ready_o;

  // The TAP side as iw_tap_regs drives it: the record is its debug-chain shift register,
  // the three decodes come from rising-edge flops (their falling-edge inputs, IR and
  // select, do not change in Update-DR; proved in the iw_tap_regs task) and the window
  // is a rising-edge flop, all cleared by TRST_n. So each changes only on a rising TCK
  // edge or by TRST_n, to any value.
  reg  [37:0] tr_record_i;
  reg         tr_launch_i;
  reg         tr_overrun_i;
  reg         tr_len_err_i;
  reg         tr_window_i;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tr_record_i  <= 38'd0;
      tr_launch_i  <= 1'b0;
      tr_overrun_i <= 1'b0;
      tr_len_err_i <= 1'b0;
      tr_window_i  <= 1'b0;
    end else begin
      tr_record_i  <= fv_record_d_i;
      tr_launch_i  <= fv_launch_d_i;
      tr_overrun_i <= fv_overrun_d_i;
      tr_len_err_i <= fv_len_err_d_i;
      tr_window_i  <= fv_window_d_i;
    end
  end

  // iw_sync is read as its formal model (iw_sync_fv.sv): a change of ack reaches the
  // TCK domain after two or three rising edges, at the model's free choice.
  iw_jchan_tck u_dut (
      .tck_i       (tck_i),
      .rst_ni      (rst_ni),
      .test_mode_i (1'b0),
      .tr_record_i (tr_record_i),
      .tr_launch_i (tr_launch_i),
      .tr_overrun_i(tr_overrun_i),
      .tr_len_err_i(tr_len_err_i),
      .tr_window_i (tr_window_i),
      .jc_ack_i    (jc_ack_i),
      .jc_req_o    (jc_req_o),
      .jc_payload_o(jc_payload_o),
      .jc_ready_o  (jc_ready_o)
  );

  wire       fv_ack_sync = u_dut.jc_ack_sync;
  wire       fv_in_flight = fv_ack_sync || jc_req_o;
  wire       fv_pend_len = u_dut.jc_pend_len_q;
  wire       fv_pend_ovr = u_dut.jc_pend_ovr_q;

  // The channel's reset as the specification gives it: rst_ni through a reset
  // synchronizer on TCK, asserted at once and released after two rising edges.
  reg  [1:0] fv_rst_sync_q;
  always @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_rst_sync_q <= 2'b00;
    end else begin
      fv_rst_sync_q <= {fv_rst_sync_q[0], 1'b1};
    end
  end
  wire fv_rst_n = fv_rst_sync_q[1];

  // Run of dropped scans: a debug-chain Update-DR is dropped when its capture showed
  // READY=0 or it finds a request in flight; the first drop after an executed access (or
  // after the channel's reset) raises the overrun event, later ones raise none.
  wire fv_taken = tr_launch_i && !fv_in_flight;
  wire fv_drop = tr_overrun_i || (tr_launch_i && fv_in_flight);
  reg  fv_dropped_q;
  always @(negedge tck_i or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_dropped_q <= 1'b0;
    end else if (fv_taken) begin
      fv_dropped_q <= 1'b0;
    end else if (fv_drop) begin
      fv_dropped_q <= 1'b1;
    end
  end

  // Values before the last TCK edge: each is sampled on one edge, and the level of TCK
  // tells which edge came last. Between edges only the resets change anything, and every
  // property below but READY is checked only with the channel out of reset at that edge.
  reg        fv_started_q;
  reg        fv_rst_n_rise_q;
  reg        fv_rst_n_fall_q;
  reg        fv_req_rise_q;
  reg        fv_req_fall_q;
  reg        fv_ack_sync_rise_q;
  reg [40:0] fv_payload_rise_q;
  reg [40:0] fv_payload_fall_q;
  // The TAP's record before the last rising edge.
  reg [37:0] fv_record_rise_q;
  // Inputs and state seen by the last falling edge, the edge that launches.
  reg        fv_launch_fall_q;
  reg        fv_free_fall_q;
  reg        fv_window_fall_q;
  reg [37:0] fv_record_fall_q;
  reg        fv_len_fall_q;
  reg        fv_first_drop_fall_q;
  reg        fv_later_drop_fall_q;
  reg        fv_pend_ovr_fall_q;
  reg        fv_no_access_update_fall_q;
  initial fv_started_q = 1'b0;
  always @(posedge tck_i) begin
    fv_started_q       <= 1'b1;
    fv_rst_n_rise_q    <= fv_rst_n;
    fv_req_rise_q      <= jc_req_o;
    fv_ack_sync_rise_q <= fv_ack_sync;
    fv_payload_rise_q  <= jc_payload_o;
    fv_record_rise_q   <= tr_record_i;
  end
  always @(negedge tck_i) begin
    fv_rst_n_fall_q            <= fv_rst_n;
    fv_req_fall_q              <= jc_req_o;
    fv_payload_fall_q          <= jc_payload_o;
    fv_launch_fall_q           <= tr_launch_i;
    fv_free_fall_q             <= !fv_in_flight;
    fv_window_fall_q           <= tr_window_i;
    fv_record_fall_q           <= tr_record_i;
    fv_len_fall_q              <= tr_len_err_i || fv_pend_len;
    fv_first_drop_fall_q       <= fv_drop && !fv_dropped_q;
    fv_later_drop_fall_q       <= fv_drop && fv_dropped_q;
    fv_pend_ovr_fall_q         <= fv_pend_ovr;
    fv_no_access_update_fall_q <= fv_drop || tr_len_err_i;
  end
  wire        fv_rst_n_prev = tck_i ? fv_rst_n_rise_q : fv_rst_n_fall_q;
  wire        fv_req_prev = tck_i ? fv_req_rise_q : fv_req_fall_q;
  wire [40:0] fv_payload_prev = tck_i ? fv_payload_rise_q : fv_payload_fall_q;
  wire        fv_live = fv_started_q && fv_rst_n && fv_rst_n_prev;
  wire        fv_req_rose = jc_req_o && !fv_req_prev;
  wire        fv_req_fell = !jc_req_o && fv_req_prev;
  wire [37:0] fv_rec = jc_payload_o[IW_REC_W-1:0];
  wire [37:0] fv_rec_prev = fv_payload_prev[IW_REC_W-1:0];
  wire [ 2:0] fv_events = jc_payload_o[IW_PAY_W-1:IW_REC_W];
  wire [ 2:0] fv_events_prev = fv_payload_prev[IW_PAY_W-1:IW_REC_W];
  wire        fv_access_bit = jc_payload_o[IW_PAY_ACCESS_BIT];
  wire        fv_len_bit = jc_payload_o[IW_PAY_LEN_ERR_BIT];
  wire        fv_ovr_bit = jc_payload_o[IW_PAY_OVERRUN_BIT];
  // Only a falling edge changes req and the event bits, so after one TCK is low; the
  // record changes only on a rising edge that saw req low.
  wire        fv_after_fall = !tck_i;
  wire        fv_after_load = tck_i && !fv_req_prev;
  // Events the last falling edge had to place: pending ones and those of that edge.
  wire        fv_ovr_due = fv_first_drop_fall_q || fv_pend_ovr_fall_q;

  // Assumptions:
  // - the system reset is asserted until the first rising TCK edge (power-on reset; the
  //   channel has no initial values); afterwards rst_ni, TRST_n and the ack are free;
  // - while a launch is decoded, the record did not change on the rising edge that
  //   entered Update-DR (the chain holds in Exit-DR; proved in the iw_tap_regs task);
  // - launch and overrun are never decoded together: one needs READY captured 1, the
  //   other READY captured 0 (proved in the iw_tap_regs task); the specification gives
  //   no meaning to both at once.
  // No other ordering or exclusion of the decodes, and no relation of the window to
  // them, is assumed.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    if (fv_started_q && tr_launch_i) begin
      fv_m_record_held_into_update : assume (tr_record_i == fv_record_rise_q);
    end
    fv_m_launch_overrun_exclusive : assume (!(tr_launch_i && tr_overrun_i));
  end

  // Concurrent twins in iw_jchan_tck_chk cover part of these; this wrapper states the
  // specification on its own, with its own model of the channel's reset and of the run
  // of dropped scans.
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
      // The whole payload is stable while req is high and on the edge req falls, so the
      // system side, which reads it only while req is high, never sees it torn.
      if (jc_req_o || fv_req_prev) begin
        fv_a_payload_stable_req : assert (fv_req_rose || jc_payload_o == fv_payload_prev);
      end
      // ACCESS, LEN and OVERRUN are falling-edge flops written with req: they change
      // only on the edge that raises req.
      if (!fv_req_rose) begin
        fv_a_events_only_at_launch : assert (fv_events == fv_events_prev);
      end
      // After a falling edge: a launch that found the channel free raised req with the
      // ACCESS bit and the record its own scan shifted in (the record the TAP held in
      // Update-DR).
      if (fv_after_fall && fv_launch_fall_q && fv_free_fall_q) begin
        fv_a_launch_sent : assert (fv_req_rose && fv_access_bit && fv_rec == fv_record_fall_q);
      end
      // An access goes out only for a launch on a free channel.
      if (fv_after_fall && fv_req_rose && fv_access_bit) begin
        fv_a_access_only_from_launch : assert (fv_launch_fall_q && fv_free_fall_q);
      end
      // No event-only request is launched while the TAP's access window is open.
      if (fv_after_fall && fv_req_rose && !fv_access_bit) begin
        fv_a_event_only_window_closed : assert (!fv_window_fall_q || fv_no_access_update_fall_q);
      end
      // A request takes every pending event with it: they ride on an access launched
      // inside the window, or on the event-only request.
      if (fv_after_fall && fv_req_rose) begin
        fv_a_pending_sent_on_launch : assert (!fv_pend_len && !fv_pend_ovr);
      end
      // No event is lost: one that must leave on this edge and does not stays pending.
      if (fv_after_fall && fv_len_fall_q) begin
        fv_a_len_event_kept : assert (fv_pend_len || (fv_req_rose && fv_len_bit));
      end
      if (fv_after_fall && fv_ovr_due) begin
        fv_a_overrun_event_kept : assert (fv_pend_ovr || (fv_req_rose && fv_ovr_bit));
      end
      // Nothing raises an event but its cause: a length error, or the first drop of a
      // run. Later drops of the same run raise none.
      if (fv_after_fall && !fv_len_fall_q) begin
        fv_a_len_only_from_error : assert (!fv_pend_len && !(fv_req_rose && fv_len_bit));
      end
      if (fv_after_fall && !fv_ovr_due) begin
        fv_a_overrun_once_per_run : assert (!fv_pend_ovr && !(fv_req_rose && fv_ovr_bit));
      end
      // Pending events leave on the first falling edge with the channel free and the
      // window closed.
      if (fv_after_fall && fv_free_fall_q && (!fv_window_fall_q || fv_no_access_update_fall_q) && (fv_len_fall_q || fv_ovr_due))
      begin
        fv_a_events_sent_when_free : assert (fv_req_rose);
      end
    end
    if (fv_started_q) begin
      // The record bits are rising-edge flops loaded from the TAP's record while req is
      // low (in reset too, where req is low) and frozen while req is high.
      if (fv_after_load) begin
        fv_a_record_loaded : assert (fv_rec == fv_record_rise_q);
      end else begin
        fv_a_record_frozen : assert (fv_rec == fv_rec_prev);
      end
      // READY as the TAP captures it: 0 while the channel is held in reset, else no
      // request, or its ack seen. No request is raised in reset.
      fv_a_ready : assert (jc_ready_o == (fv_rst_n && (!jc_req_o || fv_ack_sync)));
      if (!fv_rst_n) begin
        fv_a_no_req_in_reset : assert (!jc_req_o);
      end
    end
  end

  // Reachability: an event pending while in flight, a later drop of a run, events held by
  // the window on a free channel, events riding on an access request, and a record
  // reload after req fell while the ack is still seen (a completed handshake).
  always @(*) begin
    fv_c_overrun_pending : cover (fv_live && fv_pend_ovr && jc_req_o);
    fv_c_later_drop : cover (fv_live && fv_after_fall && fv_later_drop_fall_q);
    fv_c_held_in_window :
    cover (fv_live && fv_after_fall && fv_free_fall_q && fv_window_fall_q && fv_pend_ovr);
    fv_c_events_on_access :
    cover (fv_live && fv_after_fall && fv_req_rose && fv_access_bit && (fv_len_bit || fv_ovr_bit));
    fv_c_reload_ack_seen :
    cover (fv_live && fv_after_load && fv_ack_sync_rise_q && fv_rec != fv_rec_prev);
  end

endmodule
