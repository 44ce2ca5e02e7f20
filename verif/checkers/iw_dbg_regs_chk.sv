// imp-watch debug register file checker: side effects only with an access and one unit
// strobed per access, the W1C strobes, the debug control register, sticky status flags,
// hit capture, reserved addresses (read 0, write nothing) and the auxiliary register port.
module iw_dbg_regs_chk #(
    parameter integer NUM_WP    = 2,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 32,
    parameter integer CTRL_W    = 5,
    parameter integer EXT_BSCAN = 0
) (
    input wire                 clk_i,
    input wire                 rst_ni,
    input wire                 ha_acc_valid_i,
    input wire                 ha_acc_write_i,
    input wire [          4:0] ha_acc_addr_i,
    input wire [         31:0] ha_acc_wdata_i,
    input wire                 js_len_err_i,
    input wire                 js_overrun_i,
    input wire                 sp_frame_err_i,
    input wire                 ha_spi_refuse_i,
    input wire [   NUM_WP-1:0] hc_wp_cause_i,
    input wire                 hc_req_cause_i,
    input wire                 hc_ext_cause_i,
    input wire [   NUM_WP-1:0] hc_mon_event_i,
    input wire                 hc_halted_i,
    input wire                 hc_dbgack_i,
    input wire                 hc_intdis_i,
    input wire                 hc_capture_i,
    input wire                 hc_release_i,
    input wire [   NUM_WP-1:0] hc_hit_i,
    input wire                 hc_ext_hit_i,
    input wire [   ADDR_W-1:0] bs_addr_s1_i,
    input wire [   DATA_W-1:0] bs_data_s1_i,
    input wire [   CTRL_W-1:0] bs_ctrl_s1_i,
    input wire [   NUM_WP-1:0] bs_extern_s1_i,
    input wire [NUM_WP*32-1:0] wp_rdata_i,
    input wire                 mb_h2c_full_i,
    input wire                 mb_c2h_full_i,
    input wire                 mb_h2c_overflow_i,
    input wire                 mb_c2h_empty_read_i,
    input wire [         31:0] mb_c2h_data_i,
    input wire [         31:0] aux_rdata_i,
    input wire [         31:0] dr_rdata_o,
    input wire [          5:0] dr_ctrl_q_o,
    input wire [          5:0] dr_ctrl_d_o,
    input wire [   NUM_WP-1:0] dr_wp_cause_clr_o,
    input wire                 dr_req_cause_clr_o,
    input wire                 dr_ext_cause_clr_o,
    input wire [   NUM_WP-1:0] dr_mon_clr_o,
    input wire [   NUM_WP-1:0] dr_wp_wr_en_o,
    input wire [          2:0] dr_wp_sel_o,
    input wire [         31:0] dr_wp_wdata_o,
    input wire                 dr_mb_push_o,
    input wire                 dr_mb_pop_o,
    input wire [         31:0] dr_mb_wdata_o,
    input wire [          1:0] dr_mb_flag_clr_o,
    input wire                 dr_aux_valid_o,
    input wire                 dr_aux_write_o,
    input wire [          7:0] dr_aux_addr_o,
    input wire [         31:0] dr_aux_wdata_o,
    // Internal state of the register file
    input wire [          3:0] dr_sticky_q,
    input wire                 dr_hit_valid_q,
    input wire [   CTRL_W-1:0] dr_hit_ctrl_q,
    input wire [   NUM_WP-1:0] dr_hit_extern_q,
    input wire [   NUM_WP-1:0] dr_hit_wp_q,
    input wire [   ADDR_W-1:0] dr_hit_addr_q,
    input wire [   DATA_W-1:0] dr_hit_data_q,
    input wire                 dr_hit_ext_q,
    input wire [          7:0] dr_aux_index_q,
    input wire                 dr_aux_autoinc_q
);
  `include "imp_watch_defs.vh"

  localparam integer CHK_STICKY_W = 4;
  localparam [4:0] CHK_WP_FIRST = 5'h08;
  localparam [4:0] CHK_WP_STRIDE = 5'h08;

  default clocking @(posedge clk_i);
  endclocking

  // Every assertion is off in reset and on the first clock after it, so that $past
  // never reaches back to a value sampled before the reset took effect.
  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !chk_started_q);

  wire chk_wr = ha_acc_valid_i && ha_acc_write_i;
  wire chk_rd = ha_acc_valid_i && !ha_acc_write_i;
  wire chk_ctrl_wr = chk_wr && ha_acc_addr_i == IW_ADDR_CTRL;
  wire chk_status_wr = chk_wr && ha_acc_addr_i == IW_ADDR_STATUS;
  wire chk_any_cause_clr = dr_wp_cause_clr_o != '0 || dr_req_cause_clr_o ||
      dr_ext_cause_clr_o || dr_mon_clr_o != '0;
  wire chk_any_strobe = dr_wp_wr_en_o != '0 || dr_mb_push_o || dr_mb_pop_o ||
      dr_mb_flag_clr_o != '0 || chk_any_cause_clr || dr_aux_valid_o;

  // Watchpoint register addresses of the implemented watchpoints, from the map, and
  // the watchpoint they belong to.
  reg chk_wp_addr;
  reg [NUM_WP-1:0] chk_wp_target;
  integer chk_index;
  always @(*) begin
    chk_wp_addr   = 1'b0;
    chk_wp_target = '0;
    for (chk_index = 0; chk_index < NUM_WP; chk_index = chk_index + 1) begin
      if (ha_acc_addr_i >= CHK_WP_FIRST + CHK_WP_STRIDE * 5'(chk_index) &&
          ha_acc_addr_i <= CHK_WP_FIRST + CHK_WP_STRIDE * 5'(chk_index) + 5'(IW_WPR_PASS))
      begin
        chk_wp_addr              = 1'b1;
        chk_wp_target[chk_index] = 1'b1;
      end
    end
  end

  wire chk_reserved = ha_acc_addr_i >= CHK_WP_FIRST && ha_acc_addr_i != IW_ADDR_IDENT &&
      ha_acc_addr_i != IW_ADDR_AUX_ADDR && ha_acc_addr_i != IW_ADDR_AUX_DATA && !chk_wp_addr;

  // No side effect without an access, and each strobe only from its own register.
  a_no_strobe_without_access :
  assert property (!ha_acc_valid_i |-> !chk_any_strobe && dr_ctrl_d_o == dr_ctrl_q_o);

  a_push_from_data_write :
  assert property (dr_mb_push_o == (chk_wr && ha_acc_addr_i == IW_ADDR_MBOX_DATA));

  a_pop_from_data_read :
  assert property (dr_mb_pop_o == (chk_rd && ha_acc_addr_i == IW_ADDR_MBOX_DATA));

  a_flag_clr_from_mbox_ctrl :
  assert property (dr_mb_flag_clr_o != '0 |-> chk_wr && ha_acc_addr_i == IW_ADDR_MBOX_CTRL);

  a_cause_clr_from_cause :
  assert property (chk_any_cause_clr |-> chk_wr && ha_acc_addr_i == IW_ADDR_CAUSE);

  a_wp_write_decoded :
  assert property ((dr_wp_wr_en_o != '0) == (chk_wr && chk_wp_addr));

  a_wp_write_one_hot :
  assert property (dr_wp_wr_en_o != '0 |-> $onehot(dr_wp_wr_en_o));

  a_wp_write_target :
  assert property (dr_wp_wr_en_o == (chk_wr ? chk_wp_target : '0));

  a_wp_write_sel :
  assert property (dr_wp_wr_en_o != '0 |-> dr_wp_sel_o == ha_acc_addr_i[2:0]);

  a_wp_write_data :
  assert property (dr_wp_wr_en_o != '0 |-> dr_wp_wdata_o == ha_acc_wdata_i);

  a_push_data :
  assert property (dr_mb_push_o |-> dr_mb_wdata_o == ha_acc_wdata_i);

  // At most one unit strobed per access: watchpoints, push, pop, mailbox flags, cause.
  a_one_unit_per_access :
  assert property ($onehot0(
      {dr_wp_wr_en_o != '0, dr_mb_push_o, dr_mb_pop_o, dr_mb_flag_clr_o != '0, chk_any_cause_clr}
  ));

  // Write-one-to-clear strobes: the written ones of the halt cause and mailbox control
  // registers, passed to the bits' owners; nothing else clears.
  wire              chk_cause_wr = chk_wr && ha_acc_addr_i == IW_ADDR_CAUSE;
  wire [NUM_WP-1:0] chk_wp_cause_ones = ha_acc_wdata_i[IW_CAUSE_WP_LSB+:NUM_WP];
  wire [NUM_WP-1:0] chk_mon_ones = ha_acc_wdata_i[IW_CAUSE_MON_LSB+:NUM_WP];
  wire              chk_mbox_ctrl_wr = chk_wr && ha_acc_addr_i == IW_ADDR_MBOX_CTRL;

  a_wp_cause_clr_strobe :
  assert property (dr_wp_cause_clr_o == (chk_cause_wr ? chk_wp_cause_ones : '0));

  a_req_cause_clr_strobe :
  assert property (dr_req_cause_clr_o == (chk_cause_wr && ha_acc_wdata_i[IW_CAUSE_REQ]));

  a_mon_clr_strobe :
  assert property (dr_mon_clr_o == (chk_cause_wr ? chk_mon_ones : '0));

  a_mb_flag_clr_strobe :
  assert property (dr_mb_flag_clr_o == (chk_mbox_ctrl_wr ?
      ha_acc_wdata_i[IW_MBOX_C2H_EMPTY_READ:IW_MBOX_H2C_OVERFLOW] : 2'b00));

  // Debug control: SBZ never stored and reads 0; a write lands masked, on its edge.
  a_sbz_never_stored :
  assert property (!dr_ctrl_q_o[IW_CTRL_SBZ] && !dr_ctrl_d_o[IW_CTRL_SBZ]);

  a_ctrl_read :
  assert property (ha_acc_addr_i == IW_ADDR_CTRL |-> dr_rdata_o == 32'(dr_ctrl_q_o));

  a_sbz_reads_zero :
  assert property (ha_acc_addr_i == IW_ADDR_CTRL |-> !dr_rdata_o[IW_CTRL_SBZ]);

  a_ctrl_write_next :
  assert property (chk_ctrl_wr |-> dr_ctrl_d_o == (ha_acc_wdata_i[5:0] & IW_CTRL_WRITABLE));

  a_ctrl_next_lands :
  assert property (1'b1 |=> dr_ctrl_q_o == $past(dr_ctrl_d_o));

  a_ctrl_kept_without_write :
  assert property (!chk_ctrl_wr |-> dr_ctrl_d_o == dr_ctrl_q_o);

  // Status read: live bits and the sticky flags.
  wire [31:0] chk_status = {
    24'd0, dr_sticky_q, hc_halted_i, !hc_intdis_i, dr_ctrl_q_o[IW_CTRL_DBGRQ], hc_dbgack_i
  };

  a_status_read :
  assert property (ha_acc_addr_i == IW_ADDR_STATUS |-> dr_rdata_o == chk_status);

  // Sticky flags: never cleared without a written 1, set by their event, set wins.
  wire [CHK_STICKY_W-1:0] chk_sticky_set = {
    ha_spi_refuse_i, sp_frame_err_i, js_overrun_i, js_len_err_i
  };
  wire [CHK_STICKY_W-1:0] chk_sticky_clr = chk_status_wr ?
      ha_acc_wdata_i[IW_STAT_JTAG_LEN+:CHK_STICKY_W] : '0;

  genvar flag_index;
  generate
    for (flag_index = 0; flag_index < CHK_STICKY_W; flag_index = flag_index + 1) begin : g_sticky
      a_sticky_kept :
      assert property ($fell(dr_sticky_q[flag_index]) |-> $past(chk_sticky_clr[flag_index]));

      a_sticky_set :
      assert property (chk_sticky_set[flag_index] |=> dr_sticky_q[flag_index]);

      a_sticky_only_by_event :
      assert property ($rose(dr_sticky_q[flag_index]) |-> $past(chk_sticky_set[flag_index]));

      a_sticky_cleared :
      assert property (chk_sticky_clr[flag_index] && !chk_sticky_set[flag_index] |=>
          !dr_sticky_q[flag_index]);

      // The whole rule in one expression: kept unless a 1 is written, the event wins.
      a_sticky_next :
      assert property (1'b1 |=> dr_sticky_q[flag_index] == ($past(
          dr_sticky_q[flag_index] && !chk_sticky_clr[flag_index]
      ) || $past(
          chk_sticky_set[flag_index]
      )));

      a_sticky_read :
      assert property (ha_acc_addr_i == IW_ADDR_STATUS |->
          dr_rdata_o[IW_STAT_JTAG_LEN+flag_index] == dr_sticky_q[flag_index]);
    end
  endgenerate

  // Hit capture: the first event with VALID clear loads the sampled cycle; it is held
  // until the release.
  wire chk_capture = hc_capture_i && !dr_hit_valid_q && !hc_release_i;
  wire chk_held = dr_hit_valid_q && !hc_release_i;

  a_capture_valid :
  assert property (chk_capture |=> dr_hit_valid_q);

  a_capture_addr :
  assert property (chk_capture |=> dr_hit_addr_q == $past(bs_addr_s1_i));

  a_capture_data :
  assert property (chk_capture |=> dr_hit_data_q == $past(bs_data_s1_i));

  a_capture_ctrl :
  assert property (chk_capture |=> dr_hit_ctrl_q == $past(bs_ctrl_s1_i));

  a_capture_extern :
  assert property (chk_capture |=> dr_hit_extern_q == $past(bs_extern_s1_i));

  a_capture_hits :
  assert property (chk_capture |=> dr_hit_wp_q == $past(hc_hit_i));

  a_capture_held :
  assert property (chk_held |=> dr_hit_valid_q);

  a_capture_held_addr :
  assert property (chk_held |=> $stable(dr_hit_addr_q));

  a_capture_held_data :
  assert property (chk_held |=> $stable(dr_hit_data_q));

  a_capture_held_ctrl :
  assert property (chk_held |=> $stable(dr_hit_ctrl_q));

  a_capture_held_extern :
  assert property (chk_held |=> $stable(dr_hit_extern_q));

  a_capture_held_hits :
  assert property (chk_held |=> $stable(dr_hit_wp_q));

  a_capture_released :
  assert property (hc_release_i |=> !dr_hit_valid_q);

  a_capture_only_by_event :
  assert property (!dr_hit_valid_q && !hc_capture_i |=> !dr_hit_valid_q);

  wire [31:0] chk_hit_ctrl = (32'(dr_hit_valid_q) << IW_HIT_VALID) |
      (32'(dr_hit_ext_q) << IW_HIT_EXT) |
      (32'(dr_hit_wp_q) << IW_HIT_WP_LSB) | (32'(dr_hit_extern_q) << IW_HIT_EXTERN_LSB) |
      (32'(dr_hit_ctrl_q) << IW_HIT_CTRL_LSB);

  a_hit_ctrl_read :
  assert property (ha_acc_addr_i == IW_ADDR_HIT_CTRL |-> dr_rdata_o == chk_hit_ctrl);

  a_hit_addr_read :
  assert property (ha_acc_addr_i == IW_ADDR_HIT_ADDR |-> dr_rdata_o == 32'(dr_hit_addr_q));

  a_hit_data_read :
  assert property (ha_acc_addr_i == IW_ADDR_HIT_DATA |-> dr_rdata_o == 32'(dr_hit_data_q));

  // Identification and reserved addresses.
  wire [31:0] chk_ident = {15'd0, EXT_BSCAN != 0, 4'd0, 4'(NUM_WP), IW_VERSION};

  a_ident_read :
  assert property (ha_acc_addr_i == IW_ADDR_IDENT |-> dr_rdata_o == chk_ident);

  a_reserved_reads_zero :
  assert property (chk_reserved |-> dr_rdata_o == '0);

  a_reserved_no_strobe :
  assert property (chk_reserved |-> !chk_any_strobe);

  a_reserved_ctrl_kept :
  assert property (chk_reserved |-> dr_ctrl_d_o == dr_ctrl_q_o);

  // Release 2.0: the auxiliary register port and the EXT cause clear.
  wire chk_aux_access = ha_acc_valid_i && ha_acc_addr_i == IW_ADDR_AUX_DATA;
  wire chk_aux_addr_wr = chk_wr && ha_acc_addr_i == IW_ADDR_AUX_ADDR;

  // One aux_valid cycle per AUX_DATA access, and none for any other access.
  a_aux_valid_is_access :
  assert property (dr_aux_valid_o == chk_aux_access);

  a_aux_write :
  assert property (dr_aux_valid_o |-> dr_aux_write_o == ha_acc_write_i);

  a_aux_wdata :
  assert property (dr_aux_valid_o && dr_aux_write_o |-> dr_aux_wdata_o == ha_acc_wdata_i);

  a_aux_addr_is_index :
  assert property (dr_aux_addr_o == dr_aux_index_q);

  // A read of AUX_DATA returns the port's data as it stands on the access edge.
  a_aux_read :
  assert property (ha_acc_addr_i == IW_ADDR_AUX_DATA |-> dr_rdata_o == aux_rdata_i);

  a_aux_addr_read :
  assert property (ha_acc_addr_i == IW_ADDR_AUX_ADDR |->
      dr_rdata_o == ((32'(dr_aux_autoinc_q) << IW_AUX_AUTOINC) | 32'(dr_aux_index_q)));

  a_aux_addr_write :
  assert property (chk_aux_addr_wr |=> dr_aux_index_q == $past(
      ha_acc_wdata_i[7:0]
  ) && dr_aux_autoinc_q == $past(
      ha_acc_wdata_i[IW_AUX_AUTOINC]
  ));

  // AUTOINC steps the index by one, modulo 256, after each AUX_DATA access.
  a_aux_autoinc :
  assert property (chk_aux_access && dr_aux_autoinc_q |=> dr_aux_index_q == $past(
      dr_aux_index_q
  ) + 8'd1);

  a_aux_index_hold :
  assert property (!chk_aux_addr_wr && !(chk_aux_access && dr_aux_autoinc_q) |=> $stable(
      dr_aux_index_q
  ) && $stable(
      dr_aux_autoinc_q
  ));

  // The EXT bit of the hit capture loads and holds with the rest of the capture.
  a_capture_ext :
  assert property (chk_capture |=> dr_hit_ext_q == $past(hc_ext_hit_i));

  a_capture_held_ext :
  assert property (chk_held |=> $stable(dr_hit_ext_q));

  a_ext_clr_from_cause :
  assert property (dr_ext_cause_clr_o == (chk_wr && ha_acc_addr_i == IW_ADDR_CAUSE &&
      ha_acc_wdata_i[IW_CAUSE_EXT]));

  // The map's remaining strobes and reads, exactly: which watchpoint a write enables, its
  // index and data, the W1C strobes of the halt cause and mailbox control, and the reads
  // of the watchpoint, cause and mailbox registers.
  wire [1:0] chk_wp_num = ha_acc_addr_i[4:3] - 2'd1;
  wire [NUM_WP-1:0] chk_wp_onehot = chk_wr && chk_wp_addr ? NUM_WP'(1) << chk_wp_num : '0;
  wire [127:0] chk_wp_rdata_all = 128'(wp_rdata_i);
  wire [2:0] chk_strobes = 3'(dr_wp_wr_en_o != '0) +
      3'(dr_mb_push_o || dr_mb_pop_o || dr_mb_flag_clr_o != '0) + 3'(chk_any_cause_clr) +
      3'(dr_ctrl_d_o != dr_ctrl_q_o) + 3'(dr_aux_valid_o);
  wire [31:0] chk_cause = (32'(hc_mon_event_i) << IW_CAUSE_MON_LSB) |
      (32'(hc_ext_cause_i) << IW_CAUSE_EXT) | (32'(hc_req_cause_i) << IW_CAUSE_REQ) |
      (32'(hc_wp_cause_i) << IW_CAUSE_WP_LSB);
  wire [31:0] chk_mbox_ctrl = {
    28'd0, mb_c2h_empty_read_i, mb_h2c_overflow_i, mb_c2h_full_i, mb_h2c_full_i
  };

  a_one_unit_strobed :
  assert property (chk_strobes <= 3'd1);

  a_reserved_write_ignored :
  assert property (chk_wr && chk_reserved |-> chk_strobes == 3'd0);

  a_wp_write_target_exact :
  assert property (dr_wp_wr_en_o == chk_wp_onehot);

  a_wp_sel :
  assert property (chk_wp_addr |-> dr_wp_sel_o == ha_acc_addr_i[2:0]);

  a_wp_wdata :
  assert property (dr_wp_wr_en_o != '0 |-> dr_wp_wdata_o == ha_acc_wdata_i);

  a_wp_read :
  assert property (chk_rd && chk_wp_addr |-> dr_rdata_o == chk_wp_rdata_all[32*chk_wp_num+:32]);

  a_mb_wdata :
  assert property (dr_mb_push_o |-> dr_mb_wdata_o == ha_acc_wdata_i);

  a_flag_clr_exact :
  assert property (dr_mb_flag_clr_o == (chk_wr && ha_acc_addr_i == IW_ADDR_MBOX_CTRL ?
      ha_acc_wdata_i[IW_MBOX_H2C_OVERFLOW+:2] : 2'd0));

  a_wp_cause_clr_exact :
  assert property (dr_wp_cause_clr_o == (chk_cause_wr ?
      ha_acc_wdata_i[IW_CAUSE_WP_LSB+:NUM_WP] : '0));

  a_req_cause_clr_exact :
  assert property (dr_req_cause_clr_o == (chk_cause_wr && ha_acc_wdata_i[IW_CAUSE_REQ]));

  a_mon_clr_exact :
  assert property (dr_mon_clr_o == (chk_cause_wr ? ha_acc_wdata_i[IW_CAUSE_MON_LSB+:NUM_WP] : '0));

  a_cause_read :
  assert property (chk_rd && ha_acc_addr_i == IW_ADDR_CAUSE |-> dr_rdata_o == chk_cause);

  a_mbox_ctrl_read :
  assert property (chk_rd && ha_acc_addr_i == IW_ADDR_MBOX_CTRL |-> dr_rdata_o == chk_mbox_ctrl);

  a_mbox_data_read :
  assert property (chk_rd && ha_acc_addr_i == IW_ADDR_MBOX_DATA |-> dr_rdata_o == mb_c2h_data_i);

endmodule

bind iw_dbg_regs iw_dbg_regs_chk #(
    .NUM_WP(NUM_WP),
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .CTRL_W(CTRL_W),
    .EXT_BSCAN(EXT_BSCAN)
) u_iw_dbg_regs_chk (.*);
