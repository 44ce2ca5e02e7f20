// imp-watch host arbiter: merges the JTAG and SPI accesses into one register access per
// clock. A JTAG access always proceeds; an SPI frame that overlapped the JTAG access
// window, or whose commit falls in it, is refused.
module iw_host_arb (
    input  wire        clk_i,
    input  wire        rst_ni,
    // JTAG access and access window, system domain
    input  wire        js_acc_valid_i,
    input  wire        js_acc_write_i,
    input  wire [ 4:0] js_acc_addr_i,
    input  wire [31:0] js_acc_wdata_i,
    input  wire        js_active_i,
    // SPI commit and frame state, system domain
    input  wire        sp_req_i,
    input  wire        sp_write_i,
    input  wire [ 4:0] sp_addr_i,
    input  wire [31:0] sp_wdata_i,
    input  wire        sp_frame_active_i,
    // Arbitrated access to the register file
    output reg         ha_acc_valid_o,
    output reg         ha_acc_write_o,
    output reg  [ 4:0] ha_acc_addr_o,
    output reg  [31:0] ha_acc_wdata_o,
    output reg         ha_spi_grant_o,
    output reg         ha_spi_refuse_o
);
  `include "imp_watch_defs.vh"

  // Overlap memory: the JTAG window was seen on some clock of the last CS_n-low
  // period. It restarts when a frame starts and is held after the frame ends until
  // the commit consumes it, however many clocks the commit takes to follow.
  reg ha_frame_active_q;
  reg ha_overlap_q;
  reg ha_overlap_d;

  always @(*) begin
    ha_overlap_d = ha_overlap_q;
    if (sp_frame_active_i && !ha_frame_active_q) begin
      ha_overlap_d = js_active_i;
    end else if (sp_frame_active_i) begin
      ha_overlap_d = ha_overlap_q | js_active_i;
    end else if (sp_req_i) begin
      ha_overlap_d = 1'b0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ha_frame_active_q <= 1'b0;
      ha_overlap_q      <= 1'b0;
    end else begin
      ha_frame_active_q <= sp_frame_active_i;
      ha_overlap_q      <= ha_overlap_d;
    end
  end

  // A committed SPI frame is answered on its commit clock: refused when the frame
  // overlapped the window or the window (or a JTAG access) is present now.
  always @(*) begin
    ha_spi_refuse_o = 1'b0;
    ha_spi_grant_o  = 1'b0;
    if (sp_req_i) begin
      if (ha_overlap_q || js_active_i || js_acc_valid_i) begin
        ha_spi_refuse_o = 1'b1;
      end else begin
        ha_spi_grant_o = 1'b1;
      end
    end
  end

  always @(*) begin
    ha_acc_valid_o = 1'b0;
    ha_acc_write_o = 1'b0;
    ha_acc_addr_o  = {IW_ADDR_W{1'b0}};
    ha_acc_wdata_o = {IW_REC_DATA_W{1'b0}};
    if (js_acc_valid_i) begin
      ha_acc_valid_o = 1'b1;
      ha_acc_write_o = js_acc_write_i;
      ha_acc_addr_o  = js_acc_addr_i;
      ha_acc_wdata_o = js_acc_wdata_i;
    end else if (ha_spi_grant_o) begin
      ha_acc_valid_o = 1'b1;
      ha_acc_write_o = sp_write_i;
      ha_acc_addr_o  = sp_addr_i;
      ha_acc_wdata_o = sp_wdata_i;
    end
  end

endmodule
