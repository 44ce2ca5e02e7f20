// imp-watch watchpoint: address, data and control value/mask registers and the single
// compare stage that matches the sampled bus cycle against them.
module iw_wp_unit #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
) (
    input  wire              clk_i,
    input  wire              rst_ni,
    // Register write and read select, from the register file
    input  wire              dr_wp_wr_en_i,
    input  wire [       2:0] dr_wp_sel_i,
    input  wire [      31:0] dr_wp_wdata_i,
    input  wire              dr_disable_i,
    // Sampled bus cycle
    input  wire              bs_valid_s1_i,
    input  wire [ADDR_W-1:0] bs_addr_s1_i,
    input  wire [DATA_W-1:0] bs_data_s1_i,
    input  wire [CTRL_W-1:0] bs_ctrl_s1_i,
    input  wire              bs_extern_s1_i,
    output reg  [      31:0] wp_rdata_o,
    output wire              wp_hit_s1_o
);
  `include "imp_watch_defs.vh"

  // Compared bits: address, data, then {EXTERN pin, C[4:0]} against control bits 5:0.
  localparam integer WP_CMP_W = ADDR_W + DATA_W + IW_WPC_CMP_W;

  reg  [      ADDR_W-1:0] wp_addr_value_q;
  reg  [      ADDR_W-1:0] wp_addr_mask_q;
  reg  [      DATA_W-1:0] wp_data_value_q;
  reg  [      DATA_W-1:0] wp_data_mask_q;
  reg                     wp_enable_q;
  reg  [IW_WPC_CMP_W-1:0] wp_ctrl_value_q;
  reg  [IW_WPC_CMP_W-1:0] wp_ctrl_mask_q;

  wire [    WP_CMP_W-1:0] wp_cmp_sample;
  wire [    WP_CMP_W-1:0] wp_cmp_value;
  wire [    WP_CMP_W-1:0] wp_cmp_mask;
  wire [    WP_CMP_W-1:0] wp_bit_match;

  // Each register is loaded whole on one edge, so a compare sees it wholly old or wholly
  // new. RANGE and CHAIN are not implemented and have no storage.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_addr_value_q <= {ADDR_W{1'b0}};
      wp_addr_mask_q  <= {ADDR_W{1'b0}};
      wp_data_value_q <= {DATA_W{1'b0}};
      wp_data_mask_q  <= {DATA_W{1'b0}};
      wp_enable_q     <= 1'b0;
      wp_ctrl_value_q <= {IW_WPC_CMP_W{1'b0}};
      wp_ctrl_mask_q  <= {IW_WPC_CMP_W{1'b0}};
    end else if (dr_wp_wr_en_i) begin
      case (dr_wp_sel_i)
        IW_WPR_ADDR_VALUE: wp_addr_value_q <= dr_wp_wdata_i[ADDR_W-1:0];
        IW_WPR_ADDR_MASK:  wp_addr_mask_q <= dr_wp_wdata_i[ADDR_W-1:0];
        IW_WPR_DATA_VALUE: wp_data_value_q <= dr_wp_wdata_i[DATA_W-1:0];
        IW_WPR_DATA_MASK:  wp_data_mask_q <= dr_wp_wdata_i[DATA_W-1:0];
        IW_WPR_CTRL_VALUE: begin
          wp_enable_q     <= dr_wp_wdata_i[IW_WPC_ENABLE];
          wp_ctrl_value_q <= dr_wp_wdata_i[IW_WPC_CMP_W-1:0];
        end
        IW_WPR_CTRL_MASK:  wp_ctrl_mask_q <= dr_wp_wdata_i[IW_WPC_CMP_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Read of the selected register, zero-extended; reserved indices read 0.
  always @(*) begin
    wp_rdata_o = 32'd0;
    case (dr_wp_sel_i)
      IW_WPR_ADDR_VALUE: wp_rdata_o[ADDR_W-1:0] = wp_addr_value_q;
      IW_WPR_ADDR_MASK:  wp_rdata_o[ADDR_W-1:0] = wp_addr_mask_q;
      IW_WPR_DATA_VALUE: wp_rdata_o[DATA_W-1:0] = wp_data_value_q;
      IW_WPR_DATA_MASK:  wp_rdata_o[DATA_W-1:0] = wp_data_mask_q;
      IW_WPR_CTRL_VALUE: begin
        wp_rdata_o[IW_WPC_ENABLE]    = wp_enable_q;
        wp_rdata_o[IW_WPC_CMP_W-1:0] = wp_ctrl_value_q;
      end
      IW_WPR_CTRL_MASK:  wp_rdata_o[IW_WPC_CMP_W-1:0] = wp_ctrl_mask_q;
      default: begin
      end
    endcase
  end

  // A bit matches when it equals the value bit or its mask bit is 1.
  assign wp_cmp_sample = {
    bs_extern_s1_i, bs_ctrl_s1_i[IW_WPC_EXTERN-1:0], bs_data_s1_i, bs_addr_s1_i
  };
  assign wp_cmp_value = {wp_ctrl_value_q, wp_data_value_q, wp_addr_value_q};
  assign wp_cmp_mask = {wp_ctrl_mask_q, wp_data_mask_q, wp_addr_mask_q};
  assign wp_bit_match = ~(wp_cmp_sample ^ wp_cmp_value) | wp_cmp_mask;

  // The whole hit is one AND tree over the qualifiers and every bit match, so that it
  // and the halt next-state logic after it fit one system clock.
  assign wp_hit_s1_o = &{wp_enable_q, ~dr_disable_i, bs_valid_s1_i, wp_bit_match};

endmodule
