// imp_trace readout: the read pointer (segment, index from the oldest entry) and its
// stale flag, the END check against the segment table, the RAM address of the entry,
// the one-entry window with its word index, and a fetch that takes only clocks the
// capture leaves free.
module it_readout #(
    parameter integer SEG_MAX = 8,
    parameter integer TS_W    = 8,
    parameter integer AW      = 11,
    parameter integer ENTRY_W = 78
) (
    input  wire                  clk_i,
    input  wire                  rst_ni,
    // Register accesses on this edge
    input  wire                  rg_ptr_wr_i,
    input  wire [           3:0] rg_ptr_seg_i,
    input  wire [          15:0] rg_ptr_index_i,
    input  wire                  rg_pop_i,
    // Segment table, the entries the previous capture step changed and those it cleared
    // by ARM or reopened, and the working segment count
    input  wire [   SEG_MAX-1:0] cp_tb_closed_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_trig_off_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_pre_valid_i,
    input  wire [SEG_MAX*16-1:0] cp_tb_post_done_i,
    input  wire [   SEG_MAX-1:0] cp_tb_touch_i,
    input  wire [   SEG_MAX-1:0] cp_tb_clear_i,
    input  wire [           3:0] cp_wk_seg_log2_i,
    // RAM port: the read enters the RAM input flops on this edge; RAM read data
    input  wire                  ar_rd_grant_i,
    input  wire [   ENTRY_W-1:0] ram_rdata_i,
    // Read request and its address (a flop)
    output wire                  ro_rd_req_o,
    output wire [        AW-1:0] ro_rd_addr_o,
    // Window state and the word a read of RD_DATA returns
    output wire                  ro_ready_o,
    output wire                  ro_end_o,
    output wire                  ro_held_o,
    output wire [           1:0] ro_word_idx_o,
    output wire [           3:0] ro_ptr_seg_o,
    output wire [          15:0] ro_ptr_index_o,
    output reg  [          31:0] ro_word_o,
    // The window's entry and the entry count of the pointer's segment, for the checkers
    output wire [   ENTRY_W-1:0] ro_entry_o,
    output wire [          16:0] ro_len_o
);
  `include "imp_trace_defs.vh"

  localparam integer RO_SEG_LOG2_MAX = $clog2(SEG_MAX);
  // Entry layout {A, D, C, delta, gap}, gap at bit 0.
  localparam integer RO_DELTA_LSB = 1;
  localparam integer RO_C_LSB = TS_W + 1;
  localparam integer RO_D_LSB = RO_C_LSB + IT_C_W;
  localparam integer RO_A_LSB = RO_D_LSB + IT_D_W;

  reg     [IT_SEG_W-1:0] ro_seg_q;
  reg     [IT_CNT_W-1:0] ro_index_q;
  // Binary as written: a one-hot recoding adds unreachable codes no branch was meant for.
  (* fsm_encoding = "none" *)
  reg     [         1:0] ro_word_q;
  reg                    ro_held_q;
  reg                    ro_end_q;
  // The pointer's segment was cleared or reopened since RD_PTR was written.
  reg                    ro_stale_q;
  // An RD_PTR write landed on the previous edge, the edge of the step a clear flag is of.
  reg                    ro_ptr_wr_q;
  reg                    ro_addr_ok_q;
  reg     [      AW-1:0] ro_addr_q;
  // Read in the RAM input flops (v1) and in the RAM (v2), for the current pointer.
  reg                    ro_rd_v1_q;
  reg                    ro_rd_v2_q;
  reg     [ ENTRY_W-1:0] ro_data_q;

  // Table entry of the pointer's segment; segments at or above SEG_MAX are never closed.
  reg                    ro_closed_sel;
  reg                    ro_touch_sel;
  reg                    ro_clear_sel;
  reg     [IT_CNT_W-1:0] ro_trig_off_sel;
  reg     [IT_CNT_W-1:0] ro_pre_valid_sel;
  reg     [IT_CNT_W-1:0] ro_post_done_sel;
  reg     [      AW-1:0] ro_off_mask;
  reg     [      AW-1:0] ro_base;
  // The offset is taken modulo the segment length, so only its low AW bits matter.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [IT_CNT_W-1:0] ro_entry_off;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                seg;
  integer                k;

  always @(*) begin
    ro_closed_sel    = 1'b0;
    ro_touch_sel     = 1'b0;
    ro_clear_sel     = 1'b0;
    ro_trig_off_sel  = {IT_CNT_W{1'b0}};
    ro_pre_valid_sel = {IT_CNT_W{1'b0}};
    ro_post_done_sel = {IT_CNT_W{1'b0}};
    for (seg = 0; seg < SEG_MAX; seg = seg + 1) begin
      if (ro_seg_q == seg[IT_SEG_W-1:0]) begin
        ro_closed_sel    = cp_tb_closed_i[seg];
        ro_touch_sel     = cp_tb_touch_i[seg];
        ro_clear_sel     = cp_tb_clear_i[seg];
        ro_trig_off_sel  = cp_tb_trig_off_i[seg*IT_CNT_W+:IT_CNT_W];
        ro_pre_valid_sel = cp_tb_pre_valid_i[seg*IT_CNT_W+:IT_CNT_W];
        ro_post_done_sel = cp_tb_post_done_i[seg*IT_CNT_W+:IT_CNT_W];
      end
    end
    // Entry INDEX sits at (TRIG_OFF - PRE_VALID + INDEX) mod L in segment SEG.
    ro_off_mask = {AW{1'b0}};
    ro_base     = {AW{1'b0}};
    for (k = 0; k <= RO_SEG_LOG2_MAX; k = k + 1) begin
      if (cp_wk_seg_log2_i == k[IT_CFG_SEG_LOG2_W-1:0]) begin
        ro_off_mask = {AW{1'b1}} >> k;
        ro_base     = {{(AW - IT_SEG_W) {1'b0}}, ro_seg_q} << (AW - k);
      end
    end
    ro_entry_off = ro_trig_off_sel - ro_pre_valid_sel + ro_index_q;
  end

  assign ro_len_o = {1'b0, ro_pre_valid_sel} + {1'b0, ro_post_done_sel};

  wire ro_pop_last = rg_pop_i & (ro_word_q == IT_WORD_DATA);
  wire ro_ptr_change = rg_ptr_wr_i | ro_pop_last;
  // A clear or reopen is also a change of the entry; both are flops of the previous
  // step.
  wire ro_table_chg = ro_touch_sel | ro_clear_sel;
  // A pointer change, or a change of the pointer's segment's table entry on the
  // previous edge, drops the held entry and a fetch in flight: their address came from
  // the table as it stood before.
  wire ro_cancel = ro_ptr_change | ro_table_chg;
  // A clear or reopen by the previous step makes a pointer written before that step
  // stale: the segment no longer holds the capture window the pointer was written
  // for, and when it closes again it holds another. Only an RD_PTR write clears it;
  // a pop keeps it. Segments at or above SEG_MAX never close, so END is 1 there
  // whatever the flag.
  wire ro_stale_d = ~rg_ptr_wr_i & (ro_stale_q | (ro_clear_sel & ~ro_ptr_wr_q));
  wire ro_end_d = ~ro_closed_sel | ({1'b0, ro_index_q} >= ro_len_o);

  assign ro_ready_o = ro_held_q & ~ro_end_q;
  // No fetch while an entry is being read out word by word: its words stay in the
  // window until the word-2 pop.
  // The address flop is loaded every clock from the pointer and the table as they
  // stood; it is not used on the clock after either changed.
  // A stale pointer holds END, so it never fetches.
  assign ro_rd_req_o = ~ro_held_q & ~ro_end_q & ro_addr_ok_q & ~ro_table_chg & ~ro_rd_v1_q &
      ~ro_rd_v2_q & (ro_word_q == IT_WORD_META);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_seg_q     <= {IT_SEG_W{1'b0}};
      ro_index_q   <= {IT_CNT_W{1'b0}};
      ro_word_q    <= IT_WORD_META;
      ro_held_q    <= 1'b0;
      ro_end_q     <= 1'b1;
      ro_stale_q   <= 1'b0;
      ro_ptr_wr_q  <= 1'b0;
      ro_addr_ok_q <= 1'b0;
      ro_rd_v1_q   <= 1'b0;
      ro_rd_v2_q   <= 1'b0;
    end else begin
      if (rg_ptr_wr_i) begin
        ro_seg_q   <= rg_ptr_seg_i;
        ro_index_q <= rg_ptr_index_i;
        ro_word_q  <= IT_WORD_META;
      end else if (rg_pop_i) begin
        case (ro_word_q)
          IT_WORD_META: if (ro_ready_o) ro_word_q <= IT_WORD_ADDR;
          IT_WORD_ADDR: ro_word_q <= IT_WORD_DATA;
          default: begin
            ro_word_q  <= IT_WORD_META;
            ro_index_q <= ro_index_q + 1'b1;
          end
        endcase
      end
      // END is not evaluated on the clock after a pointer change, unless the pointer
      // is stale.
      ro_end_q     <= ro_stale_d | (~ro_ptr_change & ro_end_d);
      ro_stale_q   <= ro_stale_d;
      ro_ptr_wr_q  <= rg_ptr_wr_i;
      ro_addr_ok_q <= ~ro_ptr_change;
      ro_rd_v1_q   <= ar_rd_grant_i & ~ro_cancel;
      ro_rd_v2_q   <= ro_rd_v1_q & ~ro_cancel;
      if (ro_cancel) begin
        ro_held_q <= 1'b0;
      end else if (ro_rd_v2_q && !ro_cancel) begin
        ro_held_q <= 1'b1;
      end
    end
  end

  // Address of the pointer's entry, evaluated every clock; valid one clock after the
  // last pointer change (ro_addr_ok_q) and table change (ro_touch_sel low).
  always @(posedge clk_i) begin
    ro_addr_q <= ro_base | (ro_entry_off[AW-1:0] & ro_off_mask);
  end

  // The window's data flop is the RAM output flop: loaded only by a fetch's return.
  always @(posedge clk_i) begin
    if (ro_rd_v2_q && !ro_cancel) begin
      ro_data_q <= ram_rdata_i;
    end
  end

  always @(*) begin
    ro_word_o = 32'd0;
    case (ro_word_q)
      IT_WORD_META: begin
        ro_word_o[IT_WORD0_READY] = ro_ready_o;
        ro_word_o[IT_WORD0_END]   = ro_end_q;
        if (ro_ready_o) begin
          ro_word_o[IT_WORD0_GAP]             = ro_data_q[0];
          ro_word_o[IT_WORD0_DELTA_LSB+:TS_W] = ro_data_q[RO_DELTA_LSB+:TS_W];
          ro_word_o[IT_WORD0_C_LSB+:IT_C_W]   = ro_data_q[RO_C_LSB+:IT_C_W];
        end
      end
      IT_WORD_ADDR: ro_word_o = ro_data_q[RO_A_LSB+:IT_A_W];
      IT_WORD_DATA: ro_word_o = ro_data_q[RO_D_LSB+:IT_D_W];
      default: ro_word_o = 32'd0;
    endcase
  end

  assign ro_rd_addr_o   = ro_addr_q;
  assign ro_entry_o     = ro_data_q;
  assign ro_end_o       = ro_end_q;
  assign ro_held_o      = ro_held_q;
  assign ro_word_idx_o  = ro_word_q;
  assign ro_ptr_seg_o   = ro_seg_q;
  assign ro_ptr_index_o = ro_index_q;

endmodule
