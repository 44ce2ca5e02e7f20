// imp-watch SPI port checker: one commit per CS_n rise, access only for a valid frame,
// the response written only on a commit and with the right flags, and the frame reset
// asserted after a commit and released only with CS_n seen high (in scan test mode it
// is rst_ni itself), bound into every iw_spi_port.
module iw_spi_port_chk (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        test_mode_i,
    input wire [39:0] ss_frame_i,
    input wire [ 5:0] ss_count_i,
    input wire        ha_spi_grant_i,
    input wire [31:0] dr_rdata_i,
    input wire        spi_frame_rst_no,
    input wire [39:0] sp_rsp_o,
    input wire        sp_req_o,
    input wire        sp_write_o,
    input wire [ 4:0] sp_addr_o,
    input wire        sp_frame_err_o,
    input wire        sp_cs_sync,
    input wire        sp_cs_prev_q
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

  localparam [5:0] CHK_FULL = IW_SPI_FRAME_W[5:0];

  // First clock with the synchronized CS_n high, and the frame judged from the spec's
  // rule: exactly 40 rising edges and both leading bits 0.
  wire chk_rise = sp_cs_sync && !sp_cs_prev_q;
  wire chk_valid = ss_count_i == CHK_FULL && !ss_frame_i[IW_SPI_LEAD_HI_BIT] &&
      !ss_frame_i[IW_SPI_LEAD_LO_BIT];
  wire chk_commit = sp_req_o || sp_frame_err_o;

  // Set by a commit, cleared while the synchronized CS_n is low.
  reg chk_committed_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_committed_q <= 1'b0;
    end else begin
      chk_committed_q <= sp_cs_sync && (chk_committed_q || chk_commit);
    end
  end

  // The two-flop synchronizer shows its reset value for two clocks after reset; from
  // the third it shows a sample of the pin, so only then is CS_n seen high.
  reg [1:0] chk_clocks_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_clocks_q <= 2'd0;
    end else if (chk_clocks_q != 2'd2) begin
      chk_clocks_q <= chk_clocks_q + 2'd1;
    end
  end
  wire chk_cs_seen_high = sp_cs_sync && chk_clocks_q == 2'd2;

  // A clock edge has passed in reset, so the flops hold their reset values even when
  // the simulation starts with the reset already low. Cleared at time zero.
  reg  chk_reset_clocked_q;
  initial chk_reset_clocked_q = 1'b0;
  always @(posedge clk_i) begin
    chk_reset_clocked_q <= !rst_ni;
  end

  a_commit_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) sp_req_o |-> chk_rise && chk_valid);
  a_error_only_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      sp_frame_err_o |-> chk_rise && !chk_valid);
  a_every_rise_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_rise |-> chk_commit);
  a_one_commit_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_commit |-> !chk_committed_q);
  a_response_only_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) !$stable(
      sp_rsp_o
  ) |-> $past(
      chk_commit
  ));
  a_response_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      sp_frame_err_o |=> sp_rsp_o == (40'd1 << IW_SPI_RSP_ERROR_BIT));
  a_response_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      sp_req_o && !ha_spi_grant_i |=> sp_rsp_o == (40'd1 << IW_SPI_RSP_BUSY_BIT));
  a_response_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      sp_req_o && ha_spi_grant_i |=> sp_rsp_o == {3'b001, $past(
      sp_addr_o
  ), ($past(
      sp_write_o
  ) ? {IW_REC_DATA_W{1'b0}} : $past(
      dr_rdata_i
  ))});
  // The frame reset falls only on the edge after a commit seen with the synchronized
  // CS_n high, and always does; it is held through system reset.
  // The functional frame reset, below, is replaced by rst_ni in scan test mode.
  a_frame_reset_is_rst_in_test_mode :
  assert property (@(posedge clk_i) test_mode_i |-> spi_frame_rst_no == rst_ni);
  a_frame_reset_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset || test_mode_i) $fell(
      spi_frame_rst_no
  ) |-> $past(
      chk_commit && sp_cs_sync, 2
  ));
  a_frame_reset_follows_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset || test_mode_i) chk_commit |-> ##2 !spi_frame_rst_no);
  a_frame_reset_in_reset :
  assert property (@(posedge clk_i) !rst_ni && chk_reset_clocked_q |-> !spi_frame_rst_no);
  // It is released only on an edge that sees CS_n high, so after system reset it is
  // held until CS_n is seen high; and on such an edge it is released, except on the
  // edge that asserts it, so it lasts one clock when CS_n stays high for the
  // specification's minimum.
  a_frame_reset_release_cs_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset || test_mode_i) $rose(
      spi_frame_rst_no
  ) |-> $past(
      chk_cs_seen_high
  ));
  a_frame_reset_one_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset || test_mode_i) chk_cs_seen_high && !$past(
      chk_commit
  ) |=> spi_frame_rst_no);

endmodule

bind iw_spi_port iw_spi_port_chk u_iw_spi_port_chk (.*);
