// JTAG request channel test wrapper: the TCK half and the system half wired as in
// the top level, the system half behind its reset synchronizer; both halves see the
// TAP's access window.
module tb_jchan (
    input  wire        clk_i,
    input  wire        tck_i,
    input  wire        rst_ni,
    input  wire [37:0] tr_record_i,
    input  wire        tr_launch_i,
    input  wire        tr_overrun_i,
    input  wire        tr_len_err_i,
    input  wire        tr_window_i,
    input  wire [31:0] dr_rdata_i,
    output wire        sys_rst_no,
    output wire        jc_req_o,
    output wire [40:0] jc_payload_o,
    output wire        jc_ready_o,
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

  iw_rst_sync u_sys_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (sys_rst_no)
  );

  iw_jchan_tck u_jchan_tck (
      .tck_i       (tck_i),
      .rst_ni      (rst_ni),
      .test_mode_i (1'b0),
      .tr_record_i (tr_record_i),
      .tr_launch_i (tr_launch_i),
      .tr_overrun_i(tr_overrun_i),
      .tr_len_err_i(tr_len_err_i),
      .tr_window_i (tr_window_i),
      .jc_ack_i    (jc_ack_o),
      .jc_req_o    (jc_req_o),
      .jc_payload_o(jc_payload_o),
      .jc_ready_o  (jc_ready_o)
  );

  iw_jchan_sys u_jchan_sys (
      .clk_i         (clk_i),
      .rst_ni        (sys_rst_no),
      .jc_req_i      (jc_req_o),
      .jc_payload_i  (jc_payload_o),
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

endmodule
