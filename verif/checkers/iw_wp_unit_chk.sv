// imp-watch watchpoint checker: the watchpoint rule, the register loads, the read map,
// the fire, the pass counter and the chain latch of iw_wp_unit, bound into every instance.
module iw_wp_unit_chk #(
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
    input wire              wp_dep_fire_i,
    input wire [      31:0] wp_rdata_o,
    input wire              wp_hit_s1_o,
    input wire              wp_fire_s1_o,
    input wire              wp_chain_o,
    input wire [       1:0] wp_action_o,
    // Registers of the unit
    input wire [ADDR_W-1:0] wp_addr_value_q,
    input wire [ADDR_W-1:0] wp_addr_mask_q,
    input wire [DATA_W-1:0] wp_data_value_q,
    input wire [DATA_W-1:0] wp_data_mask_q,
    input wire              wp_enable_q,
    input wire [       7:0] wp_ctrl_value_q,
    input wire [       7:0] wp_ctrl_mask_q,
    input wire [       1:0] wp_addr_mode_q,
    input wire [       1:0] wp_action_q,
    input wire [      15:0] wp_pass_q,
    input wire              wp_pass_zero_q,
    input wire              wp_chain_q
);

  // A reset with no clock edge inside it (rst_ni pulsed in scan test mode) leaves $past,
  // $rose and $stable at values sampled before it, so the first rising clk_i edge after
  // such a reset (or after one before any clock edge) is not checked; a reset that spans
  // a rising edge disables nothing more.
  reg chk_reset_tgl_q;
  reg chk_clocked_tgl_q;
  initial begin
    chk_reset_tgl_q   = 1'b0;
    chk_clocked_tgl_q = 1'b0;
  end
  always @(negedge rst_ni) begin
    chk_reset_tgl_q <= !chk_reset_tgl_q;
  end
  always @(posedge clk_i) begin
    chk_clocked_tgl_q <= chk_reset_tgl_q;
  end
  wire chk_unclocked_reset = chk_clocked_tgl_q != chk_reset_tgl_q;
  // The shared include declares every project constant; a checker uses only a few.
  /* verilator lint_off UNUSEDPARAM */
  `include "imp_watch_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The rule written field by field: the masked difference of each field is zero, the
  // address by its mode on the masked values.
  wire [7:0] chk_ctrl_sample = {
    wp_range_i, wp_chain_i, bs_extern_s1_i, bs_ctrl_s1_i[IW_WPC_EXTERN-1:0]
  };
  wire [ADDR_W-1:0] chk_addr_a = bs_addr_s1_i & ~wp_addr_mask_q;
  wire [ADDR_W-1:0] chk_addr_v = wp_addr_value_q & ~wp_addr_mask_q;
  wire chk_addr_match = wp_addr_mode_q == 2'b01 ? chk_addr_a >= chk_addr_v :
      wp_addr_mode_q == 2'b10 ? chk_addr_a < chk_addr_v :
      wp_addr_mode_q == 2'b11 ? chk_addr_a != chk_addr_v : chk_addr_a == chk_addr_v;
  wire chk_data_match = ((bs_data_s1_i ^ wp_data_value_q) & ~wp_data_mask_q) == '0;
  wire chk_ctrl_match = ((chk_ctrl_sample ^ wp_ctrl_value_q) & ~wp_ctrl_mask_q) == '0;
  wire chk_rule_hit = wp_enable_q && !dr_disable_i && bs_valid_s1_i && chk_addr_match &&
      chk_data_match && chk_ctrl_match;

  function automatic logic chk_wr(input logic [2:0] index);
    return dr_wp_wr_en_i && dr_wp_sel_i == index;
  endfunction

  // The assertions are wrapped by hand: the formatter would put each $past() argument on
  // a line of its own.
  // verilog_format: off
  // A disabled watchpoint, a set DISABLE bit or an empty bus slot never hits.
  a_no_hit_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) !wp_enable_q |-> !wp_hit_s1_o);
  a_no_hit_global_disable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) dr_disable_i |-> !wp_hit_s1_o);
  a_no_hit_without_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) !bs_valid_s1_i |-> !wp_hit_s1_o);
  a_hit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) wp_hit_s1_o == chk_rule_hit);

  // Each register takes the written value on the write edge and holds otherwise.
  a_load_addr_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=> wp_addr_value_q == (
      $past(chk_wr(IW_WPR_ADDR_VALUE)) ? $past(dr_wp_wdata_i[ADDR_W-1:0]) : $past(wp_addr_value_q)));
  a_load_addr_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=> wp_addr_mask_q == (
      $past(chk_wr(IW_WPR_ADDR_MASK)) ? $past(dr_wp_wdata_i[ADDR_W-1:0]) : $past(wp_addr_mask_q)));
  a_load_data_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=> wp_data_value_q == (
      $past(chk_wr(IW_WPR_DATA_VALUE)) ? $past(dr_wp_wdata_i[DATA_W-1:0]) : $past(wp_data_value_q)));
  a_load_data_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=> wp_data_mask_q == (
      $past(chk_wr(IW_WPR_DATA_MASK)) ? $past(dr_wp_wdata_i[DATA_W-1:0]) : $past(wp_data_mask_q)));
  a_load_ctrl_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=>
      {wp_action_q, wp_addr_mode_q, wp_enable_q, wp_ctrl_value_q} ==
      ($past(chk_wr(IW_WPR_CTRL_VALUE)) ? $past(dr_wp_wdata_i[12:0]) :
      $past({wp_action_q, wp_addr_mode_q, wp_enable_q, wp_ctrl_value_q})));
  a_load_ctrl_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=> wp_ctrl_mask_q == (
      $past(chk_wr(IW_WPR_CTRL_MASK)) ? $past(dr_wp_wdata_i[IW_WPC_CMP_W-1:0]) : $past(wp_ctrl_mask_q)));

  // Read map: the selected register zero-extended; index 7 reads 0.
  a_read_addr_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_ADDR_VALUE |-> wp_rdata_o == 32'(wp_addr_value_q));
  a_read_addr_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_ADDR_MASK |-> wp_rdata_o == 32'(wp_addr_mask_q));
  a_read_data_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_DATA_VALUE |-> wp_rdata_o == 32'(wp_data_value_q));
  a_read_data_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_DATA_MASK |-> wp_rdata_o == 32'(wp_data_mask_q));
  a_read_ctrl_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) dr_wp_sel_i == IW_WPR_CTRL_VALUE |->
      wp_rdata_o == 32'({wp_action_q, wp_addr_mode_q, wp_enable_q, wp_ctrl_value_q}));
  a_read_ctrl_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_CTRL_MASK |-> wp_rdata_o == 32'(wp_ctrl_mask_q));
  a_read_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i > IW_WPR_PASS |-> wp_rdata_o == '0);

  // Release 2.0: the fire, the pass counter and the chain latch.
  wire chk_counted = wp_hit_s1_o && !hc_halted_i;
  wire chk_ctrl_wr = chk_wr(IW_WPR_CTRL_VALUE);
  wire chk_pass_wr = chk_wr(IW_WPR_PASS);
  // The fire: a counted match with the count at zero, never while halted.
  a_fire_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      wp_fire_s1_o == (chk_counted && wp_pass_q == '0));
  a_fire_zero_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wp_fire_s1_o == (wp_hit_s1_o && !hc_halted_i && wp_pass_zero_q));
  a_no_fire_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) hc_halted_i |-> !wp_fire_s1_o);
  // ZERO is the registered "count is zero", in step with the count.
  a_pass_zero_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) wp_pass_zero_q == (wp_pass_q == '0));
  // A write loads the count, winning over a step; a counted match with a count left steps
  // it down by one; nothing else moves it, so it never wraps.
  a_pass_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      chk_pass_wr |=> wp_pass_q == $past(dr_wp_wdata_i[15:0]));
  a_pass_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_pass_wr && chk_counted && wp_pass_q != '0 |=> wp_pass_q == $past(wp_pass_q) - 16'd1);
  a_pass_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_pass_wr && !(chk_counted && wp_pass_q != '0) |=> $stable(wp_pass_q));
  a_pass_never_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_pass_wr && wp_pass_q == '0 |=> wp_pass_q == '0);
  a_read_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_wp_sel_i == IW_WPR_PASS |-> wp_rdata_o == 32'(wp_pass_q));
  // Chain latch: a control write or a halt start clears it over a set, a fire sets it
  // over the dependent's fire, which clears it; otherwise it holds.
  a_chain_clear_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      chk_ctrl_wr || hc_halt_rise_i |=> !wp_chain_q);
  a_chain_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_ctrl_wr && !hc_halt_rise_i && wp_fire_s1_o |=> wp_chain_q);
  a_chain_dep_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_ctrl_wr && !hc_halt_rise_i && !wp_fire_s1_o && wp_dep_fire_i |=> !wp_chain_q);
  a_chain_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      !chk_ctrl_wr && !hc_halt_rise_i && !wp_fire_s1_o && !wp_dep_fire_i |=> $stable(wp_chain_q));
  a_chain_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) wp_chain_o == wp_chain_q);
  a_action_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) wp_action_o == wp_action_q);

  // verilog_format: on

endmodule

bind iw_wp_unit iw_wp_unit_chk #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .CTRL_W(CTRL_W)
) u_iw_wp_unit_chk (.*);
