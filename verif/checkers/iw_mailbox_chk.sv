// imp-watch mailbox checker: chip-side valid/ready rules, the one-word slots against a
// shadow-model scoreboard (no word overwritten, lost or duplicated) and the sticky
// write-one-to-clear flags.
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

  // Not ready on the first clock after a reset, where the mailbox's own flops may still
  // be held by the reset synchronizer: no chip word is taken there. Checked out of reset
  // only: on the first edge of a simulation from random state no flop here is known
  // yet (the bench checks ready in reset; the formal wrapper proves it).
  a_c2h_not_ready_in_reset :
  assert property (disable iff (!rst_ni) !chk_started_q |-> !mbox_c2h_ready_o);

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

  // Shadow model of both slots and flags, from the specification, and scoreboard counts
  // of words in and out of each slot (2 bits each; their difference is what matters).
  reg         chk_h2c_full_q;
  reg  [31:0] chk_h2c_word_q;
  reg         chk_c2h_full_q;
  reg  [31:0] chk_c2h_word_q;
  reg         chk_overflow_q;
  reg         chk_empty_read_q;
  reg  [ 1:0] chk_h2c_in_q;
  reg  [ 1:0] chk_h2c_out_q;
  reg  [ 1:0] chk_c2h_in_q;
  reg  [ 1:0] chk_c2h_out_q;
  wire        chk_push_taken = dr_mb_push_i && !chk_h2c_full_q;
  wire        chk_push_dropped = dr_mb_push_i && chk_h2c_full_q;
  wire        chk_pop_word = dr_mb_pop_i && chk_c2h_full_q;
  wire        chk_pop_empty = dr_mb_pop_i && !chk_c2h_full_q;
  wire        chk_h2c_out = mbox_h2c_valid_o && mbox_h2c_ready_i;
  wire        chk_c2h_out = dr_mb_pop_i && mb_c2h_full_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_h2c_full_q   <= 1'b0;
      chk_h2c_word_q   <= 32'd0;
      chk_c2h_full_q   <= 1'b0;
      chk_c2h_word_q   <= 32'd0;
      chk_overflow_q   <= 1'b0;
      chk_empty_read_q <= 1'b0;
      chk_h2c_in_q     <= 2'd0;
      chk_h2c_out_q    <= 2'd0;
      chk_c2h_in_q     <= 2'd0;
      chk_c2h_out_q    <= 2'd0;
    end else begin
      if (chk_push_taken) begin
        chk_h2c_full_q <= 1'b1;
        chk_h2c_word_q <= dr_mb_wdata_i;
      end else if (chk_h2c_full_q && mbox_h2c_ready_i) begin
        chk_h2c_full_q <= 1'b0;
      end
      if (chk_c2h_take) begin
        chk_c2h_full_q <= 1'b1;
        chk_c2h_word_q <= mbox_c2h_data_i;
      end else if (chk_pop_word) begin
        chk_c2h_full_q <= 1'b0;
      end
      chk_overflow_q   <= (chk_overflow_q && !chk_clr_overflow) || chk_push_dropped;
      chk_empty_read_q <= (chk_empty_read_q && !chk_clr_empty_read) || chk_pop_empty;
      chk_h2c_in_q     <= chk_h2c_in_q + {1'b0, chk_push_taken};
      chk_h2c_out_q    <= chk_h2c_out_q + {1'b0, chk_h2c_out};
      chk_c2h_in_q     <= chk_c2h_in_q + {1'b0, chk_c2h_take};
      chk_c2h_out_q    <= chk_c2h_out_q + {1'b0, chk_c2h_out};
    end
  end

  a_h2c_model_full :
  assert property (mb_h2c_full_o == chk_h2c_full_q);

  a_h2c_model_word :
  assert property (chk_h2c_full_q |-> mbox_h2c_data_o == chk_h2c_word_q);

  a_h2c_one_word_in_flight :
  assert property (chk_h2c_in_q - chk_h2c_out_q == {1'b0, mb_h2c_full_o});

  a_c2h_model_full :
  assert property (mb_c2h_full_o == chk_c2h_full_q);

  a_c2h_model_word :
  assert property (mb_c2h_data_o == (chk_c2h_full_q ? chk_c2h_word_q : 32'd0));

  a_c2h_one_word_in_flight :
  assert property (chk_c2h_in_q - chk_c2h_out_q == {1'b0, mb_c2h_full_o});

  a_overflow_model :
  assert property (mb_h2c_overflow_o == chk_overflow_q);

  a_empty_read_model :
  assert property (mb_c2h_empty_read_o == chk_empty_read_q);

endmodule

bind iw_mailbox iw_mailbox_chk u_iw_mailbox_chk (.*);
