// imp-watch formal wrapper for iw_jchan_tck: two-phase order of req against the
// synchronized ack, the record and the event bits loaded while the channel is free and
// frozen while it is busy, the event bits equal to the last free falling edge's decodes,
// READY, a launch on a free channel always sent with its own record, no request inside
// the access window, no JTAG error event lost, one overrun event per run of dropped
// scans and, with the TAP and system half modelled (FV_PEERS), no launch while busy.
module iw_jchan_tck_fv #(
    // 0: ack is a free input. 1: ack is a model of the system half and the TAP decodes
    // follow the TAP's scan order.
    parameter integer FV_PEERS = 0
) (
    input wire        tck_i,
    input wire        rst_ni,
    input wire        trst_ni,
    input wire [37:0] fv_record_d_i,
    input wire        fv_launch_d_i,
    input wire        fv_overrun_d_i,
    input wire        fv_len_err_d_i,
    input wire        fv_window_d_i,
    input wire        jc_ack_i,
    // FV_PEERS only: the system clock, and on each of its edges whether the system half
    // answers the request now.
    input wire        fv_sys_clk_i,
    input wire        fv_ack_take_i
);
  `include "imp_watch_defs.vh"

  wire        jc_req_o;
  wire [40:0] jc_payload_o;
  wire        jc_ready_o;
  wire        fv_ack;

  // The TAP side as iw_tap_regs drives it: the record is its debug-chain shift register,
  // the three decodes come from rising-edge flops (their falling-edge inputs, IR and
  // select, do not change in Update-DR; proved in the iw_tap_regs task) and the window
  // is a rising-edge flop, all cleared by TRST_n. So each changes only on a rising TCK
  // edge or by TRST_n, to any value (FV_PEERS 0).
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
      .jc_ack_i    (fv_ack),
      .jc_req_o    (jc_req_o),
      .jc_payload_o(jc_payload_o),
      .jc_ready_o  (jc_ready_o)
  );

  wire       fv_ack_sync = u_dut.jc_ack_sync;
  // Two-phase: busy from a change of req until the synchronized ack equals req again.
  wire       fv_free = jc_req_o == fv_ack_sync;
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
  // READY=0 or it finds the channel busy; the first drop after an executed access (or
  // after the channel's reset) raises the overrun event, later ones raise none.
  wire fv_taken = tr_launch_i && fv_free;
  wire fv_drop = tr_overrun_i || (tr_launch_i && !fv_free);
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

  // This falling edge's event decodes {OVERRUN, LEN, ACCESS}, and their shadow: the
  // decodes of the last falling edge that found the channel free (neither is reset).
  wire [2:0] fv_event_decode = {
    fv_pend_ovr || (fv_drop && !fv_dropped_q), fv_pend_len || tr_len_err_i, fv_taken
  };
  reg  [2:0] fv_event_shadow_q;
  reg        fv_event_shadow_valid_q;
  initial fv_event_shadow_valid_q = 1'b0;
  always @(negedge tck_i) begin
    if (fv_free) begin
      fv_event_shadow_q       <= fv_event_decode;
      fv_event_shadow_valid_q <= 1'b1;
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
  reg        fv_free_rise_q;
  reg [40:0] fv_payload_rise_q;
  reg [40:0] fv_payload_fall_q;
  // The TAP's record before the last rising edge.
  reg [37:0] fv_record_rise_q;
  // Inputs and state seen by the last falling edge, the edge that launches.
  reg        fv_launch_fall_q;
  reg        fv_loaded_fall_q;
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
    fv_free_rise_q     <= fv_free;
    fv_payload_rise_q  <= jc_payload_o;
    fv_record_rise_q   <= tr_record_i;
  end
  always @(negedge tck_i) begin
    fv_rst_n_fall_q            <= fv_rst_n;
    fv_req_fall_q              <= jc_req_o;
    fv_payload_fall_q          <= jc_payload_o;
    fv_launch_fall_q           <= tr_launch_i;
    fv_loaded_fall_q           <= fv_free_rise_q;
    fv_free_fall_q             <= fv_free;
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
  wire        fv_req_changed = jc_req_o != fv_req_prev;
  wire [37:0] fv_rec = jc_payload_o[IW_REC_W-1:0];
  wire [37:0] fv_rec_prev = fv_payload_prev[IW_REC_W-1:0];
  wire [ 2:0] fv_events = jc_payload_o[IW_PAY_W-1:IW_REC_W];
  wire [ 2:0] fv_events_prev = fv_payload_prev[IW_PAY_W-1:IW_REC_W];
  wire        fv_access_bit = jc_payload_o[IW_PAY_ACCESS_BIT];
  wire        fv_len_bit = jc_payload_o[IW_PAY_LEN_ERR_BIT];
  wire        fv_ovr_bit = jc_payload_o[IW_PAY_OVERRUN_BIT];
  // Only a falling edge that saw the channel free changes req and the event bits, so
  // after one TCK is low; the record changes only on a rising edge that saw it free.
  wire        fv_after_free_fall = !tck_i && fv_free_fall_q;
  wire        fv_after_load = tck_i && fv_free_rise_q;
  // Events the last falling edge had to place: pending ones and those of that edge.
  wire        fv_ovr_due = fv_first_drop_fall_q || fv_pend_ovr_fall_q;

  // Assumptions:
  // - the system reset is asserted until the first rising TCK edge (power-on reset; the
  //   channel has no initial values); afterwards rst_ni and TRST_n are free;
  // - while a launch is decoded, the record did not change on the rising edge that
  //   entered Update-DR (the chain holds in Exit-DR; proved in the iw_tap_regs task);
  // - launch and overrun are never decoded together: one needs READY captured 1, the
  //   other READY captured 0 (proved in the iw_tap_regs task); the specification gives
  //   no meaning to both at once.
  // With FV_PEERS 0 the ack is free, and no other ordering or exclusion of the decodes,
  // and no relation of the window to them, is assumed; FV_PEERS 1 adds the TAP's scan
  // order and the system half below.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    if (fv_started_q && tr_launch_i) begin
      fv_m_record_held_into_update : assume (tr_record_i == fv_record_rise_q);
    end
    fv_m_launch_overrun_exclusive : assume (!(tr_launch_i && tr_overrun_i));
  end

  // Concurrent twins in iw_jchan_tck_chk, in the order below: a_req_changes_only_when_free,
  // a_launch_when_free, a_launch_record, a_access_only_from_launch,
  // a_no_launch_in_window, a_pending_sent_on_launch, a_len_event_kept,
  // a_overrun_event_kept, a_len_only_from_error, a_overrun_once_per_run,
  // a_events_leave_when_window_closed with a_update_events_leave,
  // a_record_loaded_while_free, a_record_frozen_while_busy, a_events_frozen_while_busy
  // (its falling-edge part; that a rising edge leaves the event bits alone has none),
  // a_events_are_last_free_decodes, a_ready_decode, a_no_req_in_reset, and for
  // FV_PEERS a_launch_finds_free and a_launch_own_record (there the antecedent is the
  // window opened with READY=1 and no Update-DR decode since). This wrapper states the
  // specification on its own, with its own model of the channel's reset and of the run
  // of dropped scans.
  always @(*) begin
    if (fv_live) begin
      // Two-phase order: req changes only on a falling edge that saw the channel free.
      if (fv_req_changed) begin
        fv_a_req_change_when_free : assert (fv_after_free_fall);
      end
      // After a falling edge: a launch that found the channel free changed req with the
      // ACCESS bit, and with the record its own scan shifted in (the record the TAP held
      // in Update-DR) when the channel was free also on the rising edge that entered
      // Update-DR, as it is for every scan that captured READY=1 (fv_a_launch_own_record
      // of FV_PEERS). With ack free, the channel may become free only on that edge, too
      // late for the record's last load.
      if (!tck_i && fv_launch_fall_q && fv_free_fall_q) begin
        fv_a_launch_sent : assert (fv_req_changed && fv_access_bit);
      end
      if (!tck_i && fv_launch_fall_q && fv_free_fall_q && fv_loaded_fall_q) begin
        fv_a_launch_record : assert (fv_rec == fv_record_fall_q);
      end
      // An access goes out only for a launch on a free channel.
      if (!tck_i && fv_req_changed && fv_access_bit) begin
        fv_a_access_only_from_launch : assert (fv_launch_fall_q && fv_free_fall_q);
      end
      // No request at all on an edge that sees the TAP's access window open, but on the
      // window's own Update-DR.
      if (!tck_i && fv_req_changed && !fv_launch_fall_q) begin
        fv_a_no_event_only_in_window : assert (!fv_window_fall_q || fv_no_access_update_fall_q);
      end
      // A request takes every pending event with it: they ride on an access launched
      // inside the window, or on the event-only request.
      if (!tck_i && fv_req_changed) begin
        fv_a_pending_sent_on_launch : assert (!fv_pend_len && !fv_pend_ovr);
      end
      // No event is lost: one that must leave on this edge and does not stays pending.
      if (!tck_i && fv_len_fall_q) begin
        fv_a_len_event_kept : assert (fv_pend_len || (fv_req_changed && fv_len_bit));
      end
      if (!tck_i && fv_ovr_due) begin
        fv_a_overrun_event_kept : assert (fv_pend_ovr || (fv_req_changed && fv_ovr_bit));
      end
      // Nothing raises an event but its cause: a length error, or the first drop of a
      // run. Later drops of the same run raise none.
      if (!tck_i && !fv_len_fall_q) begin
        fv_a_len_only_from_error : assert (!fv_pend_len && !(fv_req_changed && fv_len_bit));
      end
      if (!tck_i && !fv_ovr_due) begin
        fv_a_overrun_once_per_run : assert (!fv_pend_ovr && !(fv_req_changed && fv_ovr_bit));
      end
      // Pending events leave on the first falling edge with the channel free and the
      // window closed.
      if (fv_after_free_fall && (!fv_window_fall_q || fv_no_access_update_fall_q) && (fv_len_fall_q || fv_ovr_due))
      begin
        fv_a_events_sent_when_free : assert (fv_req_changed);
      end
    end
    if (fv_started_q) begin
      // The record bits are rising-edge flops loaded from the TAP's record while the
      // channel is free (in reset too, where req and ack_sync are 0) and frozen while it
      // is busy.
      if (fv_after_load) begin
        fv_a_record_loaded : assert (fv_rec == fv_record_rise_q);
      end else begin
        fv_a_record_frozen : assert (fv_rec == fv_rec_prev);
      end
      // The event bits are falling-edge flops loaded on every free falling edge and
      // frozen otherwise; they always hold the decodes of the last free falling edge,
      // never those of an earlier one.
      if (!fv_after_free_fall) begin
        fv_a_events_frozen : assert (fv_events == fv_events_prev);
      end
      if (fv_event_shadow_valid_q) begin
        fv_a_events_last_free_decodes : assert (fv_events == fv_event_shadow_q);
      end
      // READY as the TAP captures it: 0 while the channel is held in reset, else the
      // channel free. No request is raised in reset.
      fv_a_ready : assert (jc_ready_o == (fv_rst_n && fv_free));
      if (!fv_rst_n) begin
        fv_a_no_req_in_reset : assert (!jc_req_o);
      end
    end
  end

  generate
    if (FV_PEERS == 0) begin : g_free_ack
      assign fv_ack = jc_ack_i;
    end else begin : g_peers
      // The system half: reset with the channel, it answers a request by setting ack to
      // the synchronized req, which, as req changes only while the channel is free, is
      // req itself or the value ack already has; so on any of its edges ack may take req.
      reg fv_sys_ack_q;
      always @(posedge fv_sys_clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fv_sys_ack_q <= 1'b0;
        end else if (fv_ack_take_i) begin
          fv_sys_ack_q <= jc_req_o;
        end
      end
      assign fv_ack = fv_sys_ack_q;

      // The TAP: the debug chain captures READY on the rising edge that opens the
      // access window (leaving Capture-DR); a launch is decoded only in Update-DR of that
      // scan, inside the window and with READY captured 1, and the rising edge leaving
      // an Update-DR closes the window and ends every decode.
      reg fv_cap_ready_q;
      always @(posedge tck_i or negedge trst_ni) begin
        if (!trst_ni) begin
          fv_cap_ready_q <= 1'b0;
        end else if (!tr_window_i && fv_window_d_i) begin
          fv_cap_ready_q <= jc_ready_o;
        end
      end
      wire fv_update = tr_launch_i || tr_overrun_i || tr_len_err_i;
      always @(*) begin
        if (tr_launch_i) begin
          fv_m_launch_after_ready : assume (tr_window_i && fv_cap_ready_q);
        end
        if (fv_update) begin
          fv_m_update_ends_window :
          assume (!fv_window_d_i && !fv_launch_d_i && !fv_overrun_d_i && !fv_len_err_d_i);
        end
        if (!tr_window_i) begin
          fv_m_window_opens_before_launch : assume (!fv_launch_d_i);
        end
        // The Update-DR of a scan that captured READY=1 finds the channel free: the
        // window holds every other request between that capture and it, and ack only
        // moves toward req.
        if (fv_live && !tck_i && fv_launch_fall_q) begin
          fv_a_launch_finds_free : assert (fv_free_fall_q);
          fv_a_launch_own_record : assert (fv_rec == fv_record_fall_q);
        end
      end
      always @(*) begin
        fv_c_peers_launch : cover (fv_live && !tck_i && fv_launch_fall_q && fv_req_changed);
        fv_c_peers_second_launch :
        cover (fv_live && !tck_i && fv_launch_fall_q && fv_req_changed && !jc_req_o);
      end
    end
  endgenerate

  // Reachability: an event pending while busy, a later drop of a run, events held by the
  // window on a free channel, events riding on an access request, a record reload after
  // the ack was seen (a completed handshake), and a request sent as a change of req from
  // 1 to 0 (the second of a pair).
  always @(*) begin
    fv_c_overrun_pending : cover (fv_live && fv_pend_ovr && !fv_free);
    fv_c_later_drop : cover (fv_live && !tck_i && fv_later_drop_fall_q);
    fv_c_held_in_window :
    cover (fv_live && !tck_i && fv_free_fall_q && fv_window_fall_q && fv_pend_ovr);
    fv_c_events_on_access :
    cover (fv_live && !tck_i && fv_req_changed && fv_access_bit && (fv_len_bit || fv_ovr_bit));
    fv_c_reload_ack_seen :
    cover (fv_live && fv_after_load && fv_req_rise_q && fv_rec != fv_rec_prev);
    fv_c_falling_req : cover (fv_live && fv_req_changed && !jc_req_o && fv_access_bit);
  end

endmodule
