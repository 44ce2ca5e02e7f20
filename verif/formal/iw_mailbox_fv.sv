// imp-watch formal wrapper for iw_mailbox: a shadow-model scoreboard of both one-word
// slots (a word is never overwritten, lost or duplicated), ready = not full, and the
// overflow and empty-read flags exactly when the specification says.
module iw_mailbox_fv (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        dr_mb_push_i,
    input wire        dr_mb_pop_i,
    input wire [31:0] dr_mb_wdata_i,
    input wire [ 1:0] dr_mb_flag_clr_i,
    input wire        mbox_h2c_ready_i,
    input wire [31:0] mbox_c2h_data_i,
    input wire        mbox_c2h_valid_i
);
  // Flag-clear strobe bits (mailbox control bits 2 and 3, in that order).
  localparam integer FV_CLR_H2C_OVERFLOW = 0;
  localparam integer FV_CLR_C2H_EMPTY_READ = 1;

  wire [31:0] mbox_h2c_data_o;
  wire        mbox_h2c_valid_o;
  wire        mbox_c2h_ready_o;
  wire        mb_h2c_full_o;
  wire        mb_c2h_full_o;
  wire        mb_h2c_overflow_o;
  wire        mb_c2h_empty_read_o;
  wire [31:0] mb_c2h_data_o;

  iw_mailbox u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dr_mb_push_i       (dr_mb_push_i),
      .dr_mb_pop_i        (dr_mb_pop_i),
      .dr_mb_wdata_i      (dr_mb_wdata_i),
      .dr_mb_flag_clr_i   (dr_mb_flag_clr_i),
      .mbox_h2c_ready_i   (mbox_h2c_ready_i),
      .mbox_c2h_data_i    (mbox_c2h_data_i),
      .mbox_c2h_valid_i   (mbox_c2h_valid_i),
      .mbox_h2c_data_o    (mbox_h2c_data_o),
      .mbox_h2c_valid_o   (mbox_h2c_valid_o),
      .mbox_c2h_ready_o   (mbox_c2h_ready_o),
      .mb_h2c_full_o      (mb_h2c_full_o),
      .mb_c2h_full_o      (mb_c2h_full_o),
      .mb_h2c_overflow_o  (mb_h2c_overflow_o),
      .mb_c2h_empty_read_o(mb_c2h_empty_read_o),
      .mb_c2h_data_o      (mb_c2h_data_o)
  );

  // Shadow model from the specification ("Register map", 0x04 and 0x05, and the
  // mailbox's interface). Host to chip: a push is taken only with the slot empty
  // before the edge, else dropped with H2C_OVERFLOW; the chip takes the word on an
  // edge with valid and ready. Chip to host: a chip word is taken on an edge with
  // valid and ready; a pop returns it and empties the slot, or finds the slot empty
  // and raises C2H_EMPTY_READ. A flag is cleared by its strobe unless its event lands
  // on the same edge.
  reg         fv_h2c_full_q;
  reg  [31:0] fv_h2c_word_q;
  reg         fv_c2h_full_q;
  reg  [31:0] fv_c2h_word_q;
  reg         fv_overflow_q;
  reg         fv_empty_read_q;
  wire        fv_push_taken = dr_mb_push_i && !fv_h2c_full_q;
  wire        fv_push_dropped = dr_mb_push_i && fv_h2c_full_q;
  wire        fv_h2c_delivered = fv_h2c_full_q && mbox_h2c_ready_i;
  wire        fv_c2h_taken = mbox_c2h_valid_i && mbox_c2h_ready_o;
  wire        fv_pop_word = dr_mb_pop_i && fv_c2h_full_q;
  wire        fv_pop_empty = dr_mb_pop_i && !fv_c2h_full_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_h2c_full_q   <= 1'b0;
      fv_h2c_word_q   <= 32'd0;
      fv_c2h_full_q   <= 1'b0;
      fv_c2h_word_q   <= 32'd0;
      fv_overflow_q   <= 1'b0;
      fv_empty_read_q <= 1'b0;
    end else begin
      if (fv_push_taken) begin
        fv_h2c_full_q <= 1'b1;
        fv_h2c_word_q <= dr_mb_wdata_i;
      end else if (fv_h2c_delivered) begin
        fv_h2c_full_q <= 1'b0;
      end
      if (fv_c2h_taken) begin
        fv_c2h_full_q <= 1'b1;
        fv_c2h_word_q <= mbox_c2h_data_i;
      end else if (fv_pop_word) begin
        fv_c2h_full_q <= 1'b0;
      end
      fv_overflow_q <= (fv_overflow_q && !dr_mb_flag_clr_i[FV_CLR_H2C_OVERFLOW]) || fv_push_dropped;
      fv_empty_read_q <= (fv_empty_read_q && !dr_mb_flag_clr_i[FV_CLR_C2H_EMPTY_READ]) ||
          fv_pop_empty;
    end
  end

  // Scoreboard counts of words in and out of each slot since reset, 2 bits each (the
  // difference is what matters): in minus out is 0 with the slot empty, 1 with it full.
  reg  [1:0] fv_h2c_in_q;
  reg  [1:0] fv_h2c_out_q;
  reg  [1:0] fv_c2h_in_q;
  reg  [1:0] fv_c2h_out_q;
  wire       fv_h2c_out = mbox_h2c_valid_o && mbox_h2c_ready_i;
  wire       fv_c2h_out = dr_mb_pop_i && mb_c2h_full_o;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_h2c_in_q  <= 2'd0;
      fv_h2c_out_q <= 2'd0;
      fv_c2h_in_q  <= 2'd0;
      fv_c2h_out_q <= 2'd0;
    end else begin
      fv_h2c_in_q  <= fv_h2c_in_q + {1'b0, fv_push_taken};
      fv_h2c_out_q <= fv_h2c_out_q + {1'b0, fv_h2c_out};
      fv_c2h_in_q  <= fv_c2h_in_q + {1'b0, fv_c2h_taken};
      fv_c2h_out_q <= fv_c2h_out_q + {1'b0, fv_c2h_out};
    end
  end
  wire [1:0] fv_h2c_pending = fv_h2c_in_q - fv_h2c_out_q;
  wire [1:0] fv_c2h_pending = fv_c2h_in_q - fv_c2h_out_q;

  reg        fv_started_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q <= 1'b1;
  end
  wire fv_live = fv_started_q && rst_ni;
  // Set by the first clock edge after reset: ready may be 1 only from there on.
  reg  fv_run_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_run_q <= 1'b0;
    end else begin
      fv_run_q <= 1'b1;
    end
  end

  // Assumption: power-on, rst_ni is low on the first clock. Host strobes, write data,
  // flag clears and the chip side are free (a push and a pop may come on any clock).
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_mailbox_chk (the same shadow model and scoreboard):
  // a_h2c_model_full, a_h2c_valid_is_full, a_h2c_model_word, a_h2c_one_word_in_flight,
  // a_c2h_model_full, a_c2h_model_word, a_c2h_ready_low_while_full and
  // a_c2h_ready_high_while_empty, a_c2h_not_ready_in_reset, a_c2h_one_word_in_flight,
  // a_overflow_model, a_empty_read_model.
  always @(*) begin
    // In reset and until the first edge after it, no chip word can be taken.
    if (fv_started_q && !fv_run_q) begin
      fv_a_c2h_not_ready_in_reset : assert (!mbox_c2h_ready_o);
    end
    if (fv_live) begin
      // Host to chip: the slot is the model's, its word is the one pushed and not yet
      // taken (never overwritten by a later push), and valid is H2C_FULL.
      fv_a_h2c_full : assert (mb_h2c_full_o == fv_h2c_full_q);
      fv_a_h2c_valid : assert (mbox_h2c_valid_o == mb_h2c_full_o);
      if (fv_h2c_full_q) begin
        fv_a_h2c_word : assert (mbox_h2c_data_o == fv_h2c_word_q);
      end
      // Each pushed word leaves once: never duplicated or lost.
      fv_a_h2c_in_flight : assert (fv_h2c_pending == {1'b0, mb_h2c_full_o});
      // Chip to host: the slot and its word, ready = not full, data 0 while empty.
      fv_a_c2h_full : assert (mb_c2h_full_o == fv_c2h_full_q);
      fv_a_c2h_data : assert (mb_c2h_data_o == (fv_c2h_full_q ? fv_c2h_word_q : 32'd0));
      if (fv_run_q) begin
        fv_a_c2h_ready : assert (mbox_c2h_ready_o == !mb_c2h_full_o);
      end
      fv_a_c2h_in_flight : assert (fv_c2h_pending == {1'b0, mb_c2h_full_o});
      // The sticky flags exactly as specified.
      fv_a_overflow : assert (mb_h2c_overflow_o == fv_overflow_q);
      fv_a_empty_read : assert (mb_c2h_empty_read_o == fv_empty_read_q);
    end
  end

  // Reachability: a word through each slot, a push while full, a pop while empty, and
  // a flag whose clear meets its event on the same edge.
  always @(*) begin
    fv_c_h2c_delivered : cover (fv_live && fv_h2c_out && fv_h2c_in_q == 2'd2);
    fv_c_c2h_popped : cover (fv_live && fv_c2h_out && fv_c2h_in_q == 2'd2);
    fv_c_overflow : cover (fv_live && fv_push_dropped);
    fv_c_empty_read : cover (fv_live && fv_pop_empty);
    fv_c_clear_meets_event :
    cover (fv_live && fv_push_dropped && fv_overflow_q && dr_mb_flag_clr_i[FV_CLR_H2C_OVERFLOW]);
  end

endmodule
