// imp_trace register file: decodes the 8-bit register map of the register port, holds
// the configuration, qualifier, trigger select and sticky status registers, registers
// the CONTROL commands for the capture step and reads every register from flops.
module it_regs #(
    parameter integer DEPTH   = 2048,
    parameter integer SEG_MAX = 8,
    parameter integer TS_W    = 8
) (
    input  wire                  clk_i,
    input  wire                  rst_ni,
    // Register port: one access per clock, read data answered in the same clock
    input  wire                  reg_valid_i,
    input  wire                  reg_write_i,
    input  wire [           7:0] reg_addr_i,
    input  wire [          31:0] reg_wdata_i,
    output reg  [          31:0] reg_rdata_o,
    // Capture state and its events of this edge
    input  wire [           2:0] cp_state_i,
    input  wire [           3:0] cp_cur_seg_i,
    input  wire                  cp_cfg_err_i,
    input  wire                  cp_missed_i,
    // Segment table, 16 bits per field and segment
    input  wire [   SEG_MAX-1:0] cp_tb_closed_i,
    input  wire [   SEG_MAX-1:0] cp_tb_triggered_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_trig_off_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_pre_valid_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_post_done_i,
    // Read window
    input  wire                  ro_ready_i,
    input  wire                  ro_end_i,
    input  wire [           3:0] ro_ptr_seg_i,
    input  wire [          15:0] ro_ptr_index_i,
    input  wire [          31:0] ro_word_i,
    // ARM written on this access edge (the capture registers its configuration check on
    // this edge; the ARM's step, the next, copies the configuration), and the other
    // commands for the capture step of the slot sampled on it
    output wire                  rg_arm_wr_o,
    output reg                   rg_cmd_stop_o,
    output reg                   rg_cmd_rearm_o,
    output reg                   rg_cmd_trig_o,
    // Configuration, copied by the capture in an accepted ARM's step
    output reg  [           3:0] rg_seg_log2_o,
    output reg                   rg_ring_o,
    output reg  [          15:0] rg_pre_o,
    output reg  [          15:0] rg_post_o,
    // Trigger select and qualifier
    output reg  [           4:0] rg_trig_sel_o,
    output reg                   rg_qual_all_o,
    output reg  [           4:0] rg_qual_c_value_o,
    output reg  [           4:0] rg_qual_c_mask_o,
    output reg  [          31:0] rg_qual_addr_o,
    output reg  [          31:0] rg_qual_addr_mask_o,
    // Read pointer write and window pop, on this access edge
    output wire                  rg_ptr_wr_o,
    output wire [           3:0] rg_ptr_seg_o,
    output wire [          15:0] rg_ptr_index_o,
    output wire                  rg_pop_o
);
  `include "imp_trace_defs.vh"

  localparam integer RG_DEPTH_LOG2_VALUE = $clog2(DEPTH);
  localparam integer RG_SEG_LOG2_VALUE = $clog2(SEG_MAX);
  localparam [4:0] RG_DEPTH_LOG2 = RG_DEPTH_LOG2_VALUE[4:0];
  localparam [2:0] RG_SEG_LOG2 = RG_SEG_LOG2_VALUE[2:0];
  localparam [4:0] RG_TS_W = TS_W[4:0];
  localparam [31:0] RG_ID = {3'd0, RG_TS_W, 5'd0, RG_SEG_LOG2, 3'd0, RG_DEPTH_LOG2, IT_VERSION};
  localparam [31:0] RG_QUAL_CTRL_RESET = 32'h0000_0001;

  wire rg_wr = reg_valid_i & reg_write_i;
  wire rg_rd = reg_valid_i & ~reg_write_i;
  // Segment table entry and word addressed by a table access.
  wire rg_table_hit = reg_addr_i[7:5] == IT_ADDR_TABLE_TOP;
  wire [IT_SEG_W-1:0] rg_table_seg = reg_addr_i[4:1];
  wire rg_table_word1 = reg_addr_i[0];

  reg rg_cfg_err_q;
  reg rg_missed_q;
  reg [31:0] rg_status;
  reg [31:0] rg_qual_ctrl;
  reg [31:0] rg_table_word;
  reg [31:0] rg_config_word;
  reg [31:0] rg_ptr_word;
  integer seg;

  // CONTROL: only the first of ARM, STOP, REARM, TRIG acts; the command is held for
  // the one clock in which the capture step of the slot sampled on this edge runs.
  wire rg_ctl_wr = rg_wr & (reg_addr_i == IT_ADDR_CONTROL);
  wire rg_arm_d = rg_ctl_wr & reg_wdata_i[IT_CTL_ARM];
  wire rg_stop_d = rg_ctl_wr & ~reg_wdata_i[IT_CTL_ARM] & reg_wdata_i[IT_CTL_STOP];
  wire rg_rearm_d = rg_ctl_wr & ~reg_wdata_i[IT_CTL_ARM] & ~reg_wdata_i[IT_CTL_STOP] &
      reg_wdata_i[IT_CTL_REARM];
  wire rg_trig_d = rg_ctl_wr & ~reg_wdata_i[IT_CTL_ARM] & ~reg_wdata_i[IT_CTL_STOP] &
      ~reg_wdata_i[IT_CTL_REARM] & reg_wdata_i[IT_CTL_TRIG];
  wire rg_status_wr = rg_wr & (reg_addr_i == IT_ADDR_STATUS);
  wire rg_cfg_err_clr = rg_status_wr & reg_wdata_i[IT_STAT_CFG_ERR];
  wire rg_missed_clr = rg_status_wr & reg_wdata_i[IT_STAT_MISSED];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rg_cmd_stop_o  <= 1'b0;
      rg_cmd_rearm_o <= 1'b0;
      rg_cmd_trig_o  <= 1'b0;
    end else begin
      rg_cmd_stop_o  <= rg_stop_d;
      rg_cmd_rearm_o <= rg_rearm_d;
      rg_cmd_trig_o  <= rg_trig_d;
    end
  end

  // Read-write registers; reserved bits are not stored.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rg_seg_log2_o       <= {IT_CFG_SEG_LOG2_W{1'b0}};
      rg_ring_o           <= 1'b0;
      rg_pre_o            <= {IT_CNT_W{1'b0}};
      rg_post_o           <= {IT_CNT_W{1'b0}};
      rg_trig_sel_o       <= {IT_TRIG_SRC_W{1'b0}};
      rg_qual_all_o       <= RG_QUAL_CTRL_RESET[IT_QUAL_ALL];
      rg_qual_c_value_o   <= {IT_C_W{1'b0}};
      rg_qual_c_mask_o    <= {IT_C_W{1'b0}};
      rg_qual_addr_o      <= {IT_A_W{1'b0}};
      rg_qual_addr_mask_o <= {IT_A_W{1'b0}};
    end else if (rg_wr) begin
      case (reg_addr_i)
        IT_ADDR_CONFIG: begin
          rg_seg_log2_o <= reg_wdata_i[IT_CFG_SEG_LOG2_LSB+:IT_CFG_SEG_LOG2_W];
          rg_ring_o     <= reg_wdata_i[IT_CFG_RING];
        end
        IT_ADDR_PRE:            rg_pre_o <= reg_wdata_i[IT_CNT_W-1:0];
        IT_ADDR_POST:           rg_post_o <= reg_wdata_i[IT_CNT_W-1:0];
        IT_ADDR_TRIG_SEL:       rg_trig_sel_o <= reg_wdata_i[IT_TRIG_SRC_W-1:0];
        IT_ADDR_QUAL_CTRL: begin
          rg_qual_all_o     <= reg_wdata_i[IT_QUAL_ALL];
          rg_qual_c_value_o <= reg_wdata_i[IT_QUAL_C_VALUE_LSB+:IT_C_W];
          rg_qual_c_mask_o  <= reg_wdata_i[IT_QUAL_C_MASK_LSB+:IT_C_W];
        end
        IT_ADDR_QUAL_ADDR:      rg_qual_addr_o <= reg_wdata_i;
        IT_ADDR_QUAL_ADDR_MASK: rg_qual_addr_mask_o <= reg_wdata_i;
        default:                ;
      endcase
    end
  end

  // Sticky status flags: an event on the edge of a write-one-to-clear wins.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rg_cfg_err_q <= 1'b0;
      rg_missed_q  <= 1'b0;
    end else begin
      rg_cfg_err_q <= cp_cfg_err_i | (rg_cfg_err_q & ~rg_cfg_err_clr);
      rg_missed_q  <= cp_missed_i | (rg_missed_q & ~rg_missed_clr);
    end
  end

  // Read side: every source is a flop and the mux is selected by the address alone, so
  // the answer does not wait for the host's access decodes (valid, write), which arrive
  // late in the clock; only the pop is qualified by them.
  always @(*) begin
    rg_status                                 = 32'd0;
    rg_status[IT_STAT_STATE_LSB+:IT_STATE_W]  = cp_state_i;
    rg_status[IT_STAT_CFG_ERR]                = rg_cfg_err_q;
    rg_status[IT_STAT_MISSED]                 = rg_missed_q;
    rg_status[IT_STAT_RD_READY]               = ro_ready_i;
    rg_status[IT_STAT_RD_END]                 = ro_end_i;
    rg_status[IT_STAT_CUR_SEG_LSB+:IT_SEG_W]  = cp_cur_seg_i;
    rg_status[IT_STAT_CLOSED_LSB+:SEG_MAX]    = cp_tb_closed_i;

    rg_qual_ctrl                              = 32'd0;
    rg_qual_ctrl[IT_QUAL_ALL]                 = rg_qual_all_o;
    rg_qual_ctrl[IT_QUAL_C_VALUE_LSB+:IT_C_W] = rg_qual_c_value_o;
    rg_qual_ctrl[IT_QUAL_C_MASK_LSB+:IT_C_W]  = rg_qual_c_mask_o;

    rg_table_word                             = 32'd0;
    for (seg = 0; seg < SEG_MAX; seg = seg + 1) begin
      if (rg_table_seg == seg[IT_SEG_W-1:0]) begin
        if (rg_table_word1) begin
          rg_table_word[IT_SEG1_PRE_VALID_LSB+:IT_CNT_W] = cp_tb_pre_valid_i[seg*IT_CNT_W+:IT_CNT_W];
          rg_table_word[IT_CNT_W-1:0] = cp_tb_post_done_i[seg*IT_CNT_W+:IT_CNT_W];
        end else begin
          rg_table_word[IT_SEG0_CLOSED]    = cp_tb_closed_i[seg];
          rg_table_word[IT_SEG0_TRIGGERED] = cp_tb_triggered_i[seg];
          rg_table_word[IT_CNT_W-1:0]      = cp_tb_trig_off_i[seg*IT_CNT_W+:IT_CNT_W];
        end
      end
    end

    rg_config_word                                         = 32'd0;
    rg_config_word[IT_CFG_SEG_LOG2_LSB+:IT_CFG_SEG_LOG2_W] = rg_seg_log2_o;
    rg_config_word[IT_CFG_RING]                            = rg_ring_o;

    rg_ptr_word                                            = 32'd0;
    rg_ptr_word[IT_PTR_INDEX_LSB+:IT_CNT_W]                = ro_ptr_index_i;
    rg_ptr_word[IT_PTR_SEG_LSB+:IT_SEG_W]                  = ro_ptr_seg_i;

    case (reg_addr_i)
      IT_ADDR_CONFIG: reg_rdata_o = rg_config_word;
      IT_ADDR_STATUS: reg_rdata_o = rg_status;
      IT_ADDR_PRE: reg_rdata_o = {16'd0, rg_pre_o};
      IT_ADDR_POST: reg_rdata_o = {16'd0, rg_post_o};
      IT_ADDR_TRIG_SEL: reg_rdata_o = {27'd0, rg_trig_sel_o};
      IT_ADDR_QUAL_CTRL: reg_rdata_o = rg_qual_ctrl;
      IT_ADDR_QUAL_ADDR: reg_rdata_o = rg_qual_addr_o;
      IT_ADDR_QUAL_ADDR_MASK: reg_rdata_o = rg_qual_addr_mask_o;
      IT_ADDR_ID: reg_rdata_o = RG_ID;
      IT_ADDR_RD_PTR: reg_rdata_o = rg_ptr_word;
      IT_ADDR_RD_DATA: reg_rdata_o = ro_word_i;
      default: reg_rdata_o = rg_table_hit ? rg_table_word : 32'd0;
    endcase
  end

  assign rg_arm_wr_o    = rg_arm_d;
  assign rg_ptr_wr_o    = rg_wr & (reg_addr_i == IT_ADDR_RD_PTR);
  assign rg_ptr_seg_o   = reg_wdata_i[IT_PTR_SEG_LSB+:IT_SEG_W];
  assign rg_ptr_index_o = reg_wdata_i[IT_PTR_INDEX_LSB+:IT_CNT_W];
  assign rg_pop_o       = rg_rd & (reg_addr_i == IT_ADDR_RD_DATA);

endmodule
