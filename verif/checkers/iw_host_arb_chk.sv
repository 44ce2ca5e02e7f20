// imp-watch host arbiter checker: one register access per clock, JTAG precedence, and
// the refusal of SPI frames that overlap the JTAG access window.
module iw_host_arb_chk (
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
    input wire        sp_frame_active_i,
    input wire        ha_acc_valid_o,
    input wire        ha_acc_write_o,
    input wire [ 4:0] ha_acc_addr_o,
    input wire [31:0] ha_acc_wdata_o,
    input wire        ha_spi_grant_o,
    input wire        ha_spi_refuse_o
);

  // Reference of the overlap rule: the window was seen on some clock of the last
  // CS_n-low period (as synchronized); restarted at a frame start, consumed by the
  // commit that follows the frame.
  reg chk_frame_active_q;
  reg chk_window_seen_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_frame_active_q <= 1'b0;
      chk_window_seen_q  <= 1'b0;
    end else begin
      chk_frame_active_q <= sp_frame_active_i;
      if (sp_frame_active_i && !chk_frame_active_q) begin
        chk_window_seen_q <= js_active_i;
      end else if (sp_frame_active_i && js_active_i) begin
        chk_window_seen_q <= 1'b1;
      end else if (!sp_frame_active_i && sp_req_i) begin
        chk_window_seen_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // Every assertion is off in reset and on the first clock after it, so that $past
  // never reaches back to a value sampled before the reset took effect.
  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !chk_started_q);

  wire chk_jtag_busy = js_active_i || js_acc_valid_i;
  wire chk_answered = ha_spi_grant_o || ha_spi_refuse_o;
  wire chk_jtag_passed = ha_acc_write_o == js_acc_write_i && ha_acc_addr_o == js_acc_addr_i &&
      ha_acc_wdata_o == js_acc_wdata_i;
  wire chk_spi_passed = ha_acc_write_o == sp_write_i && ha_acc_addr_o == sp_addr_i &&
      ha_acc_wdata_o == sp_wdata_i;

  // One register access per clock: the JTAG access or a granted SPI frame.
  a_one_access :
  assert property (!(js_acc_valid_i && ha_spi_grant_o));

  a_valid_is_jtag_or_grant :
  assert property (ha_acc_valid_o == (js_acc_valid_i || ha_spi_grant_o));

  // A JTAG access always proceeds, unchanged; a granted SPI access likewise.
  a_jtag_proceeds :
  assert property (js_acc_valid_i |-> ha_acc_valid_o && chk_jtag_passed);

  a_spi_access_passes :
  assert property (ha_spi_grant_o |-> chk_spi_passed);

  // SPI is never granted beside a JTAG access or inside the window.
  a_no_grant_in_window :
  assert property (ha_spi_grant_o |-> !chk_jtag_busy);

  // Grant and refuse answer a committed frame, exactly one of them.
  a_grant_refuse_exclusive :
  assert property (!(ha_spi_grant_o && ha_spi_refuse_o));

  a_answer_only_to_request :
  assert property (chk_answered |-> sp_req_i);

  a_request_answered :
  assert property (sp_req_i |-> chk_answered);

  // A frame that overlapped the window earlier is refused; one that did not, and
  // whose commit clock is clear of JTAG, is granted.
  a_overlap_refused :
  assert property (sp_req_i && chk_window_seen_q |-> ha_spi_refuse_o);

  a_clear_frame_granted :
  assert property (sp_req_i && !chk_window_seen_q && !chk_jtag_busy |-> ha_spi_grant_o);

endmodule

bind iw_host_arb iw_host_arb_chk u_iw_host_arb_chk (.*);
