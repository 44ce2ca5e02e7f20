// imp-watch request channel checker, system half: four-phase order, one service per
// request, payload stable while req is seen, response written only on an access and
// stable while ack is high, bound into every iw_jchan_sys.
module iw_jchan_sys_chk (
    input wire        clk_i,
    input wire        rst_ni,
    input wire [40:0] jc_payload_i,
    input wire [31:0] dr_rdata_i,
    input wire        jc_ack_o,
    input wire [36:0] js_rsp_o,
    input wire        js_acc_valid_o,
    input wire        js_acc_write_o,
    input wire [ 4:0] js_acc_addr_o,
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

  // Set once a request has been served; cleared when req is seen low, which must
  // happen before the next request can rise.
  reg  chk_served_q;
  wire chk_serve = js_acc_valid_o || js_len_err_o || js_overrun_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_served_q <= 1'b0;
    end else begin
      chk_served_q <= js_req_sync && (chk_served_q || chk_serve);
    end
  end

  a_ack_rise_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) $rose(
      jc_ack_o
  ) |-> $past(
      js_req_sync
  ));
  a_ack_fall_needs_req_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) $fell(
      jc_ack_o
  ) |-> !$past(
      js_req_sync
  ));
  a_ack_rise_with_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) $rose(
      jc_ack_o
  ) |-> $past(
      js_acc_valid_o
  ) == $past(
      jc_payload_i[IW_PAY_ACCESS_BIT]
  ));
  a_one_service_per_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_serve |-> !chk_served_q);
  a_service_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_serve |-> js_req_sync && !jc_ack_o);
  a_access_needs_access_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      js_acc_valid_o |-> jc_payload_i[IW_PAY_ACCESS_BIT]);
  // The payload is read on the service edge only (req seen, ack low) and must have
  // settled a clock before it; once ack is up the TCK side may reload the record while
  // the synchronized req still shows high.
  a_payload_stable_while_req_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) js_req_sync && !jc_ack_o |-> $stable(
      jc_payload_i
  ));
  a_response_stable_while_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) $past(
      jc_ack_o
  ) |-> $stable(
      js_rsp_o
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
