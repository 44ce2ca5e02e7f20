// imp-watch request channel checker, system half: two-phase order (ack follows req),
// each change of req served exactly once within the landing budget, payload stable when
// read, response written only on an access and only together with ack, bound into
// every iw_jchan_sys.
module iw_jchan_sys_chk (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        jc_req_i,
    input wire [40:0] jc_payload_i,
    input wire [31:0] dr_rdata_i,
    input wire        jc_ack_o,
    input wire [36:0] js_rsp_o,
    input wire        js_acc_valid_o,
    input wire        js_acc_write_o,
    input wire [ 4:0] js_acc_addr_o,
    input wire        js_active_o,
    input wire        js_len_err_o,
    input wire        js_overrun_o,
    input wire        js_req_sync
);

  // A reset with no clock edge inside it (rst_ni pulsed in scan test mode) leaves $past,
  // $rose and $stable at values sampled before it, so the first rising clk_i edge after
  // such a reset (or after one before any clock edge) is not checked; a reset that spans
  // a rising edge disables nothing more.
  reg chk_reset_tgl_q;
  reg chk_clocked_tgl_q;
  initial begin
    chk_reset_tgl_q   = 1'b0;
    chk_clocked_tgl_q = 1'b0;
  end
  always @(negedge rst_ni) begin
    chk_reset_tgl_q <= !chk_reset_tgl_q;
  end
  always @(posedge clk_i) begin
    chk_clocked_tgl_q <= chk_reset_tgl_q;
  end
  wire chk_unclocked_reset = chk_clocked_tgl_q != chk_reset_tgl_q;
  `include "imp_watch_defs.vh"

  // Two-phase: a request is waiting for service while the synchronized req differs
  // from ack.
  wire       chk_service = js_req_sync != jc_ack_o;

  // Observer of the raw req: a change not yet served, and the system edges since it
  // (1 on the edge that first sees it, saturating at 3). Reset drops a request in flight.
  reg        chk_req_q;
  reg        chk_owed_q;
  reg  [1:0] chk_age_q;
  wire       chk_req_change = jc_req_i != chk_req_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_req_q  <= 1'b0;
      chk_owed_q <= 1'b0;
      chk_age_q  <= 2'd0;
    end else begin
      chk_req_q  <= jc_req_i;
      chk_owed_q <= (chk_owed_q || chk_req_change) && !chk_service;
      if (chk_req_change) begin
        chk_age_q <= 2'd1;
      end else if (chk_age_q != 2'd3) begin
        chk_age_q <= chk_age_q + 2'd1;
      end
    end
  end

  // ack changes only on a service edge, to the value the synchronized req showed.
  a_ack_follows_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) $changed(
      jc_ack_o
  ) |-> $past(
      chk_service
  ) && jc_ack_o == $past(
      js_req_sync
  ));
  a_service_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_service |=> $changed(
      jc_ack_o
  ));
  // Each change of req is served exactly once: a service answers an earlier change not
  // yet served, on the third or fourth edge after it (the second synchronizer flop
  // shows it at edge 2 or 3, and the access is made on the next edge); a change of req
  // comes only after the previous one was served.
  a_service_needs_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_service |-> chk_owed_q && !chk_req_change);
  a_service_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_service |-> chk_age_q >= 2'd2);
  a_service_by_edge_4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_owed_q && chk_age_q == 2'd3 |-> chk_service);
  a_change_after_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_req_change |-> !chk_owed_q);
  // The access and event pulses are the service decoded with the payload's bits.
  a_access_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      js_acc_valid_o == (chk_service && jc_payload_i[IW_PAY_ACCESS_BIT]));
  a_events_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      js_len_err_o == (chk_service && jc_payload_i[IW_PAY_LEN_ERR_BIT]) &&
      js_overrun_o == (chk_service && jc_payload_i[IW_PAY_OVERRUN_BIT]));
  a_access_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) js_acc_valid_o |-> js_active_o);
  // The payload is read on the service edge only and must have settled a clock before
  // it; once ack has followed req the TCK side may reload it.
  a_payload_stable_at_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_service |-> $stable(
      jc_payload_i
  ));
  // The response changes only on an access edge, together with ack, so it is stable
  // whenever the TCK side sees ack equal to req.
  a_response_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) !$stable(
      js_rsp_o
  ) |-> $changed(
      jc_ack_o
  ));
  a_response_only_on_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) !$stable(
      js_rsp_o
  ) |-> $past(
      js_acc_valid_o
  ));
  a_response_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) js_acc_valid_o |=> js_rsp_o == {$past(
      js_acc_addr_o
  ), ($past(
      js_acc_write_o
  ) ? {IW_REC_DATA_W{1'b0}} : $past(
      dr_rdata_i
  ))});

endmodule

bind iw_jchan_sys iw_jchan_sys_chk u_iw_jchan_sys_chk (.*);
