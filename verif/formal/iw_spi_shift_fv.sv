// imp-watch formal wrapper for iw_spi_shift: the bit count saturates at 41 and never
// wraps, the MISO index stops at the frame end, MISO is the indexed response bit,
// nothing moves while CS_n is high, and the frame reset clears count and index.
module iw_spi_shift_fv (
    input wire        spi_sclk_i,
    input wire        spi_cs_ni,
    input wire        spi_mosi_i,
    input wire        spi_frame_rst_ni,
    input wire [39:0] sp_rsp_i
);
  `include "imp_watch_defs.vh"

  localparam [5:0] FV_FRAME_END = IW_SPI_FRAME_W[5:0];
  localparam [5:0] FV_COUNT_MAX = 6'd41;

  wire        spi_miso_o;
  wire        spi_miso_oe_o;
  wire [39:0] ss_frame_o;
  wire [ 5:0] ss_count_o;

  iw_spi_shift u_dut (
      .spi_sclk_i      (spi_sclk_i),
      .spi_cs_ni       (spi_cs_ni),
      .spi_mosi_i      (spi_mosi_i),
      .spi_frame_rst_ni(spi_frame_rst_ni),
      .sp_rsp_i        (sp_rsp_i),
      .spi_miso_o      (spi_miso_o),
      .spi_miso_oe_o   (spi_miso_oe_o),
      .ss_frame_o      (ss_frame_o),
      .ss_count_o      (ss_count_o)
  );

  // The falling-edge index flop that selects the MISO bit (specification, "SPI slave").
  wire [ 5:0] fv_index = u_dut.ss_index_q;

  // Values at the previous solver step. SCLK, CS_n and the frame reset are free inputs
  // that may change at any step; these flops run on the solver's own step (the .sby
  // script turns every flop clocked by fv_gclk into a global-clock flop), so that an
  // SCLK edge is a change of spi_sclk_i between two steps.
  (* gclk *)wire        fv_gclk;
  reg         fv_started_q;
  reg         fv_sclk_prev_q;
  reg         fv_cs_n_prev_q;
  reg         fv_mosi_prev_q;
  reg         fv_frame_rst_n_prev_q;
  reg  [39:0] fv_frame_prev_q;
  reg  [ 5:0] fv_count_prev_q;
  reg  [ 5:0] fv_index_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge fv_gclk) begin
    fv_started_q          <= 1'b1;
    fv_sclk_prev_q        <= spi_sclk_i;
    fv_cs_n_prev_q        <= spi_cs_ni;
    fv_mosi_prev_q        <= spi_mosi_i;
    fv_frame_rst_n_prev_q <= spi_frame_rst_ni;
    fv_frame_prev_q       <= ss_frame_o;
    fv_count_prev_q       <= ss_count_o;
    fv_index_prev_q       <= fv_index;
  end

  wire fv_rise = fv_started_q && spi_sclk_i && !fv_sclk_prev_q;
  wire fv_fall = fv_started_q && !spi_sclk_i && fv_sclk_prev_q;
  // Out of the frame reset at this step and the one before: no reset acted between.
  wire fv_live = fv_started_q && spi_frame_rst_ni && fv_frame_rst_n_prev_q;
  wire [5:0] fv_count_next = (fv_count_prev_q == FV_COUNT_MAX) ? FV_COUNT_MAX :
      fv_count_prev_q + 6'd1;
  wire [5:0] fv_index_next = (fv_index_prev_q == FV_FRAME_END) ? FV_FRAME_END :
      fv_index_prev_q + 6'd1;
  // MISO from the specification: response bit (39 - index), 0 once the index is 40.
  wire fv_miso = (fv_index < FV_FRAME_END) ? sp_rsp_i[FV_FRAME_END-6'd1-fv_index] : 1'b0;

  // Assumptions. Power-on: the frame reset is asserted at the first step (count and
  // index have no initial value). The environment's promise: no SCLK edge while CS_n
  // is high (an edge at the step where CS_n rises is still part of the frame, as a
  // flop clocked by that edge samples CS_n low). The frame reset, MOSI and the
  // response are free otherwise: the reset may be asserted and released at any step.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!spi_frame_rst_ni);
    end
    if (fv_started_q && fv_cs_n_prev_q) begin
      fv_m_no_sclk_edge_deselected : assume (spi_sclk_i == fv_sclk_prev_q);
    end
  end

  // Concurrent twins in iw_spi_shift_chk: a_count_never_above_max, a_index_never_above_frame,
  // a_frame_reset_clears_count, _index (sampled as a reset is released), a_miso_enable,
  // a_miso_bit, a_count_step, a_shift_msb_first, a_index_step,
  // a_count_still_while_deselected, a_index_still_while_deselected and
  // a_frame_still_while_deselected. They sample SCLK edges, so the three "held"
  // assertions (nothing changes between edges) have no twin; and in simulation the
  // deselected ones also see SCLK edges while CS_n is high, which this proof assumes
  // away.
  always @(*) begin
    if (fv_started_q) begin
      // The bit count never exceeds the specification's 41 ...
      fv_a_count_max : assert (ss_count_o <= FV_COUNT_MAX);
      // ... and the MISO index never passes the frame end.
      fv_a_index_max : assert (fv_index <= FV_FRAME_END);
      // The frame reset clears count and index while it is asserted.
      if (!spi_frame_rst_ni) begin
        fv_a_reset_clears_count : assert (ss_count_o == 6'd0);
        fv_a_reset_clears_index : assert (fv_index == 6'd0);
      end
      // MISO's output enable is !CS_n; during a frame MISO is the indexed bit.
      fv_a_miso_enable : assert (spi_miso_oe_o == !spi_cs_ni);
      if (!spi_cs_ni) begin
        fv_a_miso_bit : assert (spi_miso_o == fv_miso);
      end
    end
    if (fv_live) begin
      // A rising SCLK edge counts one and shifts MOSI in, MSB first; at 41 the count
      // stays 41 (it saturates and never wraps). Without one, count and frame hold.
      if (fv_rise) begin
        fv_a_count_step : assert (ss_count_o == fv_count_next);
        fv_a_shift : assert (ss_frame_o == {fv_frame_prev_q[38:0], fv_mosi_prev_q});
      end else begin
        fv_a_count_held : assert (ss_count_o == fv_count_prev_q);
        fv_a_frame_held : assert (ss_frame_o == fv_frame_prev_q);
      end
      // A falling edge advances the index, which stops at the frame end (40).
      if (fv_fall) begin
        fv_a_index_step : assert (fv_index == fv_index_next);
      end else begin
        fv_a_index_held : assert (fv_index == fv_index_prev_q);
      end
      // Nothing moves while CS_n is high.
      if (fv_cs_n_prev_q && spi_cs_ni) begin
        fv_a_deselected_count : assert (ss_count_o == fv_count_prev_q);
        fv_a_deselected_index : assert (fv_index == fv_index_prev_q);
        fv_a_deselected_frame : assert (ss_frame_o == fv_frame_prev_q);
      end
    end
  end

  // Reachability: a full 40-bit frame at the CS_n rise, the count held at 41 by an
  // edge, the index held at the frame end by an edge, and a frame reset mid-frame.
  always @(*) begin
    fv_c_frame_full : cover (fv_live && spi_cs_ni && !fv_cs_n_prev_q && ss_count_o == FV_FRAME_END);
    fv_c_count_saturated : cover (fv_live && fv_rise && fv_count_prev_q == FV_COUNT_MAX);
    fv_c_index_at_end : cover (fv_live && fv_fall && fv_index_prev_q == FV_FRAME_END);
    fv_c_reset_mid_frame :
    cover (fv_started_q && !spi_frame_rst_ni && !spi_cs_ni && fv_count_prev_q != 6'd0);
  end

endmodule
