// imp_trace RAM arbiter checker: one access per clock, writes first, a read only on a
// clock with no write, and every write of the capture step presented to the RAM.
module it_ram_arb_chk #(
    parameter integer AW      = 11,
    parameter integer ENTRY_W = 78
) (
    input wire               clk_i,
    input wire               rst_ni,
    input wire               cp_wr_i,
    input wire [     AW-1:0] cp_wr_addr_i,
    input wire [ENTRY_W-1:0] cp_wr_data_i,
    input wire               ro_rd_req_i,
    input wire [     AW-1:0] ro_rd_addr_i,
    input wire               ar_rd_grant_o,
    input wire               ar_ce_q_o,
    input wire               ar_we_q_o,
    input wire [     AW-1:0] ar_addr_q_o,
    input wire [ENTRY_W-1:0] ar_wdata_q_o
);

  default clocking @(posedge clk_i);
  endclocking

  // Off in reset and on the first clock after it, so that $past never reaches back to a
  // value sampled before the reset took effect.
  reg chk_started_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_started_q <= 1'b0;
    end else begin
      chk_started_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !chk_started_q);

  // No RAM read and write in one cycle: a read is granted only without a write.
  a_no_read_with_write :
  assert property (ar_rd_grant_o |-> !cp_wr_i);

  a_grant_only_on_request :
  assert property (ar_rd_grant_o |-> ro_rd_req_i);

  // A request with no write is granted at once: a read takes every free clock.
  a_free_clock_taken :
  assert property (ro_rd_req_i && !cp_wr_i |-> ar_rd_grant_o);

  // Every write reaches the RAM inputs on the next clock, whole; nothing else writes.
  a_write_presented :
  assert property (cp_wr_i |=> ar_ce_q_o && ar_we_q_o);

  a_write_address :
  assert property (cp_wr_i |=> ar_addr_q_o == $past(cp_wr_addr_i));

  a_write_data :
  assert property (cp_wr_i |=> ar_wdata_q_o == $past(cp_wr_data_i));

  a_write_only_by_capture :
  assert property (ar_we_q_o |-> $past(cp_wr_i));

  // A read at the RAM inputs is the granted one, at its address.
  a_read_only_by_grant :
  assert property (ar_ce_q_o && !ar_we_q_o |-> $past(ar_rd_grant_o));

  a_read_address :
  assert property (ar_rd_grant_o |=> ar_ce_q_o && !ar_we_q_o && ar_addr_q_o == $past(ro_rd_addr_i));

  a_we_within_ce :
  assert property (ar_we_q_o |-> ar_ce_q_o);

endmodule

bind it_ram_arb it_ram_arb_chk #(
    .AW     (AW),
    .ENTRY_W(ENTRY_W)
) u_it_ram_arb_chk (.*);
