// imp-watch formal wrapper for iw_jchan_sys against a two-phase TCK-side model: ack
// follows req, each change of req is served exactly once on the third or fourth edge
// after it, the access and event pulses decode the service, the payload is stable when
// read, and the response changes only on an access, together with ack.
module iw_jchan_sys_fv (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        jc_req_i,
    input wire [40:0] jc_payload_i,
    input wire        tr_window_i,
    input wire [31:0] dr_rdata_i,
    // Free choice of the TCK-side model: its view of ack takes the current ack.
    input wire        fv_view_pick_i
);
  `include "imp_watch_defs.vh"

  wire        jc_ack_o;
  wire [36:0] js_rsp_o;
  wire        js_acc_valid_o;
  wire        js_acc_write_o;
  wire [ 4:0] js_acc_addr_o;
  wire [31:0] js_acc_wdata_o;
  wire        js_active_o;
  wire        js_len_err_o;
  wire        js_overrun_o;

  // iw_sync is read as its formal model (iw_sync_fv.sv): a change of req or of the
  // window arrives after two or three edges, at the model's free choice.
  iw_jchan_sys u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .jc_req_i      (jc_req_i),
      .jc_payload_i  (jc_payload_i),
      .tr_window_i   (tr_window_i),
      .dr_rdata_i    (dr_rdata_i),
      .jc_ack_o      (jc_ack_o),
      .js_rsp_o      (js_rsp_o),
      .js_acc_valid_o(js_acc_valid_o),
      .js_acc_write_o(js_acc_write_o),
      .js_acc_addr_o (js_acc_addr_o),
      .js_acc_wdata_o(js_acc_wdata_o),
      .js_active_o   (js_active_o),
      .js_len_err_o  (js_len_err_o),
      .js_overrun_o  (js_overrun_o)
  );

  wire fv_req_sync = u_dut.js_req_sync;
  // Two-phase: a request waits for service while the synchronized req differs from ack.
  wire fv_service = fv_req_sync != jc_ack_o;

  // TCK-side model. Its view of ack is ack as it stood at some earlier system edge or
  // now (a TCK faster than clk_i sees it within the same period); it only follows ack.
  reg  fv_view_q;
  wire fv_view = fv_view_pick_i ? jc_ack_o : fv_view_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_view_q <= 1'b0;
    end else begin
      fv_view_q <= fv_view;
    end
  end

  // Values at the previous system edge.
  reg        fv_started_q;
  reg        fv_rst_n_prev_q;
  reg        fv_req_prev_q;
  reg [40:0] fv_payload_prev_q;
  reg        fv_ack_prev_q;
  reg        fv_req_sync_prev_q;
  reg        fv_service_prev_q;
  reg [36:0] fv_rsp_prev_q;
  reg        fv_acc_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q       <= 1'b1;
    fv_rst_n_prev_q    <= rst_ni;
    fv_req_prev_q      <= jc_req_i;
    fv_payload_prev_q  <= jc_payload_i;
    fv_ack_prev_q      <= jc_ack_o;
    fv_req_sync_prev_q <= fv_req_sync;
    fv_service_prev_q  <= fv_service;
    fv_rsp_prev_q      <= js_rsp_o;
    fv_acc_prev_q      <= js_acc_valid_o;
  end
  wire      fv_live = fv_started_q && rst_ni && fv_rst_n_prev_q;

  // Observer of the raw req: a change not yet served, and the system edges since it (1
  // on the edge that first sees it, saturating at 3). The reset drops a request in
  // flight.
  reg       fv_obs_req_q;
  reg       fv_owed_q;
  reg [1:0] fv_age_q;
  wire      fv_req_change = jc_req_i != fv_obs_req_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_obs_req_q <= 1'b0;
      fv_owed_q    <= 1'b0;
      fv_age_q     <= 2'd0;
    end else begin
      fv_obs_req_q <= jc_req_i;
      fv_owed_q    <= (fv_owed_q || fv_req_change) && !fv_service;
      if (fv_req_change) begin
        fv_age_q <= 2'd1;
      end else if (fv_age_q != 2'd3) begin
        fv_age_q <= fv_age_q + 2'd1;
      end
    end
  end

  // Assumptions, the TCK half's behaviour as the specification gives it:
  // - power-on: rst_ni is low on the first clock; the system half has no initial values;
  // - rst_ni low resets the TCK half asynchronously, so req is low during reset;
  // - req changes only while the TCK side sees ack equal to req (the channel free), so
  //   at most once per system period;
  // - the payload changes only while the TCK side sees the channel free: the record on
  //   its rising edges, the event bits on its falling edges, the last time on the edge
  //   that changes req; it is frozen while the TCK side sees it busy (during a reset it
  //   may change freely).
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    if (!rst_ni) begin
      fv_m_req_low_in_reset : assume (!jc_req_i);
    end
    if (fv_live && jc_req_i != fv_req_prev_q) begin
      fv_m_req_change_when_free : assume (fv_view == fv_req_prev_q);
    end
    if (fv_live && jc_payload_i != fv_payload_prev_q) begin
      fv_m_payload_change_when_free : assume (fv_view == fv_req_prev_q);
    end
  end

  // Concurrent twins in iw_jchan_sys_chk, in the order below: a_ack_follows_req (with
  // the raw req here), a_service_answered, a_service_needs_change, a_service_not_early,
  // a_service_by_edge_4, a_change_after_service, a_access_decode, a_events_decode,
  // a_payload_stable_at_service, a_response_with_ack, a_response_only_on_access and
  // a_access_in_window.
  always @(*) begin
    if (fv_live) begin
      // Two-phase order: ack changes only on a service edge, to the value req had (as
      // synchronized, and raw), and every service changes it.
      if (jc_ack_o != fv_ack_prev_q) begin
        fv_a_ack_follows_req :
        assert (fv_service_prev_q && jc_ack_o == fv_req_sync_prev_q && jc_ack_o == fv_req_prev_q);
      end
      if (fv_service_prev_q) begin
        fv_a_service_answered : assert (jc_ack_o != fv_ack_prev_q);
      end
      // Each change of req is served exactly once: a service answers an earlier change
      // not yet served, no earlier than the third edge after it (the access lands on
      // edge 3) and no later than the fourth; req changes again only after that.
      if (fv_service) begin
        fv_a_service_needs_change : assert (fv_owed_q && !fv_req_change);
        fv_a_service_not_early : assert (fv_age_q >= 2'd2);
      end
      if (fv_owed_q && fv_age_q == 2'd3) begin
        fv_a_service_by_edge_4 : assert (fv_service);
      end
      if (fv_req_change) begin
        fv_a_change_after_service : assert (!fv_owed_q);
      end
      // The access and event pulses are the service decoded with the payload's bits.
      fv_a_access_decode : assert (js_acc_valid_o == (fv_service && jc_payload_i[IW_PAY_ACCESS_BIT]));
      fv_a_events_decode :
      assert (js_len_err_o == (fv_service && jc_payload_i[IW_PAY_LEN_ERR_BIT]) &&
              js_overrun_o == (fv_service && jc_payload_i[IW_PAY_OVERRUN_BIT]));
      // The payload is read settled: unchanged since the edge before the service.
      if (fv_service) begin
        fv_a_payload_stable_at_service : assert (jc_payload_i == fv_payload_prev_q);
      end
      // The response changes only on an access edge, together with ack, so it is stable
      // whenever the TCK side sees ack equal to req.
      if (js_rsp_o != fv_rsp_prev_q) begin
        fv_a_rsp_with_ack : assert (jc_ack_o != fv_ack_prev_q);
        fv_a_rsp_only_on_access : assert (fv_acc_prev_q);
      end
      // An access lies inside the JTAG access window the arbiter sees.
      if (js_acc_valid_o) begin
        fv_a_access_in_window : assert (js_active_o);
      end
    end
  end

  // Reachability: an access, a request served with req back at 0 (the second of a
  // pair), a late synchronizer (a change served on the fourth edge), an event-only
  // request, and a request whose payload changed on the same edge as req.
  always @(*) begin
    fv_c_access : cover (fv_live && js_acc_valid_o);
    fv_c_second_of_pair : cover (fv_live && fv_service && !fv_req_sync && js_acc_valid_o);
    fv_c_late_sync : cover (fv_live && fv_service && fv_age_q == 2'd3);
    fv_c_event_only : cover (fv_live && js_overrun_o && !js_acc_valid_o);
    fv_c_payload_with_req :
    cover (fv_live && fv_req_change && jc_payload_i != fv_payload_prev_q);
  end

endmodule
