// imp-watch formal wrapper for iw_jchan_sys against a four-phase TCK-side model:
// ack rises and falls in order, the system side performs at most one access per req
// high period and only while req is high, and the response is stable while ack is high.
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
  wire fv_service = js_acc_valid_o || js_len_err_o || js_overrun_o;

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

  // Values at the previous system edge, and the observer of accesses per req period.
  reg        fv_started_q;
  reg        fv_rst_n_prev_q;
  reg        fv_req_prev_q;
  reg [40:0] fv_payload_prev_q;
  reg        fv_ack_prev_q;
  reg        fv_req_sync_prev_q;
  reg [36:0] fv_rsp_prev_q;
  reg        fv_acc_prev_q;
  reg        fv_served_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q       <= 1'b1;
    fv_rst_n_prev_q    <= rst_ni;
    fv_req_prev_q      <= jc_req_i;
    fv_payload_prev_q  <= jc_payload_i;
    fv_ack_prev_q      <= jc_ack_o;
    fv_req_sync_prev_q <= fv_req_sync;
    fv_rsp_prev_q      <= js_rsp_o;
    fv_acc_prev_q      <= js_acc_valid_o;
    // Set by a service, cleared whenever req is low: the current req high period has
    // already been served.
    fv_served_q        <= jc_req_i && (fv_served_q || fv_service);
  end
  wire fv_live = fv_started_q && rst_ni && fv_rst_n_prev_q;

  // Assumptions, the TCK half's behaviour as the specification gives it:
  // - power-on: rst_ni is low on the first clock; the system half has no initial values;
  // - rst_ni low resets the TCK half asynchronously, so req is low during reset;
  // - req rises only while the TCK side sees ack low, and falls only once it has seen
  //   ack high (four-phase);
  // - the payload is written only on the edge that raises req, so it does not change
  //   while req stays high (during a TCK-half reset it may change with req low).
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    if (!rst_ni) begin
      fv_m_req_low_in_reset : assume (!jc_req_i);
    end
    if (fv_started_q && jc_req_i && !fv_req_prev_q) begin
      fv_m_req_rise_ack_low : assume (!fv_view);
    end
    if (fv_started_q && !jc_req_i && fv_req_prev_q) begin
      fv_m_req_fall_ack_seen : assume (fv_view);
    end
    if (fv_started_q && jc_req_i && fv_req_prev_q) begin
      fv_m_payload_stable : assume (jc_payload_i == fv_payload_prev_q);
    end
  end

  // Concurrent twins in iw_jchan_sys_chk: a_ack_rise_needs_req, a_ack_fall_needs_req_low,
  // a_one_service_per_request (per synchronized req period), a_service_needs_req,
  // a_response_stable_while_ack, a_response_only_on_access. The port-level forms (raw
  // req) and the access-inside-window property have no concurrent twin.
  always @(*) begin
    if (fv_live) begin
      // Four-phase order: ack rises only on an edge that saw the synchronized req high
      // (and the raw req high), and falls only on one that saw both low.
      if (jc_ack_o && !fv_ack_prev_q) begin
        fv_a_ack_rise_req_high : assert (fv_req_sync_prev_q && fv_req_prev_q);
      end
      if (!jc_ack_o && fv_ack_prev_q) begin
        fv_a_ack_fall_req_low : assert (!fv_req_sync_prev_q && !fv_req_prev_q);
      end
      // At most one service per req high period, only while req is high and ack low.
      if (fv_service) begin
        fv_a_one_service_per_req : assert (!fv_served_q);
        fv_a_service_while_req : assert (jc_req_i && fv_req_sync && !jc_ack_o);
      end
      // The response is stable while ack is high and changes only on an access edge.
      if (fv_ack_prev_q) begin
        fv_a_rsp_stable_ack : assert (js_rsp_o == fv_rsp_prev_q);
      end
      if (!fv_acc_prev_q) begin
        fv_a_rsp_only_on_access : assert (js_rsp_o == fv_rsp_prev_q);
      end
      // An access lies inside the JTAG access window the arbiter sees.
      if (js_acc_valid_o) begin
        fv_a_access_in_window : assert (js_active_o);
      end
    end
  end

  // Reachability: an access, a complete handshake, and a late synchronizer (req high for
  // three clocks and not yet seen), which shows the model's free choices are active.
  reg [1:0] fv_unseen_q;
  always @(posedge clk_i) begin
    fv_unseen_q <= (jc_req_i && !fv_req_sync) ? fv_unseen_q + {1'b0, fv_unseen_q != 2'd3} : 2'd0;
  end
  always @(*) begin
    fv_c_access : cover (fv_live && js_acc_valid_o);
    fv_c_ack_fell : cover (fv_live && !jc_ack_o && fv_ack_prev_q);
    fv_c_late_sync : cover (fv_live && fv_unseen_q == 2'd3);
  end

endmodule
