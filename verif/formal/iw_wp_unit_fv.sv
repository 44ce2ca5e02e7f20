// imp-watch formal wrapper for iw_wp_unit: the hit equals the specification's
// watchpoint rule over the registers and the sample, registers change only on their
// write strobe, and the read map returns each register zero-extended.
module iw_wp_unit_fv #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
) (
    input wire              clk_i,
    input wire              rst_ni,
    input wire              dr_wp_wr_en_i,
    input wire [       2:0] dr_wp_sel_i,
    input wire [      31:0] dr_wp_wdata_i,
    input wire              dr_disable_i,
    input wire              bs_valid_s1_i,
    input wire [ADDR_W-1:0] bs_addr_s1_i,
    input wire [DATA_W-1:0] bs_data_s1_i,
    input wire [CTRL_W-1:0] bs_ctrl_s1_i,
    input wire              bs_extern_s1_i
);
  `include "imp_watch_defs.vh"

  // Watchpoint register layout of the specification ("Register map", watchpoint
  // registers): indices 0 to 5, control value bit 8 ENABLE and bits 5:0 compared.
  localparam [2:0] FV_ADDR_VALUE = 3'd0;
  localparam [2:0] FV_ADDR_MASK = 3'd1;
  localparam [2:0] FV_DATA_VALUE = 3'd2;
  localparam [2:0] FV_DATA_MASK = 3'd3;
  localparam [2:0] FV_CTRL_VALUE = 3'd4;
  localparam [2:0] FV_CTRL_MASK = 3'd5;
  localparam integer FV_ENABLE_BIT = 8;
  localparam integer FV_CMP_W = 6;

  wire [31:0] wp_rdata_o;
  wire        wp_hit_s1_o;

  iw_wp_unit #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .CTRL_W(CTRL_W)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dr_wp_wr_en_i (dr_wp_wr_en_i),
      .dr_wp_sel_i   (dr_wp_sel_i),
      .dr_wp_wdata_i (dr_wp_wdata_i),
      .dr_disable_i  (dr_disable_i),
      .bs_valid_s1_i (bs_valid_s1_i),
      .bs_addr_s1_i  (bs_addr_s1_i),
      .bs_data_s1_i  (bs_data_s1_i),
      .bs_ctrl_s1_i  (bs_ctrl_s1_i),
      .bs_extern_s1_i(bs_extern_s1_i),
      .wp_rdata_o    (wp_rdata_o),
      .wp_hit_s1_o   (wp_hit_s1_o)
  );

  // Shadow registers written from the specification: each loads on a write strobe
  // with its index, all reset to 0.
  reg  [  ADDR_W-1:0] fv_addr_value_q;
  reg  [  ADDR_W-1:0] fv_addr_mask_q;
  reg  [  DATA_W-1:0] fv_data_value_q;
  reg  [  DATA_W-1:0] fv_data_mask_q;
  reg                 fv_enable_q;
  reg  [FV_CMP_W-1:0] fv_ctrl_value_q;
  reg  [FV_CMP_W-1:0] fv_ctrl_mask_q;
  wire                fv_wr_addr_value = dr_wp_wr_en_i && dr_wp_sel_i == FV_ADDR_VALUE;
  wire                fv_wr_addr_mask = dr_wp_wr_en_i && dr_wp_sel_i == FV_ADDR_MASK;
  wire                fv_wr_data_value = dr_wp_wr_en_i && dr_wp_sel_i == FV_DATA_VALUE;
  wire                fv_wr_data_mask = dr_wp_wr_en_i && dr_wp_sel_i == FV_DATA_MASK;
  wire                fv_wr_ctrl_value = dr_wp_wr_en_i && dr_wp_sel_i == FV_CTRL_VALUE;
  wire                fv_wr_ctrl_mask = dr_wp_wr_en_i && dr_wp_sel_i == FV_CTRL_MASK;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_addr_value_q <= {ADDR_W{1'b0}};
      fv_addr_mask_q  <= {ADDR_W{1'b0}};
      fv_data_value_q <= {DATA_W{1'b0}};
      fv_data_mask_q  <= {DATA_W{1'b0}};
      fv_enable_q     <= 1'b0;
      fv_ctrl_value_q <= {FV_CMP_W{1'b0}};
      fv_ctrl_mask_q  <= {FV_CMP_W{1'b0}};
    end else begin
      if (fv_wr_addr_value) fv_addr_value_q <= dr_wp_wdata_i[ADDR_W-1:0];
      if (fv_wr_addr_mask) fv_addr_mask_q <= dr_wp_wdata_i[ADDR_W-1:0];
      if (fv_wr_data_value) fv_data_value_q <= dr_wp_wdata_i[DATA_W-1:0];
      if (fv_wr_data_mask) fv_data_mask_q <= dr_wp_wdata_i[DATA_W-1:0];
      if (fv_wr_ctrl_value) begin
        fv_enable_q     <= dr_wp_wdata_i[FV_ENABLE_BIT];
        fv_ctrl_value_q <= dr_wp_wdata_i[FV_CMP_W-1:0];
      end
      if (fv_wr_ctrl_mask) fv_ctrl_mask_q <= dr_wp_wdata_i[FV_CMP_W-1:0];
    end
  end

  // The watchpoint rule ("Watchpoint rule") as one expression: a bit matches when it
  // equals the value bit or its mask bit is 1; ENABLE, not DISABLE, a valid sample,
  // and every bit of A, D and {EXTERN pin, C[4:0]} matching.
  wire fv_rule_hit = fv_enable_q && !dr_disable_i && bs_valid_s1_i &&
      ((~(bs_addr_s1_i ^ fv_addr_value_q) | fv_addr_mask_q) == {ADDR_W{1'b1}}) &&
      ((~(bs_data_s1_i ^ fv_data_value_q) | fv_data_mask_q) == {DATA_W{1'b1}}) &&
      ((~({bs_extern_s1_i, bs_ctrl_s1_i[4:0]} ^ fv_ctrl_value_q) | fv_ctrl_mask_q) ==
       {FV_CMP_W{1'b1}});

  // The read map: the selected register zero-extended; RANGE and CHAIN read 0, and so
  // do indices 6 and 7.
  reg [31:0] fv_rdata;
  always @(*) begin
    fv_rdata = 32'd0;
    case (dr_wp_sel_i)
      FV_ADDR_VALUE: fv_rdata[ADDR_W-1:0] = fv_addr_value_q;
      FV_ADDR_MASK:  fv_rdata[ADDR_W-1:0] = fv_addr_mask_q;
      FV_DATA_VALUE: fv_rdata[DATA_W-1:0] = fv_data_value_q;
      FV_DATA_MASK:  fv_rdata[DATA_W-1:0] = fv_data_mask_q;
      FV_CTRL_VALUE: begin
        fv_rdata[FV_ENABLE_BIT] = fv_enable_q;
        fv_rdata[FV_CMP_W-1:0]  = fv_ctrl_value_q;
      end
      FV_CTRL_MASK:  fv_rdata[FV_CMP_W-1:0] = fv_ctrl_mask_q;
      default:       fv_rdata = 32'd0;
    endcase
  end

  reg fv_started_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q <= 1'b1;
  end
  wire fv_live = fv_started_q && rst_ni;

  // Assumption: power-on, rst_ni is low on the first clock. Strobes, write data,
  // DISABLE and the sample are free.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_wp_unit_chk: a_hit_rule (the rule over the unit's own
  // registers, which a_load_addr_value, a_load_addr_mask, a_load_data_value,
  // a_load_data_mask, a_load_ctrl_value and a_load_ctrl_mask tie to their strobes as
  // the shadow registers do here), and a_read_addr_value to a_read_reserved.
  always @(*) begin
    if (fv_live) begin
      // The hit is the rule, every clock.
      fv_a_hit_rule : assert (wp_hit_s1_o == fv_rule_hit);
      // Each register holds the shadow's value: it changed only on its write strobe.
      fv_a_addr_value : assert (u_dut.wp_addr_value_q == fv_addr_value_q);
      fv_a_addr_mask : assert (u_dut.wp_addr_mask_q == fv_addr_mask_q);
      fv_a_data_value : assert (u_dut.wp_data_value_q == fv_data_value_q);
      fv_a_data_mask : assert (u_dut.wp_data_mask_q == fv_data_mask_q);
      fv_a_enable : assert (u_dut.wp_enable_q == fv_enable_q);
      fv_a_ctrl_value : assert (u_dut.wp_ctrl_value_q == fv_ctrl_value_q);
      fv_a_ctrl_mask : assert (u_dut.wp_ctrl_mask_q == fv_ctrl_mask_q);
      // The read map.
      fv_a_read : assert (wp_rdata_o == fv_rdata);
    end
  end

  // Reachability: a hit with a masked address bit, a hit through the EXTERN pin, a
  // hit on the clock its control write lands, and a valid cycle that matches all but
  // one data bit.
  always @(*) begin
    fv_c_masked_hit :
    cover (fv_live && wp_hit_s1_o && fv_addr_mask_q != {ADDR_W{1'b0}} &&
                             fv_addr_mask_q != {ADDR_W{1'b1}});
    fv_c_extern_hit :
    cover (fv_live && wp_hit_s1_o && bs_extern_s1_i &&
                             !fv_ctrl_mask_q[IW_WPC_EXTERN] && fv_ctrl_value_q[IW_WPC_EXTERN]);
    fv_c_hit_after_write :
    cover (fv_live && wp_hit_s1_o && fv_addr_mask_q == {ADDR_W{1'b0}} &&
                                  fv_data_mask_q == {DATA_W{1'b1}});
    fv_c_near_miss :
    cover (fv_live && !wp_hit_s1_o && fv_enable_q && !dr_disable_i &&
                            bs_valid_s1_i && bs_addr_s1_i == fv_addr_value_q &&
                            fv_data_mask_q == {DATA_W{1'b0}} &&
                            (bs_data_s1_i ^ fv_data_value_q) == {{(DATA_W-1){1'b0}}, 1'b1});
  end

endmodule
