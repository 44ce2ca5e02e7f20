// SPI slave test wrapper: the SCLK shift register and the system-side port wired as
// in the top level, the port behind its reset synchronizer; the arbiter's grant
// (a valid frame not granted is refused) and the register read data come from the testbench.
module tb_spi (
    input  wire        clk_i,
    input  wire        rst_ni,
    input  wire        spi_sclk_i,
    input  wire        spi_cs_ni,
    input  wire        spi_mosi_i,
    input  wire        ha_spi_grant_i,
    input  wire [31:0] dr_rdata_i,
    output wire        sys_rst_no,
    output wire        spi_miso_o,
    output wire        spi_miso_oe_o,
    output wire        spi_frame_rst_no,
    output wire [39:0] ss_frame_o,
    output wire [ 5:0] ss_count_o,
    output wire [39:0] sp_rsp_o,
    output wire        sp_req_o,
    output wire        sp_write_o,
    output wire [ 4:0] sp_addr_o,
    output wire [31:0] sp_wdata_o,
    output wire        sp_frame_active_o,
    output wire        sp_frame_err_o
);

  iw_rst_sync u_sys_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (sys_rst_no)
  );

  iw_spi_shift u_spi_shift (
      .spi_sclk_i      (spi_sclk_i),
      .spi_cs_ni       (spi_cs_ni),
      .spi_mosi_i      (spi_mosi_i),
      .spi_frame_rst_ni(spi_frame_rst_no),
      .sp_rsp_i        (sp_rsp_o),
      .spi_miso_o      (spi_miso_o),
      .spi_miso_oe_o   (spi_miso_oe_o),
      .ss_frame_o      (ss_frame_o),
      .ss_count_o      (ss_count_o)
  );

  iw_spi_port u_spi_port (
      .clk_i            (clk_i),
      .rst_ni           (sys_rst_no),
      .test_mode_i      (1'b0),
      .spi_cs_ni        (spi_cs_ni),
      .ss_frame_i       (ss_frame_o),
      .ss_count_i       (ss_count_o),
      .ha_spi_grant_i   (ha_spi_grant_i),
      .dr_rdata_i       (dr_rdata_i),
      .spi_frame_rst_no (spi_frame_rst_no),
      .sp_rsp_o         (sp_rsp_o),
      .sp_req_o         (sp_req_o),
      .sp_write_o       (sp_write_o),
      .sp_addr_o        (sp_addr_o),
      .sp_wdata_o       (sp_wdata_o),
      .sp_frame_active_o(sp_frame_active_o),
      .sp_frame_err_o   (sp_frame_err_o)
  );

endmodule
