// imp-watch formal wrapper for iw_host_arb: at most one register access per clock, the
// JTAG access always proceeds unchanged, SPI is never granted inside the JTAG access
// window, and grant and refuse are exclusive and answer only a committed frame.
module iw_host_arb_fv (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        js_acc_valid_i,
    input wire        js_acc_write_i,
    input wire [ 4:0] js_acc_addr_i,
    input wire [31:0] js_acc_wdata_i,
    input wire        js_active_i,
    input wire        sp_req_i,
    input wire        sp_write_i,
    input wire [ 4:0] sp_addr_i,
    input wire [31:0] sp_wdata_i,
    input wire        sp_frame_active_i
);
  `include "imp_watch_defs.vh"

  wire        ha_acc_valid_o;
  wire        ha_acc_write_o;
  wire [ 4:0] ha_acc_addr_o;
  wire [31:0] ha_acc_wdata_o;
  wire        ha_spi_grant_o;
  wire        ha_spi_refuse_o;

  iw_host_arb u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .js_acc_valid_i   (js_acc_valid_i),
      .js_acc_write_i   (js_acc_write_i),
      .js_acc_addr_i    (js_acc_addr_i),
      .js_acc_wdata_i   (js_acc_wdata_i),
      .js_active_i      (js_active_i),
      .sp_req_i         (sp_req_i),
      .sp_write_i       (sp_write_i),
      .sp_addr_i        (sp_addr_i),
      .sp_wdata_i       (sp_wdata_i),
      .sp_frame_active_i(sp_frame_active_i),
      .ha_acc_valid_o   (ha_acc_valid_o),
      .ha_acc_write_o   (ha_acc_write_o),
      .ha_acc_addr_o    (ha_acc_addr_o),
      .ha_acc_wdata_o   (ha_acc_wdata_o),
      .ha_spi_grant_o   (ha_spi_grant_o),
      .ha_spi_refuse_o  (ha_spi_refuse_o)
  );

  // Reference of the window rule: the window was present on some clock of the current
  // or last CS_n-low period (as synchronized); a new period starts afresh, and the
  // commit that answers the frame consumes it.
  reg fv_started_q;
  reg fv_frame_prev_q;
  reg fv_seen_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q    <= 1'b1;
    fv_frame_prev_q <= sp_frame_active_i;
    if (!rst_ni) begin
      fv_seen_q <= 1'b0;
    end else if (sp_frame_active_i) begin
      fv_seen_q <= (fv_frame_prev_q && fv_seen_q) || js_active_i;
    end else if (sp_req_i) begin
      fv_seen_q <= 1'b0;
    end
  end
  // The window as the commit clock sees it: now, a JTAG access now, or during the frame.
  wire fv_in_window = js_active_i || js_acc_valid_i || fv_seen_q;

  // Assumptions:
  // - power-on: rst_ni is low on the first clock (the overlap flops have no initial
  //   value, and the reference starts from the reset state);
  // - the SPI port commits only with the synchronized CS_n high, so sp_req_i is never
  //   high together with sp_frame_active_i.
  // Nothing else is assumed: the JTAG access may come with or without the window.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    fv_m_commit_outside_frame : assume (!(sp_req_i && sp_frame_active_i));
  end

  // Concurrent twins in iw_host_arb_chk: a_one_access, a_valid_is_jtag_or_grant,
  // a_jtag_proceeds, a_spi_access_passes, a_no_grant_in_window and a_overlap_refused
  // (together the window rule), a_grant_refuse_exclusive, a_answer_only_to_request,
  // a_request_answered.
  always @(*) begin
    if (fv_started_q && rst_ni) begin
      // One register access per clock: the JTAG access, or a granted SPI frame.
      fv_a_one_access : assert (!(js_acc_valid_i && ha_spi_grant_o));
      fv_a_valid_is_jtag_or_grant : assert (ha_acc_valid_o == (js_acc_valid_i || ha_spi_grant_o));
      // A JTAG access always proceeds, unchanged.
      if (js_acc_valid_i) begin
        fv_a_jtag_proceeds :
        assert (ha_acc_valid_o && ha_acc_write_o == js_acc_write_i &&
                ha_acc_addr_o == js_acc_addr_i && ha_acc_wdata_o == js_acc_wdata_i);
      end
      // A granted SPI access passes unchanged.
      if (ha_spi_grant_o) begin
        fv_a_spi_passes :
        assert (ha_acc_write_o == sp_write_i && ha_acc_addr_o == sp_addr_i &&
                ha_acc_wdata_o == sp_wdata_i);
      end
      // SPI is never granted in the window; a commit outside it is granted.
      if (ha_spi_grant_o) begin
        fv_a_no_grant_in_window : assert (!fv_in_window);
      end
      if (sp_req_i && !fv_in_window) begin
        fv_a_grant_outside_window : assert (ha_spi_grant_o);
      end
      // Grant and refuse are exclusive, answer only a commit, and answer every commit.
      fv_a_grant_refuse_exclusive : assert (!(ha_spi_grant_o && ha_spi_refuse_o));
      if (ha_spi_grant_o || ha_spi_refuse_o) begin
        fv_a_answer_only_request : assert (sp_req_i);
      end
      if (sp_req_i) begin
        fv_a_request_answered : assert (ha_spi_grant_o || ha_spi_refuse_o);
      end
    end
  end

  // Reachability: a grant, a refusal for a window seen only earlier in the frame.
  always @(*) begin
    fv_c_grant : cover (fv_started_q && rst_ni && ha_spi_grant_o);
    fv_c_refuse_overlap :
    cover (fv_started_q && rst_ni && ha_spi_refuse_o && !js_active_i && !js_acc_valid_i);
  end

endmodule
