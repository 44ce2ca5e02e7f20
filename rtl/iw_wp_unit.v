// imp-watch watchpoint: address, data and control value/mask registers, address mode,
// action, pass counter and chain latch, and the single compare stage that matches the
// sampled bus cycle against them and decides the fire.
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
    // Halt state: the halted flop, and "halted rises on this edge"
    input  wire              hc_halted_i,
    input  wire              hc_halt_rise_i,
    // Coupling: match and chain latch of watchpoint n+1, fire of watchpoint n-1
    input  wire              wp_range_i,
    input  wire              wp_chain_i,
    input  wire              wp_dep_fire_i,
    output reg  [      31:0] wp_rdata_o,
    output wire              wp_hit_s1_o,
    output wire              wp_fire_s1_o,
    output wire              wp_chain_o,
    output wire [       1:0] wp_action_o
);
  `include "imp_watch_defs.vh"

  reg  [        ADDR_W-1:0] wp_addr_value_q;
  reg  [        ADDR_W-1:0] wp_addr_mask_q;
  reg  [        DATA_W-1:0] wp_data_value_q;
  reg  [        DATA_W-1:0] wp_data_mask_q;
  reg                       wp_enable_q;
  reg  [  IW_WPC_CMP_W-1:0] wp_ctrl_value_q;
  reg  [  IW_WPC_CMP_W-1:0] wp_ctrl_mask_q;
  reg  [IW_ADDR_MODE_W-1:0] wp_addr_mode_q;
  reg  [   IW_ACTION_W-1:0] wp_action_q;
  reg  [     IW_PASS_W-1:0] wp_pass_q;
  reg                       wp_pass_zero_q;
  reg                       wp_chain_q;

  wire                      wp_ctrl_wr = dr_wp_wr_en_i && dr_wp_sel_i == IW_WPR_CTRL_VALUE;
  wire                      wp_pass_wr = dr_wp_wr_en_i && dr_wp_sel_i == IW_WPR_PASS;

  // Each register is loaded whole on one edge, so a compare sees it wholly old or wholly
  // new; the control value's fields (ENABLE, ADDR_MODE, ACTION, compared bits) together.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_addr_value_q <= {ADDR_W{1'b0}};
      wp_addr_mask_q  <= {ADDR_W{1'b0}};
      wp_data_value_q <= {DATA_W{1'b0}};
      wp_data_mask_q  <= {DATA_W{1'b0}};
      wp_enable_q     <= 1'b0;
      wp_ctrl_value_q <= {IW_WPC_CMP_W{1'b0}};
      wp_ctrl_mask_q  <= {IW_WPC_CMP_W{1'b0}};
      wp_addr_mode_q  <= IW_ADDR_MODE_EQ;
      wp_action_q     <= IW_ACTION_HALT;
    end else if (dr_wp_wr_en_i) begin
      case (dr_wp_sel_i)
        IW_WPR_ADDR_VALUE: wp_addr_value_q <= dr_wp_wdata_i[ADDR_W-1:0];
        IW_WPR_ADDR_MASK:  wp_addr_mask_q <= dr_wp_wdata_i[ADDR_W-1:0];
        IW_WPR_DATA_VALUE: wp_data_value_q <= dr_wp_wdata_i[DATA_W-1:0];
        IW_WPR_DATA_MASK:  wp_data_mask_q <= dr_wp_wdata_i[DATA_W-1:0];
        IW_WPR_CTRL_VALUE: begin
          wp_enable_q     <= dr_wp_wdata_i[IW_WPC_ENABLE];
          wp_ctrl_value_q <= dr_wp_wdata_i[IW_WPC_CMP_W-1:0];
          wp_addr_mode_q  <= dr_wp_wdata_i[IW_WPC_ADDR_MODE_LSB+:IW_ADDR_MODE_W];
          wp_action_q     <= dr_wp_wdata_i[IW_WPC_ACTION_LSB+:IW_ACTION_W];
        end
        IW_WPR_CTRL_MASK:  wp_ctrl_mask_q <= dr_wp_wdata_i[IW_WPC_CMP_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Read of the selected register, zero-extended; index 7 reads 0 here (the register
  // file answers those addresses itself).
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
      IW_WPR_PASS:       wp_rdata_o[IW_PASS_W-1:0] = wp_pass_q;
      default: begin
      end
    endcase
    // The 2.0 fields of the control value, above ENABLE.
    if (dr_wp_sel_i == IW_WPR_CTRL_VALUE) begin
      wp_rdata_o[IW_WPC_ADDR_MODE_LSB+:IW_ADDR_MODE_W] = wp_addr_mode_q;
      wp_rdata_o[IW_WPC_ACTION_LSB+:IW_ACTION_W]       = wp_action_q;
    end
  end

  // Address term. Mode 11 is the complement of the value/mask rule and mode 01 that of
  // mode 10, so one equality and one unsigned magnitude compare serve all four.
  wire [ADDR_W-1:0] wp_addr_masked = bs_addr_s1_i & ~wp_addr_mask_q;
  wire [ADDR_W-1:0] wp_value_masked = wp_addr_value_q & ~wp_addr_mask_q;
  wire              wp_addr_eq = &(~(bs_addr_s1_i ^ wp_addr_value_q) | wp_addr_mask_q);
  wire              wp_addr_lt = wp_addr_masked < wp_value_masked;
  reg               wp_addr_term;

  always @(*) begin
    case (wp_addr_mode_q)
      IW_ADDR_MODE_GE: wp_addr_term = ~wp_addr_lt;
      IW_ADDR_MODE_LT: wp_addr_term = wp_addr_lt;
      IW_ADDR_MODE_NE: wp_addr_term = ~wp_addr_eq;
      default:         wp_addr_term = wp_addr_eq;
    endcase
  end

  // A bit matches when it equals the value bit or its mask bit is 1. RANGE is the
  // neighbour's match of this cycle and arrives last, so its term is kept apart as a
  // select of two precomputed bits.
  localparam integer WP_CTRL_LOCAL_W = IW_WPC_RANGE;

  wire [DATA_W-1:0] wp_data_match = ~(bs_data_s1_i ^ wp_data_value_q) | wp_data_mask_q;
  wire [WP_CTRL_LOCAL_W-1:0] wp_ctrl_sample = {
    wp_chain_i, bs_extern_s1_i, bs_ctrl_s1_i[IW_WPC_EXTERN-1:0]
  };
  wire [WP_CTRL_LOCAL_W-1:0] wp_ctrl_match =
      ~(wp_ctrl_sample ^ wp_ctrl_value_q[WP_CTRL_LOCAL_W-1:0]) |
      wp_ctrl_mask_q[WP_CTRL_LOCAL_W-1:0];
  wire wp_range_if_1 = wp_ctrl_value_q[IW_WPC_RANGE] | wp_ctrl_mask_q[IW_WPC_RANGE];
  wire wp_range_if_0 = ~wp_ctrl_value_q[IW_WPC_RANGE] | wp_ctrl_mask_q[IW_WPC_RANGE];
  wire wp_range_term = wp_range_i ? wp_range_if_1 : wp_range_if_0;

  // The whole match is one AND tree over the qualifiers and every term, so that it, the
  // neighbour's RANGE and the halt next-state logic after them fit one system clock.
  wire wp_local_match = &{
    wp_enable_q, ~dr_disable_i, bs_valid_s1_i, wp_addr_term, wp_data_match, wp_ctrl_match
  };

  assign wp_hit_s1_o  = wp_local_match & wp_range_term;
  // Only the registered ZERO flag enters the fire, never the counter's arithmetic.
  assign wp_fire_s1_o = wp_hit_s1_o & ~hc_halted_i & wp_pass_zero_q;

  // Pass counter: a counted match (match while not halted) with a count left steps it
  // down; a write wins over the step. Count and ZERO change on the same edges.
  wire                 wp_count_step = wp_hit_s1_o & ~hc_halted_i & ~wp_pass_zero_q;
  wire [IW_PASS_W-1:0] wp_pass_less = wp_pass_q - {{(IW_PASS_W - 1) {1'b0}}, 1'b1};
  wire                 wp_pass_is_one = wp_pass_q == {{(IW_PASS_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_pass_q      <= {IW_PASS_W{1'b0}};
      wp_pass_zero_q <= 1'b1;
    end else if (wp_pass_wr) begin
      wp_pass_q      <= dr_wp_wdata_i[IW_PASS_W-1:0];
      wp_pass_zero_q <= dr_wp_wdata_i[IW_PASS_W-1:0] == {IW_PASS_W{1'b0}};
    end else if (wp_count_step) begin
      wp_pass_q      <= wp_pass_less;
      wp_pass_zero_q <= wp_pass_is_one;
    end
  end

  // Chain latch, the CHAIN input of watchpoint n-1: a control write or a halt start
  // clears it over a set, a set wins over the dependent's fire.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_chain_q <= 1'b0;
    end else if (wp_ctrl_wr || hc_halt_rise_i) begin
      wp_chain_q <= 1'b0;
    end else if (wp_fire_s1_o) begin
      wp_chain_q <= 1'b1;
    end else if (wp_dep_fire_i) begin
      wp_chain_q <= 1'b0;
    end
  end

  assign wp_chain_o  = wp_chain_q;
  assign wp_action_o = wp_action_q;

endmodule
