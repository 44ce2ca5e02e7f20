// imp_trace readout checker: the READY rule, the word sequence of the data window, a
// word-0 read without READY changing nothing, one fetch at a time, inside the pointer's
// segment, HELD set only by a fetch issued for the current pointer, and the stale
// pointer (set by a clear or reopen of its segment, cleared only by an RD_PTR write).
module it_readout_chk #(
    parameter integer SEG_MAX = 8,
    parameter integer AW      = 11
) (
    input wire               clk_i,
    input wire               rst_ni,
    input wire               rg_ptr_wr_i,
    input wire               rg_pop_i,
    input wire [SEG_MAX-1:0] cp_tb_clear_i,
    input wire [        3:0] cp_wk_seg_log2_i,
    input wire               ar_rd_grant_i,
    input wire               ro_rd_req_o,
    input wire [     AW-1:0] ro_rd_addr_o,
    input wire               ro_ready_o,
    input wire [       16:0] ro_len_o,
    input wire [        3:0] ro_seg_q,
    input wire [       15:0] ro_index_q,
    input wire [        1:0] ro_word_q,
    input wire               ro_held_q,
    input wire               ro_rd_v1_q,
    input wire               ro_rd_v2_q,
    input wire               ro_closed_sel,
    input wire               ro_end_q,
    input wire               ro_stale_q
);
  // The shared include declares every project constant; a checker uses only a few.
  /* verilator lint_off UNUSEDPARAM */
  `include "imp_trace_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking @(posedge clk_i);
  endclocking

  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !chk_started_q);

  wire        chk_pop_plain = rg_pop_i && !rg_ptr_wr_i;
  wire        chk_ptr_change = rg_ptr_wr_i || (rg_pop_i && ro_word_q == IT_WORD_DATA);
  wire        chk_has_entry = ro_closed_sel && ({1'b0, ro_index_q} < ro_len_o);

  // Pointer of each fetch, carried along with it; a pointer change since the grant marks
  // it stale.
  reg  [19:0] chk_ptr_v1_q;
  reg  [19:0] chk_ptr_v2_q;
  reg         chk_stale_v1_q;
  reg         chk_stale_v2_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_ptr_v1_q   <= 20'd0;
      chk_ptr_v2_q   <= 20'd0;
      chk_stale_v1_q <= 1'b1;
      chk_stale_v2_q <= 1'b1;
    end else begin
      chk_ptr_v1_q   <= {ro_seg_q, ro_index_q};
      chk_ptr_v2_q   <= chk_ptr_v1_q;
      chk_stale_v1_q <= !ar_rd_grant_i || chk_ptr_change;
      chk_stale_v2_q <= chk_stale_v1_q || chk_ptr_change;
    end
  end

  // Stale pointer, from the capture's clear flags (of the step on the previous edge) and
  // the pointer writes: a clear or reopen of SEG sets it unless RD_PTR was written on
  // that step's edge or is written on this one; only an RD_PTR write clears it. A
  // segment at or above SEG_MAX has no clear flag (it never closes, so END holds).
  wire chk_clear_sel = (int'(ro_seg_q) < SEG_MAX) && cp_tb_clear_i[ro_seg_q];
  reg  chk_ptr_wr_q;
  reg  chk_stale_q;
  wire chk_stale_set = chk_clear_sel && !chk_ptr_wr_q && !rg_ptr_wr_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_ptr_wr_q <= 1'b0;
      chk_stale_q  <= 1'b0;
    end else begin
      chk_ptr_wr_q <= rg_ptr_wr_i;
      chk_stale_q  <= !rg_ptr_wr_i && (chk_stale_q || chk_stale_set);
    end
  end

  a_stale_set_by_clear :
  assert property (chk_stale_set |=> ro_stale_q);

  a_stale_kept_until_ptr_write :
  assert property (ro_stale_q && !rg_ptr_wr_i |=> ro_stale_q);

  a_stale_cleared_by_ptr_write :
  assert property (rg_ptr_wr_i |=> !ro_stale_q);

  a_stale_only_by_clear :
  assert property (!ro_stale_q && !chk_stale_set |=> !ro_stale_q);

  a_stale_matches_shadow :
  assert property (ro_stale_q == chk_stale_q);

  // While stale: END, no READY, nothing held and no fetch asked, granted or in flight.
  a_stale_end :
  assert property (chk_stale_q |-> ro_end_q && !ro_ready_o);

  a_stale_no_fetch :
  assert property (chk_stale_q |-> !ro_rd_req_o && !ar_rd_grant_i && !ro_rd_v1_q && !ro_rd_v2_q &&
      !ro_held_q);

  // READY: an entry is held, and its segment was closed with INDEX < LEN on the clock
  // before (READY follows the table one clock late).
  a_ready_held :
  assert property (ro_ready_o |-> ro_held_q);

  a_ready_entry_exists :
  assert property (ro_ready_o |-> $past(chk_has_entry));

  // Word sequence: 0 -> 1 only with READY, 1 -> 2, 2 -> 0 with INDEX + 1.
  a_meta_not_ready_no_change :
  assert property (chk_pop_plain && ro_word_q == IT_WORD_META && !ro_ready_o |=> $stable(
      ro_word_q
  ) && $stable(
      ro_index_q
  ) && $stable(
      ro_seg_q
  ));

  a_meta_ready_advances :
  assert property (chk_pop_plain && ro_word_q == IT_WORD_META && ro_ready_o |=>
      ro_word_q == IT_WORD_ADDR && $stable(
      ro_index_q
  ));

  a_addr_word_advances :
  assert property (chk_pop_plain && ro_word_q == IT_WORD_ADDR |=> ro_word_q == IT_WORD_DATA);

  a_data_word_pops :
  assert property (chk_pop_plain && ro_word_q == IT_WORD_DATA |=>
      ro_word_q == IT_WORD_META && ro_index_q == $past(
      ro_index_q
  ) + 16'd1 && !ro_held_q);

  a_word_index_legal :
  assert property (ro_word_q != 2'd3);

  a_word_held_without_access :
  assert property (!rg_pop_i && !rg_ptr_wr_i |=> $stable(ro_word_q) && $stable(ro_index_q));

  // One fetch at a time, never while an entry is held or being read out.
  a_no_fetch_while_held :
  assert property (ro_rd_req_o |-> !ro_held_q && ro_word_q == IT_WORD_META);

  a_one_fetch_in_flight :
  assert property (ar_rd_grant_i |-> !ro_rd_v1_q && !ro_rd_v2_q);

  // The fetch address lies inside the pointer's segment.
  a_fetch_in_segment :
  assert property (ar_rd_grant_i |-> (ro_rd_addr_o >> (AW - int'(cp_wk_seg_log2_i))) == {{AW{1'b0}}, ro_seg_q});

  // HELD rises only with the return of a fetch granted two clocks earlier for the
  // pointer as it still stands.
  a_held_by_current_fetch :
  assert property ($rose(
      ro_held_q
  ) |-> !$past(
      chk_stale_v2_q
  ) && !$past(
      chk_ptr_change
  ) && $past(
      chk_ptr_v2_q
  ) == {ro_seg_q, ro_index_q});

endmodule

bind it_readout it_readout_chk #(
    .SEG_MAX(SEG_MAX),
    .AW     (AW)
) u_it_readout_chk (.*);
