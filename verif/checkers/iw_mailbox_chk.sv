// imp-watch mailbox checker: chip-side valid/ready rules, the one-word slots and the
// sticky write-one-to-clear flags.
module iw_mailbox_chk (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        dr_mb_push_i,
    input wire        dr_mb_pop_i,
    input wire [31:0] dr_mb_wdata_i,
    input wire [ 1:0] dr_mb_flag_clr_i,
    input wire        mbox_h2c_ready_i,
    input wire [31:0] mbox_c2h_data_i,
    input wire        mbox_c2h_valid_i,
    input wire [31:0] mbox_h2c_data_o,
    input wire        mbox_h2c_valid_o,
    input wire        mbox_c2h_ready_o,
    input wire        mb_h2c_full_o,
    input wire        mb_c2h_full_o,
    input wire        mb_h2c_overflow_o,
    input wire        mb_c2h_empty_read_o,
    input wire [31:0] mb_c2h_data_o
);

  // Flag-clear strobe bits, as the register file drives them.
  localparam integer CHK_CLR_H2C_OVERFLOW = 0;
  localparam integer CHK_CLR_C2H_EMPTY_READ = 1;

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

  wire chk_h2c_stall = mbox_h2c_valid_o && !mbox_h2c_ready_i;
  wire chk_h2c_push_full = dr_mb_push_i && mb_h2c_full_o;
  wire chk_c2h_take = mbox_c2h_valid_i && mbox_c2h_ready_o;
  wire chk_c2h_pop_empty = dr_mb_pop_i && !mb_c2h_full_o;
  wire chk_clr_overflow = dr_mb_flag_clr_i[CHK_CLR_H2C_OVERFLOW];
  wire chk_clr_empty_read = dr_mb_flag_clr_i[CHK_CLR_C2H_EMPTY_READ];

  // Host to chip: the word waits, unchanged, until the chip takes it.
  a_h2c_valid_is_full :
  assert property (mbox_h2c_valid_o == mb_h2c_full_o);

  a_h2c_valid_held :
  assert property (chk_h2c_stall |=> mbox_h2c_valid_o);

  a_h2c_data_held :
  assert property (chk_h2c_stall |=> $stable(mbox_h2c_data_o));

  a_h2c_push_while_full_keeps_data :
  assert property (chk_h2c_push_full |=> $stable(mbox_h2c_data_o));

  a_h2c_push_while_full_overflows :
  assert property (chk_h2c_push_full |=> mb_h2c_overflow_o);

  a_h2c_push_fills :
  assert property (dr_mb_push_i && !mb_h2c_full_o |=> mbox_h2c_valid_o);

  a_h2c_push_data :
  assert property (dr_mb_push_i && !mb_h2c_full_o |=> mbox_h2c_data_o == $past(dr_mb_wdata_i));

  a_h2c_taken_empties :
  assert property (mbox_h2c_valid_o && mbox_h2c_ready_i |=> !mbox_h2c_valid_o);

  a_h2c_fills_only_by_push :
  assert property ($rose(mbox_h2c_valid_o) |-> $past(dr_mb_push_i));

  // Chip to host: ready is NOT C2H_FULL; the word is held until the host pops it.
  a_c2h_ready_low_while_full :
  assert property (mb_c2h_full_o |-> !mbox_c2h_ready_o);

  a_c2h_ready_high_while_empty :
  assert property (!mb_c2h_full_o |-> mbox_c2h_ready_o);

  a_c2h_data_zero_while_empty :
  assert property (!mb_c2h_full_o |-> mb_c2h_data_o == 32'd0);

  a_c2h_take_fills :
  assert property (chk_c2h_take |=> mb_c2h_full_o);

  a_c2h_take_data :
  assert property (chk_c2h_take |=> mb_c2h_data_o == $past(mbox_c2h_data_i));

  a_c2h_word_held :
  assert property (mb_c2h_full_o && !dr_mb_pop_i |=> mb_c2h_full_o);

  a_c2h_data_held :
  assert property (mb_c2h_full_o && !dr_mb_pop_i |=> $stable(mb_c2h_data_o));

  a_c2h_pop_empties :
  assert property (mb_c2h_full_o && dr_mb_pop_i |=> !mb_c2h_full_o);

  a_c2h_fills_only_by_chip :
  assert property ($rose(mb_c2h_full_o) |-> $past(chk_c2h_take));

  a_c2h_empty_pop_flags :
  assert property (chk_c2h_pop_empty |=> mb_c2h_empty_read_o);

  // Sticky flags: never cleared without a written 1, cleared by one unless an event
  // lands on the same edge, never set without their event.
  a_overflow_sticky :
  assert property ($fell(mb_h2c_overflow_o) |-> $past(chk_clr_overflow));

  a_empty_read_sticky :
  assert property ($fell(mb_c2h_empty_read_o) |-> $past(chk_clr_empty_read));

  a_overflow_clears :
  assert property (chk_clr_overflow && !chk_h2c_push_full |=> !mb_h2c_overflow_o);

  a_empty_read_clears :
  assert property (chk_clr_empty_read && !chk_c2h_pop_empty |=> !mb_c2h_empty_read_o);

  a_overflow_only_by_event :
  assert property ($rose(mb_h2c_overflow_o) |-> $past(chk_h2c_push_full));

  a_empty_read_only_by_event :
  assert property ($rose(mb_c2h_empty_read_o) |-> $past(chk_c2h_pop_empty));

endmodule

bind iw_mailbox iw_mailbox_chk u_iw_mailbox_chk (.*);
