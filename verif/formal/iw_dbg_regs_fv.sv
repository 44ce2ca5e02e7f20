// imp-watch formal wrapper for iw_dbg_regs (release 2.0): the register map, strobes and
// read data against a shadow model of the control, sticky, hit capture and AUX_ADDR state
// written from the specification's "Register map", "Hit capture" and "Auxiliary register
// port", with the access, the events and every unit's state free.
module iw_dbg_regs_fv #(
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
    input wire [         31:0] aux_rdata_i
);
  `include "imp_watch_defs.vh"

  wire [      31:0] dr_rdata_o;
  wire [       5:0] dr_ctrl_q_o;
  wire [       5:0] dr_ctrl_d_o;
  wire [NUM_WP-1:0] dr_wp_cause_clr_o;
  wire              dr_req_cause_clr_o;
  wire              dr_ext_cause_clr_o;
  wire [NUM_WP-1:0] dr_mon_clr_o;
  wire [NUM_WP-1:0] dr_wp_wr_en_o;
  wire [       2:0] dr_wp_sel_o;
  wire [      31:0] dr_wp_wdata_o;
  wire              dr_mb_push_o;
  wire              dr_mb_pop_o;
  wire [      31:0] dr_mb_wdata_o;
  wire [       1:0] dr_mb_flag_clr_o;
  wire              dr_aux_valid_o;
  wire              dr_aux_write_o;
  wire [       7:0] dr_aux_addr_o;
  wire [      31:0] dr_aux_wdata_o;

  iw_dbg_regs #(
      .NUM_WP   (NUM_WP),
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .CTRL_W   (CTRL_W),
      .EXT_BSCAN(EXT_BSCAN)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ha_acc_valid_i     (ha_acc_valid_i),
      .ha_acc_write_i     (ha_acc_write_i),
      .ha_acc_addr_i      (ha_acc_addr_i),
      .ha_acc_wdata_i     (ha_acc_wdata_i),
      .js_len_err_i       (js_len_err_i),
      .js_overrun_i       (js_overrun_i),
      .sp_frame_err_i     (sp_frame_err_i),
      .ha_spi_refuse_i    (ha_spi_refuse_i),
      .hc_wp_cause_i      (hc_wp_cause_i),
      .hc_req_cause_i     (hc_req_cause_i),
      .hc_ext_cause_i     (hc_ext_cause_i),
      .hc_mon_event_i     (hc_mon_event_i),
      .hc_halted_i        (hc_halted_i),
      .hc_dbgack_i        (hc_dbgack_i),
      .hc_intdis_i        (hc_intdis_i),
      .hc_capture_i       (hc_capture_i),
      .hc_release_i       (hc_release_i),
      .hc_hit_i           (hc_hit_i),
      .hc_ext_hit_i       (hc_ext_hit_i),
      .bs_addr_s1_i       (bs_addr_s1_i),
      .bs_data_s1_i       (bs_data_s1_i),
      .bs_ctrl_s1_i       (bs_ctrl_s1_i),
      .bs_extern_s1_i     (bs_extern_s1_i),
      .wp_rdata_i         (wp_rdata_i),
      .mb_h2c_full_i      (mb_h2c_full_i),
      .mb_c2h_full_i      (mb_c2h_full_i),
      .mb_h2c_overflow_i  (mb_h2c_overflow_i),
      .mb_c2h_empty_read_i(mb_c2h_empty_read_i),
      .mb_c2h_data_i      (mb_c2h_data_i),
      .aux_rdata_i        (aux_rdata_i),
      .dr_rdata_o         (dr_rdata_o),
      .dr_ctrl_q_o        (dr_ctrl_q_o),
      .dr_ctrl_d_o        (dr_ctrl_d_o),
      .dr_wp_cause_clr_o  (dr_wp_cause_clr_o),
      .dr_req_cause_clr_o (dr_req_cause_clr_o),
      .dr_ext_cause_clr_o (dr_ext_cause_clr_o),
      .dr_mon_clr_o       (dr_mon_clr_o),
      .dr_wp_wr_en_o      (dr_wp_wr_en_o),
      .dr_wp_sel_o        (dr_wp_sel_o),
      .dr_wp_wdata_o      (dr_wp_wdata_o),
      .dr_mb_push_o       (dr_mb_push_o),
      .dr_mb_pop_o        (dr_mb_pop_o),
      .dr_mb_wdata_o      (dr_mb_wdata_o),
      .dr_mb_flag_clr_o   (dr_mb_flag_clr_o),
      .dr_aux_valid_o     (dr_aux_valid_o),
      .dr_aux_write_o     (dr_aux_write_o),
      .dr_aux_addr_o      (dr_aux_addr_o),
      .dr_aux_wdata_o     (dr_aux_wdata_o)
  );

  // The access and the map: addresses 0x08 + 8n + index with index 0 to 6 are the
  // registers of watchpoint n when n < NUM_WP; index 7 is global (0x0F AUX_ADDR, 0x17
  // AUX_DATA, 0x1F identification); every other address from 0x08 up is reserved.
  wire              fv_wr = ha_acc_valid_i && ha_acc_write_i;
  wire              fv_rd = ha_acc_valid_i && !ha_acc_write_i;
  wire [       4:0] fv_addr = ha_acc_addr_i;
  wire [       1:0] fv_block = fv_addr[4:3];
  wire [       2:0] fv_index = fv_addr[2:0];
  wire              fv_in_wp_space = fv_block != 2'd0 && fv_index != 3'd7;
  wire [       1:0] fv_wp_num = fv_block - 2'd1;
  wire              fv_wp_addr = fv_in_wp_space && 32'(fv_wp_num) < NUM_WP;
  wire              fv_reserved = fv_in_wp_space && !fv_wp_addr;
  wire [NUM_WP-1:0] fv_wp_onehot = fv_wp_addr ? NUM_WP'(1) << fv_wp_num : {NUM_WP{1'b0}};
  // The read data of four watchpoint slots, 0 above NUM_WP, so no index runs off the port.
  wire [     127:0] fv_wp_rdata_all = 128'(wp_rdata_i);
  wire [      31:0] fv_wp_read = fv_wp_rdata_all[32*fv_wp_num+:32];

  wire              fv_at_ctrl = fv_addr == 5'h00;
  wire              fv_at_status = fv_addr == 5'h01;
  wire              fv_at_cause = fv_addr == 5'h02;
  wire              fv_at_hit_ctrl = fv_addr == 5'h03;
  wire              fv_at_mbox_ctrl = fv_addr == 5'h04;
  wire              fv_at_mbox_data = fv_addr == 5'h05;
  wire              fv_at_hit_addr = fv_addr == 5'h06;
  wire              fv_at_hit_data = fv_addr == 5'h07;
  wire              fv_at_aux_addr = fv_addr == 5'h0F;
  wire              fv_at_aux_data = fv_addr == 5'h17;
  wire              fv_at_ident = fv_addr == 5'h1F;
  wire              fv_aux_access = ha_acc_valid_i && fv_at_aux_data;

  // Debug control: bit 3 (SBZ) is never stored; bits 0-2 and 4-5 are writable.
  localparam [5:0] FV_CTRL_WRITABLE = 6'b110111;
  reg [5:0] fv_ctrl_q;
  wire [5:0] fv_ctrl_d = (fv_wr && fv_at_ctrl) ? (ha_acc_wdata_i[5:0] & FV_CTRL_WRITABLE) :
      fv_ctrl_q;

  // Debug status sticky bits 7:4 (JTAG_LEN, JTAG_OVERRUN, SPI_FRAME, SPI_BUSY): set by
  // their event, W1C by a status write, the event winning over the clear.
  reg [3:0] fv_sticky_q;
  wire [3:0] fv_sticky_set = {ha_spi_refuse_i, sp_frame_err_i, js_overrun_i, js_len_err_i};
  wire [3:0] fv_sticky_clr = (fv_wr && fv_at_status) ? ha_acc_wdata_i[7:4] : 4'd0;
  wire [3:0] fv_sticky_d = fv_sticky_set | (fv_sticky_q & ~fv_sticky_clr);

  // Hit capture: the first capture event finding VALID = 0 loads the sampled cycle, the
  // recorded fires and the EXT bit; held until the release, which clears VALID. After a
  // release the held fields are not specified, so they are compared only while known
  // (from reset, where they are 0, and from a load).
  reg fv_cap_valid_q;
  reg fv_cap_known_q;
  reg [ADDR_W-1:0] fv_cap_addr_q;
  reg [DATA_W-1:0] fv_cap_data_q;
  reg [CTRL_W-1:0] fv_cap_ctrl_q;
  reg [NUM_WP-1:0] fv_cap_extern_q;
  reg [NUM_WP-1:0] fv_cap_wp_q;
  reg fv_cap_ext_q;
  wire fv_cap_load = hc_capture_i && !fv_cap_valid_q;

  // AUX_ADDR: INDEX and AUTOINC; INDEX steps by one, mod 256, after each AUX_DATA access.
  reg [7:0] fv_aux_index_q;
  reg fv_aux_autoinc_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_ctrl_q        <= 6'd0;
      fv_sticky_q      <= 4'd0;
      fv_cap_valid_q   <= 1'b0;
      fv_cap_known_q   <= 1'b1;
      fv_cap_addr_q    <= {ADDR_W{1'b0}};
      fv_cap_data_q    <= {DATA_W{1'b0}};
      fv_cap_ctrl_q    <= {CTRL_W{1'b0}};
      fv_cap_extern_q  <= {NUM_WP{1'b0}};
      fv_cap_wp_q      <= {NUM_WP{1'b0}};
      fv_cap_ext_q     <= 1'b0;
      fv_aux_index_q   <= 8'd0;
      fv_aux_autoinc_q <= 1'b0;
    end else begin
      fv_ctrl_q   <= fv_ctrl_d;
      fv_sticky_q <= fv_sticky_d;
      if (hc_release_i) begin
        fv_cap_valid_q <= 1'b0;
        fv_cap_known_q <= 1'b0;
      end else if (fv_cap_load) begin
        fv_cap_valid_q  <= 1'b1;
        fv_cap_known_q  <= 1'b1;
        fv_cap_addr_q   <= bs_addr_s1_i;
        fv_cap_data_q   <= bs_data_s1_i;
        fv_cap_ctrl_q   <= bs_ctrl_s1_i;
        fv_cap_extern_q <= bs_extern_s1_i;
        fv_cap_wp_q     <= hc_hit_i;
        fv_cap_ext_q    <= hc_ext_hit_i;
      end
      if (fv_wr && fv_at_aux_addr) begin
        fv_aux_index_q   <= ha_acc_wdata_i[7:0];
        fv_aux_autoinc_q <= ha_acc_wdata_i[31];
      end else if (fv_aux_access && fv_aux_autoinc_q) begin
        fv_aux_index_q <= fv_aux_index_q + 8'd1;
      end
    end
  end

  // Expected read data of each register, by the map; reserved bits 0.
  wire [31:0] fv_status = {
    24'd0, fv_sticky_q, hc_halted_i, !hc_intdis_i, fv_ctrl_q[1], hc_dbgack_i
  };
  wire [31:0] fv_cause = (32'(hc_mon_event_i) << 8) | (32'(hc_ext_cause_i) << 4) |
      (32'(hc_req_cause_i) << 3) | 32'(hc_wp_cause_i);
  wire [31:0] fv_hit_ctrl = (32'(fv_cap_valid_q) << 31) | (32'(fv_cap_ext_q) << 19) |
      (32'(fv_cap_wp_q) << 16) | (32'(fv_cap_extern_q) << 8) | 32'(fv_cap_ctrl_q);
  wire [31:0] fv_mbox_ctrl = {
    28'd0, mb_c2h_empty_read_i, mb_h2c_overflow_i, mb_c2h_full_i, mb_h2c_full_i
  };
  wire [31:0] fv_aux_addr = {fv_aux_autoinc_q, 23'd0, fv_aux_index_q};
  wire [31:0] fv_ident = (32'(EXT_BSCAN != 0) << 16) | (32'(NUM_WP) << 8) | 32'h02;

  // The strobes by the map.
  wire fv_cause_wr = fv_wr && fv_at_cause;
  wire [NUM_WP-1:0] fv_wp_clr = fv_cause_wr ? ha_acc_wdata_i[NUM_WP-1:0] : {NUM_WP{1'b0}};
  wire [NUM_WP-1:0] fv_mon_clr = fv_cause_wr ? ha_acc_wdata_i[8+:NUM_WP] : {NUM_WP{1'b0}};
  wire [1:0] fv_flag_clr = (fv_wr && fv_at_mbox_ctrl) ? ha_acc_wdata_i[3:2] : 2'd0;

  // Units strobed by this clock's access: at most one.
  wire fv_strobe_wp = dr_wp_wr_en_o != {NUM_WP{1'b0}};
  wire fv_strobe_mbox = dr_mb_push_o || dr_mb_pop_o || dr_mb_flag_clr_o != 2'd0;
  wire fv_strobe_halt = dr_wp_cause_clr_o != {NUM_WP{1'b0}} || dr_req_cause_clr_o ||
      dr_ext_cause_clr_o || dr_mon_clr_o != {NUM_WP{1'b0}};
  wire fv_strobe_ctrl = dr_ctrl_d_o != dr_ctrl_q_o;
  wire [2:0] fv_strobes = 3'(fv_strobe_wp) + 3'(fv_strobe_mbox) + 3'(fv_strobe_halt) +
      3'(fv_strobe_ctrl) + 3'(dr_aux_valid_o);

  // Values at the previous edge, for the covers.
  reg fv_started_q;
  reg fv_aux_access_prev_q;
  reg [7:0] fv_aux_index_prev_q;
  reg fv_sticky_race_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q          <= 1'b1;
    fv_aux_access_prev_q  <= fv_aux_access;
    fv_aux_index_prev_q   <= fv_aux_index_q;
    fv_sticky_race_prev_q <= (fv_sticky_set & fv_sticky_clr) != 4'd0;
  end
  wire fv_live = fv_started_q && rst_ni;

  // Assumptions: power-on, rst_ni is low on the first clock (no initial values); a
  // capture event and a release never meet on one edge (a capture sets a cause, MON or
  // EXT bit, so some bit is set after it; proved in iw_halt_ctrl_fv). Every other input
  // is free: the access, the events, the halt and mailbox state, the sample and the
  // watchpoint and auxiliary read data.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
    fv_m_capture_not_release : assume (!(hc_capture_i && hc_release_i));
  end

  // Concurrent twins in iw_dbg_regs_chk: a_reserved_reads_zero, a_reserved_write_ignored,
  // a_no_strobe_without_access, a_one_unit_strobed, a_wp_write_decoded, a_wp_write_one_hot,
  // a_wp_sel, a_wp_wdata, a_wp_read, a_push_from_data_write, a_pop_from_data_read,
  // a_mb_wdata, a_flag_clr_exact, a_wp_cause_clr_exact, a_req_cause_clr_exact,
  // a_ext_clr_from_cause, a_mon_clr_exact, a_ctrl_*, a_sbz_*, a_status_read, a_sticky_*,
  // a_cause_read, a_capture_*, a_hit_*_read, a_mbox_ctrl_read, a_mbox_data_read,
  // a_aux_*, a_ident_read.
  always @(*) begin
    if (fv_live) begin
      // Reserved addresses read 0; a write there strobes nothing (the strobe decodes
      // below) and changes no state (the shadow-model equalities below).
      if (fv_rd && fv_reserved) begin
        fv_a_reserved_reads_zero : assert (dr_rdata_o == 32'd0);
      end
      if (fv_wr && fv_reserved) begin
        fv_a_reserved_write_ignored : assert (fv_strobes == 3'd0 && dr_ctrl_d_o == dr_ctrl_q_o);
      end
      // No side effect without an access; at most one unit strobed per access.
      if (!ha_acc_valid_i) begin
        fv_a_no_strobe_without_access : assert (fv_strobes == 3'd0);
      end
      fv_a_one_unit_strobed : assert (fv_strobes <= 3'd1);
      // Watchpoint registers (indices 0 to 6, PASS included): one enable, the index and
      // the data; the read is the addressed watchpoint's.
      fv_a_wp_wr_en : assert (dr_wp_wr_en_o == (fv_wr ? fv_wp_onehot : {NUM_WP{1'b0}}));
      if (fv_wp_addr) begin
        fv_a_wp_sel : assert (dr_wp_sel_o == fv_index);
      end
      if (fv_strobe_wp) begin
        fv_a_wp_wdata : assert (dr_wp_wdata_o == ha_acc_wdata_i);
      end
      if (fv_rd && fv_wp_addr) begin
        fv_a_wp_read : assert (dr_rdata_o == fv_wp_read);
      end
      // Mailbox: a data write pushes, a data read pops, control bits 3:2 are W1C.
      fv_a_mb_push : assert (dr_mb_push_o == (fv_wr && fv_at_mbox_data));
      fv_a_mb_pop : assert (dr_mb_pop_o == (fv_rd && fv_at_mbox_data));
      if (dr_mb_push_o) begin
        fv_a_mb_wdata : assert (dr_mb_wdata_o == ha_acc_wdata_i);
      end
      fv_a_mb_flag_clr : assert (dr_mb_flag_clr_o == fv_flag_clr);
      // Halt cause W1C strobes: WPn at bits NUM_WP-1:0, REQ 3, EXT 4, MONn at 8 up.
      fv_a_wp_cause_clr : assert (dr_wp_cause_clr_o == fv_wp_clr);
      fv_a_req_cause_clr : assert (dr_req_cause_clr_o == (fv_cause_wr && ha_acc_wdata_i[3]));
      fv_a_ext_cause_clr : assert (dr_ext_cause_clr_o == (fv_cause_wr && ha_acc_wdata_i[4]));
      fv_a_mon_clr : assert (dr_mon_clr_o == fv_mon_clr);
      // Debug control: value before and after the edge; SBZ never stored, reads 0.
      fv_a_ctrl_q : assert (dr_ctrl_q_o == fv_ctrl_q);
      fv_a_ctrl_d : assert (dr_ctrl_d_o == fv_ctrl_d);
      if (fv_rd && fv_at_ctrl) begin
        fv_a_ctrl_read : assert (dr_rdata_o == 32'(fv_ctrl_q));
        fv_a_sbz_reads_zero : assert (!dr_rdata_o[3]);
      end
      // Status, cause, mailbox control and data reads.
      if (fv_rd && fv_at_status) begin
        fv_a_status_read : assert (dr_rdata_o == fv_status);
      end
      if (fv_rd && fv_at_cause) begin
        fv_a_cause_read : assert (dr_rdata_o == fv_cause);
      end
      if (fv_rd && fv_at_mbox_ctrl) begin
        fv_a_mbox_ctrl_read : assert (dr_rdata_o == fv_mbox_ctrl);
      end
      if (fv_rd && fv_at_mbox_data) begin
        fv_a_mbox_data_read : assert (dr_rdata_o == mb_c2h_data_i);
      end
      // Hit capture reads: VALID always; the fields while the shadow knows them.
      if (fv_rd && fv_at_hit_ctrl) begin
        fv_a_hit_valid_read : assert (dr_rdata_o[31] == fv_cap_valid_q);
      end
      if (fv_rd && fv_at_hit_ctrl && fv_cap_known_q) begin
        fv_a_hit_ctrl_read : assert (dr_rdata_o == fv_hit_ctrl);
      end
      if (fv_rd && fv_at_hit_addr && fv_cap_known_q) begin
        fv_a_hit_addr_read : assert (dr_rdata_o == 32'(fv_cap_addr_q));
      end
      if (fv_rd && fv_at_hit_data && fv_cap_known_q) begin
        fv_a_hit_data_read : assert (dr_rdata_o == 32'(fv_cap_data_q));
      end
      // AUX_ADDR: INDEX on the port, the read, AUTOINC mod 256 after each AUX_DATA access.
      fv_a_aux_addr_out : assert (dr_aux_addr_o == fv_aux_index_q);
      if (fv_rd && fv_at_aux_addr) begin
        fv_a_aux_addr_read : assert (dr_rdata_o == fv_aux_addr);
      end
      // AUX_DATA: exactly the AUX_DATA accesses are aux_valid cycles; a write carries its
      // data; a read returns aux_rdata_i as it stands on the access edge.
      fv_a_aux_valid : assert (dr_aux_valid_o == fv_aux_access);
      if (dr_aux_valid_o) begin
        fv_a_aux_write : assert (dr_aux_write_o == ha_acc_write_i);
      end
      if (dr_aux_valid_o && dr_aux_write_o) begin
        fv_a_aux_wdata : assert (dr_aux_wdata_o == ha_acc_wdata_i);
      end
      if (fv_rd && fv_at_aux_data) begin
        fv_a_aux_read : assert (dr_rdata_o == aux_rdata_i);
      end
      // Identification: version 0x02, NUM_WP, EXT_BSCAN.
      if (fv_rd && fv_at_ident) begin
        fv_a_ident_read : assert (dr_rdata_o == fv_ident);
      end
    end
  end

  // Reachability: a reserved read, a watchpoint PASS write and read, a sticky set meeting
  // its clear, a capture and its release, AUTOINC across 0xFF, an AUX_DATA read and write,
  // and a W1C of every cause bit.
  always @(*) begin
    fv_c_pass_write :
    cover (fv_live && fv_wr && fv_wp_addr && fv_index == 3'd6 && fv_wp_num == 2'(NUM_WP - 1));
    fv_c_pass_read : cover (fv_live && fv_rd && fv_wp_addr && fv_index == 3'd6);
    fv_c_sticky_event_wins : cover (fv_live && fv_sticky_race_prev_q && fv_sticky_q != 4'd0);
    fv_c_capture : cover (fv_live && fv_cap_valid_q && fv_rd && fv_at_hit_ctrl);
    fv_c_release : cover (fv_live && hc_release_i && fv_cap_valid_q);
    fv_c_aux_wrap :
    cover (fv_live && fv_aux_access_prev_q && fv_aux_index_prev_q == 8'hFF &&
           fv_aux_index_q == 8'h00);
    fv_c_aux_read : cover (fv_live && fv_rd && fv_at_aux_data && aux_rdata_i != 32'd0);
    fv_c_aux_write : cover (fv_live && fv_wr && fv_at_aux_data);
    fv_c_cause_clear_all :
    cover (fv_live && fv_cause_wr && dr_wp_cause_clr_o == {NUM_WP{1'b1}} && dr_req_cause_clr_o &&
           dr_ext_cause_clr_o && dr_mon_clr_o == {NUM_WP{1'b1}});
    fv_c_ident_read : cover (fv_live && fv_rd && fv_at_ident);
  end

  // With three watchpoints every address is a register: no reserved address is left.
  generate
    if (NUM_WP < IW_WP_MAX) begin : g_reserved_cover
      always @(*) begin
        fv_c_reserved_read : cover (fv_live && fv_rd && fv_reserved);
      end
    end
  endgenerate

endmodule
