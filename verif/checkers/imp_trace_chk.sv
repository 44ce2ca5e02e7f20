// imp_trace top checker: every fetch at the address the specification gives for the
// pointer (segment SEG, offset (TRIG_OFF - PRE_VALID + INDEX) mod L), and a shadow of
// every RAM write against which each entry entering the read window is compared.
module imp_trace_chk #(
    parameter integer DEPTH   = 2048,
    parameter integer SEG_MAX = 8,
    parameter integer AW      = 11,
    parameter integer ENTRY_W = 78
) (
    input wire                  clk_i,
    input wire                  sys_rst_n,
    input wire                  ar_rd_grant,
    input wire [        AW-1:0] ro_rd_addr,
    input wire                  ar_ce_q,
    input wire                  ar_we_q,
    input wire [        AW-1:0] ar_addr_q,
    input wire [   ENTRY_W-1:0] ar_wdata_q,
    input wire                  ro_held,
    input wire [   ENTRY_W-1:0] ro_entry,
    input wire [           3:0] ro_ptr_seg,
    input wire [          15:0] ro_ptr_index,
    input wire [           3:0] cp_wk_seg_log2,
    input wire [SEG_MAX*16-1:0] cp_tb_trig_off,
    input wire [SEG_MAX*16-1:0] cp_tb_pre_valid
);

  default clocking @(posedge clk_i);
  endclocking

  reg chk_started_q;

  always @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!sys_rst_n || !chk_started_q);

  // Shadow of the RAM, written on the edge the RAM writes, and a flag per word set once
  // it has been written.
  reg [ENTRY_W-1:0] chk_shadow    [DEPTH];
  reg [  DEPTH-1:0] chk_written_q;

  always @(posedge clk_i) begin
    if (ar_ce_q && ar_we_q) begin
      chk_shadow[ar_addr_q] <= ar_wdata_q;
    end
  end

  always @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      chk_written_q <= '0;
    end else if (ar_ce_q && ar_we_q) begin
      chk_written_q[ar_addr_q] <= 1'b1;
    end
  end

  // The pointer's entry address, from the specification's formula.
  integer          chk_len;
  integer          chk_off;
  reg     [AW-1:0] chk_addr;
  always @(*) begin
    chk_len  = DEPTH >> cp_wk_seg_log2;
    chk_off  = 0;
    chk_addr = '0;
    if (int'(ro_ptr_seg) < SEG_MAX) begin
      chk_off = (int'(cp_tb_trig_off[ro_ptr_seg*16+:16]) - int'(cp_tb_pre_valid[ro_ptr_seg*16+:16]) +
                 int'(ro_ptr_index)) % chk_len;
      if (chk_off < 0) chk_off = chk_off + chk_len;
      chk_addr = AW'(int'(ro_ptr_seg) * chk_len + chk_off);
    end
  end

  // Each fetch reads the pointer's entry, and only a word that has been written.
  a_fetch_address :
  assert property (ar_rd_grant |-> ro_rd_addr == chk_addr);

  a_fetch_written :
  assert property (ar_rd_grant |-> chk_written_q[ro_rd_addr]);

  // The word the RAM reads on each read edge, from the shadow; an entry entering the
  // window is that word.
  reg [ENTRY_W-1:0] chk_read_q;
  always @(posedge clk_i) begin
    if (ar_ce_q && !ar_we_q) begin
      chk_read_q <= chk_shadow[ar_addr_q];
    end
  end

  a_window_entry_matches_ram :
  assert property ($rose(ro_held) |-> ro_entry == chk_read_q);

endmodule

bind imp_trace imp_trace_chk #(
    .DEPTH  (DEPTH),
    .SEG_MAX(SEG_MAX),
    .AW     (AW),
    .ENTRY_W(ENTRY_W)
) u_imp_trace_chk (.*);
