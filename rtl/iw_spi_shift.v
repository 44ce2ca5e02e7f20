// imp-watch SPI slave shifter (SCLK domain, mode 0): samples MOSI into the 40-bit
// frame register on rising SCLK, counts the rising edges, and drives MISO from the
// system's response register through a falling-edge bit index.
module iw_spi_shift (
    input  wire        spi_sclk_i,
    input  wire        spi_cs_ni,
    input  wire        spi_mosi_i,
    input  wire        spi_frame_rst_ni,
    input  wire [39:0] sp_rsp_i,
    output wire        spi_miso_o,
    output wire        spi_miso_oe_o,
    output wire [39:0] ss_frame_o,
    output wire [ 5:0] ss_count_o
);
  `include "imp_watch_defs.vh"

  // The MISO bit index stops at the frame length, where MISO reads 0.
  localparam [IW_SPI_COUNT_W-1:0] SS_INDEX_END = IW_SPI_FRAME_W[IW_SPI_COUNT_W-1:0];
  localparam [IW_SPI_COUNT_W-1:0] SS_INDEX_MSB = SS_INDEX_END - 1'b1;

  // Frame register: data, judged by the system side only together with the count,
  // which the frame reset clears; so it needs no reset of its own.
  reg  [IW_SPI_FRAME_W-1:0] ss_frame_q;
  reg  [IW_SPI_COUNT_W-1:0] ss_count_q;
  reg  [IW_SPI_COUNT_W-1:0] ss_index_q;
  wire [IW_SPI_COUNT_W-1:0] ss_bit_sel;
  reg                       ss_miso;

  // The frame state moves only while this slave is selected: on a shared bus SCLK
  // may run for another slave, and the system side reads the frame and count while
  // CS_n is high, trusting them to be still.
  always @(posedge spi_sclk_i) begin
    if (!spi_cs_ni) begin
      ss_frame_q <= {ss_frame_q[IW_SPI_FRAME_W-2:0], spi_mosi_i};
    end
  end

  // The system side releases the frame reset only on a clock that sees its
  // synchronized CS_n high, after a commit and after system reset alike, while SCLK
  // idles low (mode 0), so the release never meets a live SCLK edge.
  always @(posedge spi_sclk_i or negedge spi_frame_rst_ni) begin
    if (!spi_frame_rst_ni) begin
      ss_count_q <= {IW_SPI_COUNT_W{1'b0}};
    end else if (!spi_cs_ni && ss_count_q != IW_SPI_COUNT_MAX) begin
      ss_count_q <= ss_count_q + 1'b1;
    end
  end

  always @(negedge spi_sclk_i or negedge spi_frame_rst_ni) begin
    if (!spi_frame_rst_ni) begin
      ss_index_q <= {IW_SPI_COUNT_W{1'b0}};
    end else if (!spi_cs_ni && ss_index_q != SS_INDEX_END) begin
      ss_index_q <= ss_index_q + 1'b1;
    end
  end

  assign ss_bit_sel = SS_INDEX_MSB - ss_index_q;

  always @(*) begin
    ss_miso = 1'b0;
    if (ss_index_q < SS_INDEX_END) begin
      ss_miso = sp_rsp_i[ss_bit_sel];
    end
  end

  // MISO and its enable are not flops. The first response bit is due at the CS_n
  // fall, before any SCLK edge, so no SCLK flop can launch it; instead the falling-
  // edge index selects a bit of the response register, a system flop that is static
  // for the whole frame, and MISO settles a mux delay after each falling edge, half a
  // period before the master samples it. The enable must follow CS_n with no SCLK
  // edge at all, for the same reason.
  assign spi_miso_o    = ss_miso;
  assign spi_miso_oe_o = !spi_cs_ni;
  assign ss_frame_o    = ss_frame_q;
  assign ss_count_o    = ss_count_q;

endmodule
