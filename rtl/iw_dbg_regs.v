// imp-watch debug register file: decodes the 5-bit register map for the arbitrated
// host access, holds the debug control, sticky status, hit capture and AUX_ADDR
// registers, and turns accesses into strobes for the watchpoints, the halt control, the
// mailbox and the auxiliary register port.
module iw_dbg_regs #(
    parameter integer NUM_WP    = 2,
    parameter integer ADDR_W    = 32,
    parameter integer DATA_W    = 32,
    parameter integer CTRL_W    = 5,
    parameter integer EXT_BSCAN = 0
) (
    input  wire                 clk_i,
    input  wire                 rst_ni,
    // Arbitrated host access
    input  wire                 ha_acc_valid_i,
    input  wire                 ha_acc_write_i,
    input  wire [          4:0] ha_acc_addr_i,
    input  wire [         31:0] ha_acc_wdata_i,
    // Error events for the sticky status flags
    input  wire                 js_len_err_i,
    input  wire                 js_overrun_i,
    input  wire                 sp_frame_err_i,
    input  wire                 ha_spi_refuse_i,
    // Halt state
    input  wire [   NUM_WP-1:0] hc_wp_cause_i,
    input  wire                 hc_req_cause_i,
    input  wire                 hc_ext_cause_i,
    input  wire [   NUM_WP-1:0] hc_mon_event_i,
    input  wire                 hc_halted_i,
    input  wire                 hc_dbgack_i,
    input  wire                 hc_intdis_i,
    input  wire                 hc_capture_i,
    input  wire                 hc_release_i,
    input  wire [   NUM_WP-1:0] hc_hit_i,
    input  wire                 hc_ext_hit_i,
    // Sampled bus cycle, for the hit capture
    input  wire [   ADDR_W-1:0] bs_addr_s1_i,
    input  wire [   DATA_W-1:0] bs_data_s1_i,
    input  wire [   CTRL_W-1:0] bs_ctrl_s1_i,
    input  wire [   NUM_WP-1:0] bs_extern_s1_i,
    // Watchpoint read data, 32 bits per watchpoint
    input  wire [NUM_WP*32-1:0] wp_rdata_i,
    // Mailbox state
    input  wire                 mb_h2c_full_i,
    input  wire                 mb_c2h_full_i,
    input  wire                 mb_h2c_overflow_i,
    input  wire                 mb_c2h_empty_read_i,
    input  wire [         31:0] mb_c2h_data_i,
    // Auxiliary port read data, sampled on the access edge
    input  wire [         31:0] aux_rdata_i,
    // Read data of the addressed register, as it stands
    output reg  [         31:0] dr_rdata_o,
    // Debug control register and its next value
    output wire [          5:0] dr_ctrl_q_o,
    output reg  [          5:0] dr_ctrl_d_o,
    // Halt-cause write-one-to-clear strobes
    output reg  [   NUM_WP-1:0] dr_wp_cause_clr_o,
    output reg                  dr_req_cause_clr_o,
    output reg                  dr_ext_cause_clr_o,
    output reg  [   NUM_WP-1:0] dr_mon_clr_o,
    // Watchpoint register writes
    output wire [   NUM_WP-1:0] dr_wp_wr_en_o,
    output wire [          2:0] dr_wp_sel_o,
    output wire [         31:0] dr_wp_wdata_o,
    // Mailbox strobes
    output reg                  dr_mb_push_o,
    output reg                  dr_mb_pop_o,
    output wire [         31:0] dr_mb_wdata_o,
    output reg  [          1:0] dr_mb_flag_clr_o,
    // Auxiliary register port: the AUX_DATA access and the AUX_ADDR index
    output wire                 dr_aux_valid_o,
    output wire                 dr_aux_write_o,
    output wire [          7:0] dr_aux_addr_o,
    output wire [         31:0] dr_aux_wdata_o
);
  `include "imp_watch_defs.vh"

  // Sticky status flags occupy status bits 7:4, in event order LEN, OVERRUN, FRAME, BUSY.
  localparam integer DR_STICKY_W = IW_STAT_SPI_BUSY - IW_STAT_JTAG_LEN + 1;
  // Identification fields.
  localparam integer DR_VERSION_W = 8;
  localparam integer DR_IDENT_NUM_WP_W = 4;
  localparam [DR_IDENT_NUM_WP_W-1:0] DR_IDENT_NUM_WP = NUM_WP[DR_IDENT_NUM_WP_W-1:0];
  localparam DR_IDENT_EXT_BSCAN = EXT_BSCAN != 0;
  // Watchpoint n owns the block of eight addresses whose upper bits are n + 1.
  localparam integer DR_WP_BLOCK_W = IW_ADDR_W - IW_WP_SEL_W;
  // Mailbox flag-clear strobe bits.
  localparam integer DR_MB_CLR_H2C_OVERFLOW = 0;
  localparam integer DR_MB_CLR_C2H_EMPTY_READ = 1;

  wire              dr_wr = ha_acc_valid_i & ha_acc_write_i;
  wire              dr_rd = ha_acc_valid_i & ~ha_acc_write_i;

  // Address decode of the watchpoint windows: indices 0 to 6 of each implemented
  // block; index 7 holds the global AUX_ADDR, AUX_DATA and identification registers,
  // and the blocks of absent watchpoints are reserved apart from those.
  wire [NUM_WP-1:0] dr_wp_win;

  genvar wp_index;
  generate
    for (wp_index = 0; wp_index < NUM_WP; wp_index = wp_index + 1) begin : g_wp_win
      localparam [DR_WP_BLOCK_W-1:0] DR_WP_BLOCK = wp_index + 1;
      assign dr_wp_win[wp_index] = (ha_acc_addr_i[IW_ADDR_W-1:IW_WP_SEL_W] == DR_WP_BLOCK) &&
          (ha_acc_addr_i[IW_WP_SEL_W-1:0] <= IW_WPR_PASS);
    end
  endgenerate

  assign dr_wp_wr_en_o = dr_wr ? dr_wp_win : {NUM_WP{1'b0}};
  assign dr_wp_sel_o   = ha_acc_addr_i[IW_WP_SEL_W-1:0];
  assign dr_wp_wdata_o = ha_acc_wdata_i;
  assign dr_mb_wdata_o = ha_acc_wdata_i;

  // Debug control. SBZ is never stored, so it reads 0. The next value goes to the
  // halt control so that REQ, DBGACK and INTDIS follow the write on the same edge.
  reg [IW_CTRL_W-1:0] dr_ctrl_q;

  always @(*) begin
    dr_ctrl_d_o = dr_ctrl_q;
    if (dr_wr && ha_acc_addr_i == IW_ADDR_CTRL) begin
      dr_ctrl_d_o = ha_acc_wdata_i[IW_CTRL_W-1:0] & IW_CTRL_WRITABLE;
    end
  end

  assign dr_ctrl_q_o = dr_ctrl_q;

  // Sticky status flags: an event sets, a written 1 clears, the event wins.
  reg  [DR_STICKY_W-1:0] dr_sticky_q;
  reg  [DR_STICKY_W-1:0] dr_sticky_d;
  wire [DR_STICKY_W-1:0] dr_sticky_set;

  assign dr_sticky_set = {ha_spi_refuse_i, sp_frame_err_i, js_overrun_i, js_len_err_i};

  always @(*) begin
    dr_sticky_d = dr_sticky_q;
    if (dr_wr && ha_acc_addr_i == IW_ADDR_STATUS) begin
      dr_sticky_d = dr_sticky_q & ~ha_acc_wdata_i[IW_STAT_JTAG_LEN+:DR_STICKY_W];
    end
    dr_sticky_d = dr_sticky_d | dr_sticky_set;
  end

  // Halt-cause clears, one strobe per written 1 of an implemented bit.
  always @(*) begin
    dr_wp_cause_clr_o  = {NUM_WP{1'b0}};
    dr_req_cause_clr_o = 1'b0;
    dr_ext_cause_clr_o = 1'b0;
    dr_mon_clr_o       = {NUM_WP{1'b0}};
    if (dr_wr && ha_acc_addr_i == IW_ADDR_CAUSE) begin
      dr_wp_cause_clr_o  = ha_acc_wdata_i[IW_CAUSE_WP_LSB+:NUM_WP];
      dr_req_cause_clr_o = ha_acc_wdata_i[IW_CAUSE_REQ];
      dr_ext_cause_clr_o = ha_acc_wdata_i[IW_CAUSE_EXT];
      dr_mon_clr_o       = ha_acc_wdata_i[IW_CAUSE_MON_LSB+:NUM_WP];
    end
  end

  // Mailbox: data writes push, data reads pop, control writes clear the sticky flags.
  always @(*) begin
    dr_mb_push_o     = 1'b0;
    dr_mb_pop_o      = 1'b0;
    dr_mb_flag_clr_o = 2'b00;
    if (ha_acc_addr_i == IW_ADDR_MBOX_DATA) begin
      dr_mb_push_o = dr_wr;
      dr_mb_pop_o  = dr_rd;
    end
    if (dr_wr && ha_acc_addr_i == IW_ADDR_MBOX_CTRL) begin
      dr_mb_flag_clr_o[DR_MB_CLR_H2C_OVERFLOW]   = ha_acc_wdata_i[IW_MBOX_H2C_OVERFLOW];
      dr_mb_flag_clr_o[DR_MB_CLR_C2H_EMPTY_READ] = ha_acc_wdata_i[IW_MBOX_C2H_EMPTY_READ];
    end
  end

  // Auxiliary register port. An AUX_DATA access is passed out on the cycle the register
  // file performs it, so the port's strobes are decodes of the arbitrated access (itself
  // a decode of flops) and the read data is taken on the same edge, with no wait state.
  // Write and write data follow the access and mean something only with valid, which
  // keeps the valid decode off their path. The index is a flop; with AUTOINC it steps
  // after each AUX_DATA access.
  reg  [IW_AUX_INDEX_W-1:0] dr_aux_index_q;
  reg                       dr_aux_autoinc_q;
  wire                      dr_aux_access = ha_acc_valid_i && ha_acc_addr_i == IW_ADDR_AUX_DATA;
  wire                      dr_aux_addr_wr = dr_wr && ha_acc_addr_i == IW_ADDR_AUX_ADDR;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_aux_index_q   <= {IW_AUX_INDEX_W{1'b0}};
      dr_aux_autoinc_q <= 1'b0;
    end else if (dr_aux_addr_wr) begin
      dr_aux_index_q   <= ha_acc_wdata_i[IW_AUX_INDEX_W-1:0];
      dr_aux_autoinc_q <= ha_acc_wdata_i[IW_AUX_AUTOINC];
    end else if (dr_aux_access && dr_aux_autoinc_q) begin
      dr_aux_index_q <= dr_aux_index_q + {{(IW_AUX_INDEX_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign dr_aux_valid_o = dr_aux_access;
  assign dr_aux_write_o = ha_acc_write_i;
  assign dr_aux_addr_o  = dr_aux_index_q;
  assign dr_aux_wdata_o = ha_acc_wdata_i;

  // Hit capture: the first recorded event with VALID clear loads the sampled cycle;
  // the capture is held until the halt control reports every cause and MON bit clear.
  reg               dr_hit_valid_q;
  reg  [CTRL_W-1:0] dr_hit_ctrl_q;
  reg  [NUM_WP-1:0] dr_hit_extern_q;
  reg  [NUM_WP-1:0] dr_hit_wp_q;
  reg               dr_hit_ext_q;
  reg  [ADDR_W-1:0] dr_hit_addr_q;
  reg  [DATA_W-1:0] dr_hit_data_q;
  wire              dr_hit_load = hc_capture_i & ~dr_hit_valid_q & ~hc_release_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_ctrl_q       <= {IW_CTRL_W{1'b0}};
      dr_sticky_q     <= {DR_STICKY_W{1'b0}};
      dr_hit_valid_q  <= 1'b0;
      dr_hit_ctrl_q   <= {CTRL_W{1'b0}};
      dr_hit_extern_q <= {NUM_WP{1'b0}};
      dr_hit_wp_q     <= {NUM_WP{1'b0}};
      dr_hit_ext_q    <= 1'b0;
      dr_hit_addr_q   <= {ADDR_W{1'b0}};
      dr_hit_data_q   <= {DATA_W{1'b0}};
    end else begin
      dr_ctrl_q   <= dr_ctrl_d_o;
      dr_sticky_q <= dr_sticky_d;
      if (hc_release_i) begin
        dr_hit_valid_q <= 1'b0;
      end else if (dr_hit_load) begin
        dr_hit_valid_q <= 1'b1;
      end
      if (dr_hit_load) begin
        dr_hit_ctrl_q   <= bs_ctrl_s1_i;
        dr_hit_extern_q <= bs_extern_s1_i;
        dr_hit_wp_q     <= hc_hit_i;
        dr_hit_ext_q    <= hc_ext_hit_i;
        dr_hit_addr_q   <= bs_addr_s1_i;
        dr_hit_data_q   <= bs_data_s1_i;
      end
    end
  end

  // Read data: the addressed register, zero-extended; reserved addresses read 0.
  integer rd_index;

  always @(*) begin
    dr_rdata_o = {IW_REC_DATA_W{1'b0}};
    case (ha_acc_addr_i)
      IW_ADDR_CTRL: begin
        dr_rdata_o[IW_CTRL_W-1:0] = dr_ctrl_q;
      end
      IW_ADDR_STATUS: begin
        dr_rdata_o[IW_STAT_DBGACK]                = hc_dbgack_i;
        dr_rdata_o[IW_STAT_DBGRQ]                 = dr_ctrl_q[IW_CTRL_DBGRQ];
        dr_rdata_o[IW_STAT_IFEN]                  = ~hc_intdis_i;
        dr_rdata_o[IW_STAT_HALTED]                = hc_halted_i;
        dr_rdata_o[IW_STAT_JTAG_LEN+:DR_STICKY_W] = dr_sticky_q;
      end
      IW_ADDR_CAUSE: begin
        dr_rdata_o[IW_CAUSE_WP_LSB+:NUM_WP]  = hc_wp_cause_i;
        dr_rdata_o[IW_CAUSE_REQ]             = hc_req_cause_i;
        dr_rdata_o[IW_CAUSE_EXT]             = hc_ext_cause_i;
        dr_rdata_o[IW_CAUSE_MON_LSB+:NUM_WP] = hc_mon_event_i;
      end
      IW_ADDR_HIT_CTRL: begin
        dr_rdata_o[IW_HIT_CTRL_LSB+:CTRL_W]   = dr_hit_ctrl_q;
        dr_rdata_o[IW_HIT_EXTERN_LSB+:NUM_WP] = dr_hit_extern_q;
        dr_rdata_o[IW_HIT_WP_LSB+:NUM_WP]     = dr_hit_wp_q;
        dr_rdata_o[IW_HIT_EXT]                = dr_hit_ext_q;
        dr_rdata_o[IW_HIT_VALID]              = dr_hit_valid_q;
      end
      IW_ADDR_MBOX_CTRL: begin
        dr_rdata_o[IW_MBOX_H2C_FULL]       = mb_h2c_full_i;
        dr_rdata_o[IW_MBOX_C2H_FULL]       = mb_c2h_full_i;
        dr_rdata_o[IW_MBOX_H2C_OVERFLOW]   = mb_h2c_overflow_i;
        dr_rdata_o[IW_MBOX_C2H_EMPTY_READ] = mb_c2h_empty_read_i;
      end
      IW_ADDR_MBOX_DATA: begin
        dr_rdata_o = mb_c2h_data_i;
      end
      IW_ADDR_HIT_ADDR: begin
        dr_rdata_o[ADDR_W-1:0] = dr_hit_addr_q;
      end
      IW_ADDR_HIT_DATA: begin
        dr_rdata_o[DATA_W-1:0] = dr_hit_data_q;
      end
      IW_ADDR_AUX_ADDR: begin
        dr_rdata_o[IW_AUX_INDEX_W-1:0] = dr_aux_index_q;
        dr_rdata_o[IW_AUX_AUTOINC]     = dr_aux_autoinc_q;
      end
      IW_ADDR_AUX_DATA: begin
        dr_rdata_o = aux_rdata_i;
      end
      IW_ADDR_IDENT: begin
        dr_rdata_o[DR_VERSION_W-1:0]                       = IW_VERSION;
        dr_rdata_o[IW_IDENT_NUM_WP_LSB+:DR_IDENT_NUM_WP_W] = DR_IDENT_NUM_WP;
        dr_rdata_o[IW_IDENT_EXT_BSCAN]                     = DR_IDENT_EXT_BSCAN;
      end
      default: begin
        for (rd_index = 0; rd_index < NUM_WP; rd_index = rd_index + 1) begin
          if (dr_wp_win[rd_index]) begin
            dr_rdata_o = wp_rdata_i[rd_index*IW_REC_DATA_W+:IW_REC_DATA_W];
          end
        end
      end
    endcase
  end

endmodule
