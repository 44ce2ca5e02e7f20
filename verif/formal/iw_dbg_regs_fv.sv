// imp-watch formal wrapper for iw_dbg_regs: reserved addresses read 0 and write
// nothing, the W1C strobes and the sticky status flags (an event wins over a clear on
// the same edge), at most one unit strobed per access, and SBZ reads 0.
module iw_dbg_regs_fv #(
    parameter integer NUM_WP = 2,
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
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
    input wire [   NUM_WP-1:0] hc_mon_event_i,
    input wire                 hc_halted_i,
    input wire                 hc_dbgack_i,
    input wire                 hc_intdis_i,
    input wire                 hc_capture_i,
    input wire                 hc_release_i,
    input wire [   NUM_WP-1:0] hc_hit_i,
    input wire [   ADDR_W-1:0] bs_addr_s1_i,
    input wire [   DATA_W-1:0] bs_data_s1_i,
    input wire [   CTRL_W-1:0] bs_ctrl_s1_i,
    input wire [   NUM_WP-1:0] bs_extern_s1_i,
    input wire [NUM_WP*32-1:0] wp_rdata_i,
    input wire                 mb_h2c_full_i,
    input wire                 mb_c2h_full_i,
    input wire                 mb_h2c_overflow_i,
    input wire                 mb_c2h_empty_read_i,
    input wire [         31:0] mb_c2h_data_i
);
  `include "imp_watch_defs.vh"

  // Register map constants of the specification ("Register map").
  localparam [4:0] FV_WP_FIRST = 5'h08;
  localparam integer FV_WP_STRIDE = 8;
  localparam integer FV_STICKY_W = 4;
  localparam integer FV_UNIT_W = 5;

  wire [      31:0] dr_rdata_o;
  wire [       5:0] dr_ctrl_q_o;
  wire [       5:0] dr_ctrl_d_o;
  wire [NUM_WP-1:0] dr_wp_cause_clr_o;
  wire              dr_req_cause_clr_o;
  wire [NUM_WP-1:0] dr_mon_clr_o;
  wire [NUM_WP-1:0] dr_wp_wr_en_o;
  wire [       2:0] dr_wp_sel_o;
  wire [      31:0] dr_wp_wdata_o;
  wire              dr_mb_push_o;
  wire              dr_mb_pop_o;
  wire [      31:0] dr_mb_wdata_o;
  wire [       1:0] dr_mb_flag_clr_o;

  iw_dbg_regs #(
      .NUM_WP(NUM_WP),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .CTRL_W(CTRL_W)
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
      .hc_mon_event_i     (hc_mon_event_i),
      .hc_halted_i        (hc_halted_i),
      .hc_dbgack_i        (hc_dbgack_i),
      .hc_intdis_i        (hc_intdis_i),
      .hc_capture_i       (hc_capture_i),
      .hc_release_i       (hc_release_i),
      .hc_hit_i           (hc_hit_i),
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
      .dr_rdata_o         (dr_rdata_o),
      .dr_ctrl_q_o        (dr_ctrl_q_o),
      .dr_ctrl_d_o        (dr_ctrl_d_o),
      .dr_wp_cause_clr_o  (dr_wp_cause_clr_o),
      .dr_req_cause_clr_o (dr_req_cause_clr_o),
      .dr_mon_clr_o       (dr_mon_clr_o),
      .dr_wp_wr_en_o      (dr_wp_wr_en_o),
      .dr_wp_sel_o        (dr_wp_sel_o),
      .dr_wp_wdata_o      (dr_wp_wdata_o),
      .dr_mb_push_o       (dr_mb_push_o),
      .dr_mb_pop_o        (dr_mb_pop_o),
      .dr_mb_wdata_o      (dr_mb_wdata_o),
      .dr_mb_flag_clr_o   (dr_mb_flag_clr_o)
  );

  // The access decoded from the register map.
  wire                 fv_wr = ha_acc_valid_i && ha_acc_write_i;
  wire                 fv_rd = ha_acc_valid_i && !ha_acc_write_i;
  wire    [       4:0] fv_addr = ha_acc_addr_i;
  wire                 fv_at_ctrl = fv_addr == IW_ADDR_CTRL;
  wire                 fv_at_status = fv_addr == IW_ADDR_STATUS;
  wire                 fv_at_cause = fv_addr == IW_ADDR_CAUSE;
  wire                 fv_at_mbox_ctrl = fv_addr == IW_ADDR_MBOX_CTRL;
  wire                 fv_at_mbox_data = fv_addr == IW_ADDR_MBOX_DATA;

  // Watchpoint n's registers: 0x08 + 8n + index, index 0 to 5 (6 and 7 are reserved).
  reg     [NUM_WP-1:0] fv_at_wp;
  integer              wp_index;
  always @(*) begin
    for (wp_index = 0; wp_index < NUM_WP; wp_index = wp_index + 1) begin
      fv_at_wp[wp_index] = ({1'b0, fv_addr} >= {1'b0, FV_WP_FIRST} + 6'(FV_WP_STRIDE * wp_index)) &&
          ({1'b0, fv_addr} <= {1'b0, FV_WP_FIRST} + 6'(FV_WP_STRIDE * wp_index) +
           6'(IW_WPR_CTRL_MASK));
    end
  end
  // Reserved: none of 0x00 to 0x07, an implemented watchpoint register, or 0x1F.
  wire fv_reserved = (fv_addr >= FV_WP_FIRST) && (fv_at_wp == {NUM_WP{1'b0}}) &&
      (fv_addr != IW_ADDR_IDENT);

  // Any strobe out of the register file, and one bit per unit it can reach.
  wire fv_cause_strobe = (dr_wp_cause_clr_o != {NUM_WP{1'b0}}) || dr_req_cause_clr_o ||
      (dr_mon_clr_o != {NUM_WP{1'b0}});
  wire [FV_UNIT_W-1:0] fv_units = {
    dr_wp_wr_en_o != {NUM_WP{1'b0}},
    dr_mb_push_o,
    dr_mb_pop_o,
    dr_mb_flag_clr_o != 2'b00,
    fv_cause_strobe
  };

  reg [FV_STICKY_W-1:0] fv_sticky_q;
  reg [5:0] fv_ctrl_q;

  // Reference model of the debug control register and of the sticky flags (status bits
  // 7:4: JTAG_LEN, JTAG_OVERRUN, SPI_FRAME, SPI_BUSY): set by the event, cleared by a
  // written 1, the event winning over a clear on the same edge.
  wire [FV_STICKY_W-1:0] fv_sticky_set = {
    ha_spi_refuse_i, sp_frame_err_i, js_overrun_i, js_len_err_i
  };
  wire [FV_STICKY_W-1:0] fv_sticky_clr = (fv_wr && fv_at_status) ?
      ha_acc_wdata_i[IW_STAT_JTAG_LEN+:FV_STICKY_W] : {FV_STICKY_W{1'b0}};
  wire [5:0] fv_ctrl_next = (fv_wr && fv_at_ctrl) ? (ha_acc_wdata_i[5:0] & IW_CTRL_WRITABLE) :
      fv_ctrl_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_sticky_q <= {FV_STICKY_W{1'b0}};
      fv_ctrl_q   <= 6'd0;
    end else begin
      fv_sticky_q <= (fv_sticky_q & ~fv_sticky_clr) | fv_sticky_set;
      fv_ctrl_q   <= fv_ctrl_next;
    end
  end

  reg fv_started_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q <= 1'b1;
  end
  wire fv_live = fv_started_q && rst_ni;

  // Assumption: power-on, rst_ni is low on the first clock. Accesses, events, halt,
  // bus, watchpoint and mailbox state are free: the proof holds for any neighbours.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  wire [31:0] fv_status = {
    24'd0, fv_sticky_q, hc_halted_i, !hc_intdis_i, fv_ctrl_q[IW_CTRL_DBGRQ], hc_dbgack_i
  };

  // Concurrent twins in iw_dbg_regs_chk: g_sticky a_sticky_next (the state) and
  // a_sticky_read, a_reserved_reads_zero, a_reserved_no_strobe, a_reserved_ctrl_kept,
  // a_no_strobe_without_access, a_wp_cause_clr_strobe, a_req_cause_clr_strobe,
  // a_mon_clr_strobe, a_mb_flag_clr_strobe, a_status_read, a_one_unit_per_access,
  // a_wp_write_one_hot, a_wp_write_target, a_wp_write_sel, a_wp_write_data,
  // a_push_from_data_write, a_pop_from_data_read, a_push_data, a_sbz_never_stored,
  // a_sbz_reads_zero, a_ctrl_read, a_ctrl_next_lands (the state), a_ctrl_write_next
  // and a_ctrl_kept_without_write (the next value).
  genvar flag_index;
  generate
    for (flag_index = 0; flag_index < FV_STICKY_W; flag_index = flag_index + 1) begin : g_sticky
      always @(*) begin
        if (fv_live) begin
          // Each sticky flag holds the model's value: set by its event, kept until a 1 is
          // written to it, and an event on the clearing edge wins.
          fv_a_sticky_state : assert (u_dut.dr_sticky_q[flag_index] == fv_sticky_q[flag_index]);
          if (fv_at_status) begin
            fv_a_sticky_read :
            assert (dr_rdata_o[IW_STAT_JTAG_LEN+flag_index] == fv_sticky_q[flag_index]);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (fv_live) begin
      // Reserved addresses read 0 and write nothing.
      if (fv_reserved) begin
        fv_a_reserved_reads_zero : assert (dr_rdata_o == 32'd0);
        fv_a_reserved_no_strobe : assert (fv_units == {FV_UNIT_W{1'b0}});
        fv_a_reserved_ctrl_kept : assert (dr_ctrl_d_o == dr_ctrl_q_o);
      end
      // No access, no side effect.
      if (!ha_acc_valid_i) begin
        fv_a_no_strobe_without_access : assert (fv_units == {FV_UNIT_W{1'b0}});
      end
      // W1C strobes: a write to the halt cause or mailbox control register passes its
      // ones to the bits' owner; no other access clears anything.
      fv_a_wp_cause_clr :
      assert (dr_wp_cause_clr_o == ((fv_wr && fv_at_cause) ?
                                    ha_acc_wdata_i[IW_CAUSE_WP_LSB+:NUM_WP] : {NUM_WP{1'b0}}));
      fv_a_req_cause_clr :
      assert (dr_req_cause_clr_o == (fv_wr && fv_at_cause && ha_acc_wdata_i[IW_CAUSE_REQ]));
      fv_a_mon_clr :
      assert (dr_mon_clr_o == ((fv_wr && fv_at_cause) ?
                               ha_acc_wdata_i[IW_CAUSE_MON_LSB+:NUM_WP] : {NUM_WP{1'b0}}));
      fv_a_mb_flag_clr :
      assert (dr_mb_flag_clr_o == ((fv_wr && fv_at_mbox_ctrl) ?
                                   ha_acc_wdata_i[IW_MBOX_C2H_EMPTY_READ:IW_MBOX_H2C_OVERFLOW] :
                                   2'b00));
      // Status: the live bits and the sticky flags.
      if (fv_at_status) begin
        fv_a_status_read : assert (dr_rdata_o == fv_status);
      end
      // At most one unit strobed per access.
      fv_a_one_unit : assert ((fv_units & (fv_units - 1'b1)) == {FV_UNIT_W{1'b0}});
      // Watchpoint write enables: one-hot or zero, for a write to that watchpoint.
      fv_a_wp_wr_one_hot : assert ((dr_wp_wr_en_o & (dr_wp_wr_en_o - 1'b1)) == {NUM_WP{1'b0}});
      fv_a_wp_wr_decode : assert (dr_wp_wr_en_o == (fv_wr ? fv_at_wp : {NUM_WP{1'b0}}));
      if (dr_wp_wr_en_o != {NUM_WP{1'b0}}) begin
        fv_a_wp_wr_sel : assert (dr_wp_sel_o == fv_addr[2:0]);
        fv_a_wp_wr_data : assert (dr_wp_wdata_o == ha_acc_wdata_i);
      end
      // Mailbox push only on a write and pop only on a read of the data register.
      fv_a_push_decode : assert (dr_mb_push_o == (fv_wr && fv_at_mbox_data));
      fv_a_pop_decode : assert (dr_mb_pop_o == (fv_rd && fv_at_mbox_data));
      if (dr_mb_push_o) begin
        fv_a_push_data : assert (dr_mb_wdata_o == ha_acc_wdata_i);
      end
      // Debug control: SBZ is never stored and reads 0; a write lands masked.
      fv_a_sbz_never_stored : assert (!dr_ctrl_q_o[IW_CTRL_SBZ]);
      if (fv_at_ctrl) begin
        fv_a_sbz_reads_zero : assert (!dr_rdata_o[IW_CTRL_SBZ]);
        fv_a_ctrl_read : assert (dr_rdata_o == {26'd0, fv_ctrl_q});
      end
      fv_a_ctrl_state : assert (dr_ctrl_q_o == fv_ctrl_q);
      fv_a_ctrl_next : assert (dr_ctrl_d_o == fv_ctrl_next);
    end
  end

  // Reachability: an event winning over a clear of its flag, a flag cleared by a write,
  // a write to a reserved address, a write to the last watchpoint's control mask, and
  // a pop and a flag clear.
  always @(*) begin
    fv_c_event_wins :
    cover (fv_live && fv_wr && fv_at_status && ha_acc_wdata_i[IW_STAT_SPI_BUSY] &&
                             ha_spi_refuse_i && fv_sticky_q[FV_STICKY_W-1]);
    fv_c_flag_cleared :
    cover (fv_live && fv_wr && fv_at_status && ha_acc_wdata_i[IW_STAT_JTAG_LEN] &&
                               !js_len_err_i && fv_sticky_q[0]);
    fv_c_reserved_write : cover (fv_live && fv_wr && fv_reserved);
    fv_c_last_wp_write :
    cover (fv_live && dr_wp_wr_en_o[NUM_WP-1] && dr_wp_sel_o == IW_WPR_CTRL_MASK);
    fv_c_pop : cover (fv_live && dr_mb_pop_o);
    fv_c_flag_clr : cover (fv_live && dr_mb_flag_clr_o == 2'b11);
  end

endmodule
