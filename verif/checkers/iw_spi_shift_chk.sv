// imp-watch SPI shifter checker: shifting, the saturating bit count, the MISO bit
// index against the count and stopping at the frame end, MISO and its enable, nothing
// moving while CS_n is high, the frame reset clearing count and index, and the response
// held static during a frame, bound into every iw_spi_shift.
module iw_spi_shift_chk (
    input wire        spi_sclk_i,
    input wire        spi_cs_ni,
    input wire        spi_mosi_i,
    input wire        spi_frame_rst_ni,
    input wire [39:0] sp_rsp_i,
    input wire        spi_miso_o,
    input wire        spi_miso_oe_o,
    input wire [39:0] ss_frame_o,
    input wire [ 5:0] ss_count_o,
    input wire [ 5:0] ss_index_q
);
  `include "imp_watch_defs.vh"

  localparam [5:0] CHK_FULL = IW_SPI_FRAME_W[5:0];

  // Frame-reset releases are numbered; a release while CS_n is high starts a clean
  // frame. The count and index checks hold only for a clean frame: one cut by a reset
  // (system reset mid-frame) is outside them.
  reg [31:0] chk_release_num_q;
  reg        chk_clean_q;
  always @(posedge spi_frame_rst_ni) begin
    chk_release_num_q <= chk_release_num_q + 32'd1;
    chk_clean_q       <= spi_cs_ni;
  end

  // Release number seen at the previous rising SCLK edge: equal to the current one
  // when that edge belongs to the same frame, so that $past refers to this frame.
  reg [31:0] chk_edge_num_q;
  always @(posedge spi_sclk_i) begin
    chk_edge_num_q <= chk_release_num_q;
  end
  wire        chk_same_frame = chk_edge_num_q == chk_release_num_q;

  // The same for falling SCLK edges, which move the MISO index.
  reg  [31:0] chk_fall_num_q;
  always @(negedge spi_sclk_i) begin
    chk_fall_num_q <= chk_release_num_q;
  end
  wire        chk_fall_same_frame = chk_fall_num_q == chk_release_num_q;
  wire        chk_fall_off = !spi_frame_rst_ni || !chk_fall_same_frame;

  // A release that follows an assertion of the frame reset: the release number at the
  // last assertion equals the current one. A rising edge of the reset out of the random
  // initial state, with no assertion before it, is not a release of a reset.
  reg  [31:0] chk_assert_num_q;
  always @(negedge spi_frame_rst_ni) begin
    chk_assert_num_q <= chk_release_num_q;
  end
  wire chk_real_release = chk_assert_num_q == chk_release_num_q;

  // Expected MISO from the count: in mode 0, before each rising edge, as many falling
  // edges as rising edges have passed since the frame state was cleared.
  reg  chk_miso;
  always @(*) begin
    chk_miso = 1'b0;
    if (ss_count_o < CHK_FULL) begin
      chk_miso = sp_rsp_i[CHK_FULL-6'd1-ss_count_o];
    end
  end

  a_shift_msb_first :
  assert property (@(posedge spi_sclk_i) disable iff (!chk_same_frame) $past(
      !spi_cs_ni
  ) |-> ss_frame_o == {$past(
      ss_frame_o[IW_SPI_FRAME_W-2:0]
  ), $past(
      spi_mosi_i
  )});
  a_frame_still_while_deselected :
  assert property (@(posedge spi_sclk_i) disable iff (!chk_same_frame) $past(
      spi_cs_ni
  ) |-> $stable(
      ss_frame_o
  ));
  a_count_never_above_max :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni)
      ss_count_o <= IW_SPI_COUNT_MAX);
  a_frame_starts_cleared :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_clean_q)
      !chk_same_frame && !spi_cs_ni |-> ss_count_o == 6'd0 && ss_index_q == 6'd0);
  a_count_step :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_clean_q)
      chk_same_frame && $past(
      !spi_cs_ni
  ) |-> ss_count_o == ($past(
      ss_count_o
  ) == IW_SPI_COUNT_MAX ? IW_SPI_COUNT_MAX : $past(
      ss_count_o
  ) + 6'd1));
  a_index_follows_count :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_clean_q)
      !spi_cs_ni && ss_count_o <= CHK_FULL |-> ss_index_q == ss_count_o);
  a_miso_bit :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_clean_q)
      !spi_cs_ni |-> spi_miso_o == chk_miso);
  a_index_never_above_frame :
  assert property (@(negedge spi_sclk_i) disable iff (!spi_frame_rst_ni) ss_index_q <= CHK_FULL);
  a_index_step :
  assert property (@(negedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_clean_q)
      chk_fall_same_frame && $past(
      !spi_cs_ni
  ) |-> ss_index_q == ($past(
      ss_index_q
  ) == CHK_FULL ? CHK_FULL : $past(
      ss_index_q
  ) + 6'd1));
  // Nothing moves while CS_n is high: an SCLK edge then (another slave's traffic, which
  // the formal proof assumes away) changes neither the count nor the index.
  a_count_still_while_deselected :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_same_frame) $past(
      spi_cs_ni
  ) |-> $stable(
      ss_count_o
  ));
  a_index_still_while_deselected :
  assert property (@(negedge spi_sclk_i) disable iff (chk_fall_off) $past(
      spi_cs_ni
  ) |-> $stable(
      ss_index_q
  ));
  // The frame reset clears count and index: both read 0 as it is released.
  a_frame_reset_clears_count :
  assert property (@(posedge spi_frame_rst_ni) chk_real_release |-> ss_count_o == 6'd0);
  a_frame_reset_clears_index :
  assert property (@(posedge spi_frame_rst_ni) chk_real_release |-> ss_index_q == 6'd0);
  a_miso_enable :
  assert property (@(posedge spi_sclk_i) spi_miso_oe_o == !spi_cs_ni);
  a_response_static_in_frame :
  assert property (@(posedge spi_sclk_i) disable iff (!spi_frame_rst_ni || !chk_same_frame) $past(
      !spi_cs_ni
  ) && !spi_cs_ni |-> $stable(
      sp_rsp_i
  ));

endmodule

bind iw_spi_shift iw_spi_shift_chk u_iw_spi_shift_chk (.*);
