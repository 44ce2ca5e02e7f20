// imp-watch JTAG request channel, system half: synchronizes req and the TAP access
// window, performs the payload's access on the edge a change of req is first seen,
// writes the JTAG response and answers with the same change of ack (two-phase
// handshake).
module iw_jchan_sys (
    input  wire        clk_i,
    input  wire        rst_ni,
    input  wire        jc_req_i,
    input  wire [40:0] jc_payload_i,
    input  wire        tr_window_i,
    input  wire [31:0] dr_rdata_i,
    output wire        jc_ack_o,
    output wire [36:0] js_rsp_o,
    output wire        js_acc_valid_o,
    output wire        js_acc_write_o,
    output wire [ 4:0] js_acc_addr_o,
    output wire [31:0] js_acc_wdata_o,
    output wire        js_active_o,
    output wire        js_len_err_o,
    output wire        js_overrun_o
);
  `include "imp_watch_defs.vh"

  wire                js_req_sync;
  wire                js_window_sync;
  reg                 js_ack_q;
  reg  [IW_RSP_W-1:0] js_rsp_q;
  // A request is a change of req: it is served on the first edge the change is seen,
  // straight from the synchronizer output, with no further stage. The payload was
  // written no later than the change and stays unchanged until the same change of
  // ack is seen in the TCK domain, so it is settled and is read as one word.
  wire                js_service;
  wire                js_access;

  iw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sync_d_i(jc_req_i),
      .sync_q_o(js_req_sync)
  );

  iw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_window_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sync_d_i(tr_window_i),
      .sync_q_o(js_window_sync)
  );

  assign js_service = js_req_sync ^ js_ack_q;
  assign js_access  = js_service & jc_payload_i[IW_PAY_ACCESS_BIT];

  // ack takes the synchronized req on every edge, so it changes exactly on the service
  // edge, where the two differ, and each change of req is served exactly once. The
  // response changes only on an access edge, together with ack, and the TCK side reads
  // it only when READY shows that change of ack seen, so it is stable whenever it is
  // captured.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      js_ack_q <= 1'b0;
      js_rsp_q <= {IW_RSP_W{1'b0}};
    end else begin
      js_ack_q <= js_req_sync;
      if (js_access) begin
        js_rsp_q[IW_REC_ADDR_LSB+:IW_REC_ADDR_W] <= jc_payload_i[IW_REC_ADDR_LSB+:IW_REC_ADDR_W];
        js_rsp_q[IW_REC_DATA_W-1:0] <=
            jc_payload_i[IW_REC_WRITE_BIT] ? {IW_REC_DATA_W{1'b0}} : dr_rdata_i;
      end
    end
  end

  assign jc_ack_o       = js_ack_q;
  assign js_rsp_o       = js_rsp_q;
  assign js_acc_valid_o = js_access;
  assign js_acc_write_o = jc_payload_i[IW_REC_WRITE_BIT];
  assign js_acc_addr_o  = jc_payload_i[IW_REC_ADDR_LSB+:IW_REC_ADDR_W];
  assign js_acc_wdata_o = jc_payload_i[IW_REC_DATA_W-1:0];
  assign js_len_err_o   = js_service & jc_payload_i[IW_PAY_LEN_ERR_BIT];
  assign js_overrun_o   = js_service & jc_payload_i[IW_PAY_OVERRUN_BIT];
  // JTAG access window: the TAP between Capture-DR and Update-DR of the debug chain,
  // or a request (event-only ones too) that has arrived and is not yet served.
  assign js_active_o    = js_window_sync | js_service;

endmodule
