// imp-watch SPI port, system side: synchronizes CS_n, commits the frame held in the
// SCLK flops on the edge after the CS_n rise is seen, writes the response for the
// next frame and then clears the SCLK frame state with a frame reset that is released
// only while CS_n is seen high.
module iw_spi_port (
    input  wire        clk_i,
    input  wire        rst_ni,
    input  wire        test_mode_i,
    input  wire        spi_cs_ni,
    input  wire [39:0] ss_frame_i,
    input  wire [ 5:0] ss_count_i,
    input  wire        ha_spi_grant_i,
    input  wire [31:0] dr_rdata_i,
    output wire        spi_frame_rst_no,
    output wire [39:0] sp_rsp_o,
    output wire        sp_req_o,
    output wire        sp_write_o,
    output wire [ 4:0] sp_addr_o,
    output wire [31:0] sp_wdata_o,
    output wire        sp_frame_active_o,
    output wire        sp_frame_err_o
);
  `include "imp_watch_defs.vh"

  localparam [IW_SPI_COUNT_W-1:0] SP_COUNT_FULL = IW_SPI_FRAME_W[IW_SPI_COUNT_W-1:0];

  // CS_n resets high: no frame is seen until CS_n has been synchronized low.
  wire                      sp_cs_sync;
  reg                       sp_cs_prev_q;
  reg                       sp_commit_q;
  reg                       sp_frame_rst_q;
  // The synchronizer shows its reset value, not a sample of CS_n, for two clocks after
  // system reset; the frame reset waits for a real sample of CS_n high.
  reg  [               1:0] sp_cs_settle_q;
  reg  [IW_SPI_FRAME_W-1:0] sp_rsp_q;
  // The SCLK frame state is read only on the commit clock, while CS_n is high and it
  // cannot change.
  wire                      sp_commit;
  wire                      sp_valid;

  iw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_cs_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sync_d_i(spi_cs_ni),
      .sync_q_o(sp_cs_sync)
  );

  assign sp_commit = sp_cs_sync & !sp_cs_prev_q;
  assign sp_valid  = (ss_count_i == SP_COUNT_FULL) && !ss_frame_i[IW_SPI_LEAD_HI_BIT] &&
      !ss_frame_i[IW_SPI_LEAD_LO_BIT];

  // The frame reset is asserted through system reset and on the clock after a commit.
  // It is released only on a clock that sees CS_n high, so that SCLK idles low (mode 0)
  // and no SCLK edge meets the release: one clock after a commit when CS_n stays high
  // for the minimum time, and after system reset once CS_n is first sampled high, so
  // that a frame in progress at the release is held clear and then dropped.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp_cs_settle_q <= 2'b00;
      sp_frame_rst_q <= 1'b0;
    end else begin
      sp_cs_settle_q <= {sp_cs_settle_q[0], 1'b1};
      if (sp_commit_q) begin
        sp_frame_rst_q <= 1'b0;
      end else if (sp_cs_sync && sp_cs_settle_q[1]) begin
        sp_frame_rst_q <= 1'b1;
      end
    end
  end

  // The response is written only on a commit clock, while CS_n is high, so it is
  // static for the whole next frame as the MISO mux requires. The arbiter answers a
  // valid frame on this clock with a grant or a refusal, so a valid frame that is
  // not granted was refused: DONE with the address and read data, or else BUSY.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp_cs_prev_q <= 1'b1;
      sp_commit_q  <= 1'b0;
      sp_rsp_q     <= {IW_SPI_FRAME_W{1'b0}};
    end else begin
      sp_cs_prev_q <= sp_cs_sync;
      sp_commit_q  <= sp_commit;
      if (sp_commit) begin
        sp_rsp_q <= {IW_SPI_FRAME_W{1'b0}};
        if (!sp_valid) begin
          sp_rsp_q[IW_SPI_RSP_ERROR_BIT] <= 1'b1;
        end else if (ha_spi_grant_i) begin
          sp_rsp_q[IW_SPI_RSP_DONE_BIT]            <= 1'b1;
          sp_rsp_q[IW_REC_ADDR_LSB+:IW_REC_ADDR_W] <= ss_frame_i[IW_REC_ADDR_LSB+:IW_REC_ADDR_W];
          if (!ss_frame_i[IW_REC_WRITE_BIT]) begin
            sp_rsp_q[IW_REC_DATA_W-1:0] <= dr_rdata_i;
          end
        end else begin
          sp_rsp_q[IW_SPI_RSP_BUSY_BIT] <= 1'b1;
        end
      end
    end
  end

  iw_rst_mux u_frame_rst_mux (
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
      .rst_func_ni(sp_frame_rst_q),
      .rst_no     (spi_frame_rst_no)
  );

  assign sp_rsp_o          = sp_rsp_q;
  assign sp_req_o          = sp_commit & sp_valid;
  assign sp_write_o        = ss_frame_i[IW_REC_WRITE_BIT];
  assign sp_addr_o         = ss_frame_i[IW_REC_ADDR_LSB+:IW_REC_ADDR_W];
  assign sp_wdata_o        = ss_frame_i[IW_REC_DATA_W-1:0];
  assign sp_frame_active_o = !sp_cs_sync;
  assign sp_frame_err_o    = sp_commit & !sp_valid;

endmodule
