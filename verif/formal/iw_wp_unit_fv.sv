// imp-watch formal wrapper for iw_wp_unit (release 2.0): a shadow model of the registers,
// the pass counter and the chain latch, written from the specification's register map and
// watchpoint rule, against the unit's match, fire, chain, action and read outputs.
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
    input wire              bs_extern_s1_i,
    input wire              hc_halted_i,
    input wire              hc_halt_rise_i,
    input wire              wp_range_i,
    input wire              wp_chain_i,
    input wire              wp_dep_fire_i
);
  `include "imp_watch_defs.vh"

  wire [31:0] wp_rdata_o;
  wire        wp_hit_s1_o;
  wire        wp_fire_s1_o;
  wire        wp_chain_o;
  wire [ 1:0] wp_action_o;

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
      .hc_halted_i   (hc_halted_i),
      .hc_halt_rise_i(hc_halt_rise_i),
      .wp_range_i    (wp_range_i),
      .wp_chain_i    (wp_chain_i),
      .wp_dep_fire_i (wp_dep_fire_i),
      .wp_rdata_o    (wp_rdata_o),
      .wp_hit_s1_o   (wp_hit_s1_o),
      .wp_fire_s1_o  (wp_fire_s1_o),
      .wp_chain_o    (wp_chain_o),
      .wp_action_o   (wp_action_o)
  );

  // Shadow registers, reset 0 like the unit's ("Register map": all reset 0), loaded only
  // by a write strobe of their own index; index 7 is no watchpoint register.
  reg [ADDR_W-1:0] fv_addr_value_q;
  reg [ADDR_W-1:0] fv_addr_mask_q;
  reg [DATA_W-1:0] fv_data_value_q;
  reg [DATA_W-1:0] fv_data_mask_q;
  reg [12:0] fv_ctrl_value_q;
  reg [7:0] fv_ctrl_mask_q;
  reg [15:0] fv_count_q;
  reg fv_chain_q;

  wire fv_wr_addr_value = dr_wp_wr_en_i && dr_wp_sel_i == 3'd0;
  wire fv_wr_addr_mask = dr_wp_wr_en_i && dr_wp_sel_i == 3'd1;
  wire fv_wr_data_value = dr_wp_wr_en_i && dr_wp_sel_i == 3'd2;
  wire fv_wr_data_mask = dr_wp_wr_en_i && dr_wp_sel_i == 3'd3;
  wire fv_wr_ctrl_value = dr_wp_wr_en_i && dr_wp_sel_i == 3'd4;
  wire fv_wr_ctrl_mask = dr_wp_wr_en_i && dr_wp_sel_i == 3'd5;
  wire fv_wr_pass = dr_wp_wr_en_i && dr_wp_sel_i == 3'd6;

  // Control value fields by the specification's table: 7:0 compared bits, 8 ENABLE,
  // 10:9 ADDR_MODE, 12:11 ACTION.
  wire fv_enable = fv_ctrl_value_q[8];
  wire [1:0] fv_addr_mode = fv_ctrl_value_q[10:9];
  wire [1:0] fv_action = fv_ctrl_value_q[12:11];

  // "Watchpoint rule": a bit matches when it equals the value bit or its mask bit is 1.
  // The address term by ADDR_MODE, with masked bits cleared on both sides, unsigned.
  wire [ADDR_W-1:0] fv_masked_addr = bs_addr_s1_i & ~fv_addr_mask_q;
  wire [ADDR_W-1:0] fv_masked_value = fv_addr_value_q & ~fv_addr_mask_q;
  wire fv_addr_bits_match = &(~(bs_addr_s1_i ^ fv_addr_value_q) | fv_addr_mask_q);
  wire fv_addr_term = (fv_addr_mode == 2'b00) ? fv_addr_bits_match :
      (fv_addr_mode == 2'b01) ? (fv_masked_addr >= fv_masked_value) :
      (fv_addr_mode == 2'b10) ? (fv_masked_addr < fv_masked_value) :
      (fv_masked_addr != fv_masked_value);
  wire fv_data_term = &(~(bs_data_s1_i ^ fv_data_value_q) | fv_data_mask_q);
  wire [7:0] fv_ctrl_sample = {wp_range_i, wp_chain_i, bs_extern_s1_i, bs_ctrl_s1_i[4:0]};
  wire fv_ctrl_term = &(~(fv_ctrl_sample ^ fv_ctrl_value_q[7:0]) | fv_ctrl_mask_q);
  wire fv_match = fv_enable && !dr_disable_i && bs_valid_s1_i && fv_addr_term &&
      fv_data_term && fv_ctrl_term;

  // "Pass counter and fire": a counted match is a match while not halted; the fire sees
  // the count at zero.
  wire fv_counted = fv_match && !hc_halted_i;
  wire fv_fire = fv_counted && fv_count_q == 16'd0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_addr_value_q <= {ADDR_W{1'b0}};
      fv_addr_mask_q  <= {ADDR_W{1'b0}};
      fv_data_value_q <= {DATA_W{1'b0}};
      fv_data_mask_q  <= {DATA_W{1'b0}};
      fv_ctrl_value_q <= 13'd0;
      fv_ctrl_mask_q  <= 8'd0;
      fv_count_q      <= 16'd0;
      fv_chain_q      <= 1'b0;
    end else begin
      if (fv_wr_addr_value) fv_addr_value_q <= dr_wp_wdata_i[ADDR_W-1:0];
      if (fv_wr_addr_mask) fv_addr_mask_q <= dr_wp_wdata_i[ADDR_W-1:0];
      if (fv_wr_data_value) fv_data_value_q <= dr_wp_wdata_i[DATA_W-1:0];
      if (fv_wr_data_mask) fv_data_mask_q <= dr_wp_wdata_i[DATA_W-1:0];
      if (fv_wr_ctrl_value) fv_ctrl_value_q <= dr_wp_wdata_i[12:0];
      if (fv_wr_ctrl_mask) fv_ctrl_mask_q <= dr_wp_wdata_i[7:0];
      // A write wins over a decrement; a counted match steps a non-zero count down;
      // at zero the count stays (it never wraps).
      if (fv_wr_pass) begin
        fv_count_q <= dr_wp_wdata_i[15:0];
      end else if (fv_counted && fv_count_q != 16'd0) begin
        fv_count_q <= fv_count_q - 16'd1;
      end
      // "Chain latch": a control write or a halt start clears it first, then the
      // unit's own fire sets it, then the dependent's fire clears it.
      if (fv_wr_ctrl_value || hc_halt_rise_i) begin
        fv_chain_q <= 1'b0;
      end else if (fv_fire) begin
        fv_chain_q <= 1'b1;
      end else if (wp_dep_fire_i) begin
        fv_chain_q <= 1'b0;
      end
    end
  end

  // Values at the previous edge, for the covers.
  reg fv_started_q;
  reg fv_fire_prev_q;
  reg fv_counted_prev_q;
  reg fv_wr_pass_prev_q;
  reg fv_wr_ctrl_prev_q;
  reg fv_halt_rise_prev_q;
  reg fv_dep_fire_prev_q;
  reg fv_chain_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q        <= 1'b1;
    fv_fire_prev_q      <= fv_fire;
    fv_counted_prev_q   <= fv_counted;
    fv_wr_pass_prev_q   <= fv_wr_pass;
    fv_wr_ctrl_prev_q   <= fv_wr_ctrl_value;
    fv_halt_rise_prev_q <= hc_halt_rise_i;
    fv_dep_fire_prev_q  <= wp_dep_fire_i;
    fv_chain_prev_q     <= fv_chain_q;
  end
  wire fv_live = fv_started_q && rst_ni;

  // Assumption: power-on, rst_ni is low on the first clock (no initial values). Every
  // other input is free: writes, the sample, halted, the halt start and the neighbours'
  // RANGE, CHAIN and dependent fire.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_wp_unit_chk: a_hit_rule, a_fire_rule, a_fire_zero_flag,
  // a_pass_zero_flag, a_load_*, a_read_*, a_pass_*, a_chain_*, a_action_out.
  always @(*) begin
    if (fv_live) begin
      // The match is the rule over the registers and the sample, every ADDR_MODE.
      fv_a_match : assert (wp_hit_s1_o == fv_match);
      // fire = match & !halted & ZERO, ZERO being "count is zero".
      fv_a_fire : assert (wp_fire_s1_o == fv_fire);
      fv_a_fire_zero_flag :
      assert (wp_fire_s1_o == (wp_hit_s1_o && !hc_halted_i && u_dut.wp_pass_zero_q));
      fv_a_zero_is_count_zero : assert (u_dut.wp_pass_zero_q == (fv_count_q == 16'd0));
      // Read map: each register as the shadow holds it, zero-extended (registers change
      // only on their own write strobe, with the written bits).
      if (dr_wp_sel_i == IW_WPR_ADDR_VALUE) begin
        fv_a_read_addr_value : assert (wp_rdata_o == 32'(fv_addr_value_q));
      end
      if (dr_wp_sel_i == IW_WPR_ADDR_MASK) begin
        fv_a_read_addr_mask : assert (wp_rdata_o == 32'(fv_addr_mask_q));
      end
      if (dr_wp_sel_i == IW_WPR_DATA_VALUE) begin
        fv_a_read_data_value : assert (wp_rdata_o == 32'(fv_data_value_q));
      end
      if (dr_wp_sel_i == IW_WPR_DATA_MASK) begin
        fv_a_read_data_mask : assert (wp_rdata_o == 32'(fv_data_mask_q));
      end
      if (dr_wp_sel_i == IW_WPR_CTRL_VALUE) begin
        fv_a_read_ctrl_value : assert (wp_rdata_o == 32'(fv_ctrl_value_q));
      end
      if (dr_wp_sel_i == IW_WPR_CTRL_MASK) begin
        fv_a_read_ctrl_mask : assert (wp_rdata_o == 32'(fv_ctrl_mask_q));
      end
      // PASS reads what remains: write wins, decrement when non-zero, never wraps.
      if (dr_wp_sel_i == IW_WPR_PASS) begin
        fv_a_read_pass : assert (wp_rdata_o == 32'(fv_count_q));
      end
      fv_a_chain : assert (wp_chain_o == fv_chain_q);
      fv_a_action : assert (wp_action_o == fv_action);
    end
  end

  // Reachability: a fire in each address mode, a fire after counted matches, the write
  // winning over a decrement, and every chain-latch priority.
  always @(*) begin
    fv_c_fire_eq : cover (fv_live && fv_fire && fv_addr_mode == 2'b00);
    fv_c_fire_ge : cover (fv_live && fv_fire && fv_addr_mode == 2'b01);
    fv_c_fire_lt : cover (fv_live && fv_fire && fv_addr_mode == 2'b10);
    fv_c_fire_ne : cover (fv_live && fv_fire && fv_addr_mode == 2'b11);
    fv_c_masked_magnitude :
    cover (fv_live && fv_fire && fv_addr_mode == 2'b01 && fv_addr_mask_q != '0 &&
           bs_addr_s1_i < fv_addr_value_q);
    fv_c_fire_after_count : cover (fv_live && fv_fire && fv_counted_prev_q && !fv_fire_prev_q);
    fv_c_write_wins : cover (fv_live && fv_counted && fv_count_q != 16'd0 && fv_wr_pass);
    fv_c_chain_set : cover (fv_live && fv_chain_q && !fv_chain_prev_q);
    fv_c_chain_clear_ctrl :
    cover (fv_live && fv_chain_prev_q && !fv_chain_q && fv_wr_ctrl_prev_q && fv_fire_prev_q);
    fv_c_chain_clear_halt :
    cover (fv_live && fv_chain_prev_q && !fv_chain_q && fv_halt_rise_prev_q);
    fv_c_chain_clear_dep :
    cover (fv_live && fv_chain_prev_q && !fv_chain_q && fv_dep_fire_prev_q &&
           !fv_wr_ctrl_prev_q && !fv_halt_rise_prev_q);
    fv_c_chain_set_over_dep : cover (fv_live && fv_chain_q && fv_fire_prev_q && fv_dep_fire_prev_q);
  end

endmodule
