// imp-watch mailbox: one 32-bit word each way between the debug host and the chip,
// with valid/ready on the chip side and sticky overflow and empty-read flags.
module iw_mailbox (
    input  wire        clk_i,
    input  wire        rst_ni,
    // Host side, from the register file
    input  wire        dr_mb_push_i,
    input  wire        dr_mb_pop_i,
    input  wire [31:0] dr_mb_wdata_i,
    input  wire [ 1:0] dr_mb_flag_clr_i,
    // Chip side
    input  wire        mbox_h2c_ready_i,
    input  wire [31:0] mbox_c2h_data_i,
    input  wire        mbox_c2h_valid_i,
    output reg  [31:0] mbox_h2c_data_o,
    output wire        mbox_h2c_valid_o,
    output reg         mbox_c2h_ready_o,
    // State for the mailbox control and data registers
    output wire        mb_h2c_full_o,
    output wire        mb_c2h_full_o,
    output wire        mb_h2c_overflow_o,
    output wire        mb_c2h_empty_read_o,
    output reg  [31:0] mb_c2h_data_o
);
  `include "imp_watch_defs.vh"

  // Flag-clear strobe bits, in the order of the register file's dr_mb_flag_clr_o.
  localparam integer MB_CLR_H2C_OVERFLOW = 0;
  localparam integer MB_CLR_C2H_EMPTY_READ = 1;

  reg                      mb_h2c_full_q;
  reg                      mb_h2c_full_d;
  reg  [IW_REC_DATA_W-1:0] mb_h2c_data_d;
  reg                      mb_c2h_full_q;
  reg                      mb_c2h_full_d;
  reg  [IW_REC_DATA_W-1:0] mb_c2h_data_q;
  reg  [IW_REC_DATA_W-1:0] mb_c2h_data_d;
  reg                      mb_h2c_overflow_q;
  reg                      mb_h2c_overflow_d;
  reg                      mb_c2h_empty_read_q;
  reg                      mb_c2h_empty_read_d;

  // A host word is taken only into an empty slot; the chip takes it on valid & ready.
  wire                     mb_h2c_accept = dr_mb_push_i & ~mb_h2c_full_q;
  wire                     mb_h2c_taken = mb_h2c_full_q & mbox_h2c_ready_i;
  // The ready flop is NOT C2H_FULL, so a chip word only ever lands in an empty slot.
  wire                     mb_c2h_accept = mbox_c2h_valid_i & mbox_c2h_ready_o;

  always @(*) begin
    mb_h2c_full_d = mb_h2c_full_q;
    mb_h2c_data_d = mbox_h2c_data_o;
    if (mb_h2c_taken) begin
      mb_h2c_full_d = 1'b0;
    end
    if (mb_h2c_accept) begin
      mb_h2c_full_d = 1'b1;
      mb_h2c_data_d = dr_mb_wdata_i;
    end
  end

  always @(*) begin
    mb_c2h_full_d = mb_c2h_full_q;
    mb_c2h_data_d = mb_c2h_data_q;
    if (dr_mb_pop_i) begin
      mb_c2h_full_d = 1'b0;
    end
    if (mb_c2h_accept) begin
      mb_c2h_full_d = 1'b1;
      mb_c2h_data_d = mbox_c2h_data_i;
    end
  end

  // Sticky flags, write-one-to-clear; an event on the same edge wins over the clear.
  always @(*) begin
    mb_h2c_overflow_d   = mb_h2c_overflow_q & ~dr_mb_flag_clr_i[MB_CLR_H2C_OVERFLOW];
    mb_c2h_empty_read_d = mb_c2h_empty_read_q & ~dr_mb_flag_clr_i[MB_CLR_C2H_EMPTY_READ];
    if (dr_mb_push_i && mb_h2c_full_q) begin
      mb_h2c_overflow_d = 1'b1;
    end
    if (dr_mb_pop_i && !mb_c2h_full_q) begin
      mb_c2h_empty_read_d = 1'b1;
    end
  end

  // The words are reset too: mbox_h2c_data_o is a pin and both are software visible.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_h2c_full_q       <= 1'b0;
      mbox_h2c_data_o     <= {IW_REC_DATA_W{1'b0}};
      mb_c2h_full_q       <= 1'b0;
      mb_c2h_data_q       <= {IW_REC_DATA_W{1'b0}};
      // Not ready in reset: a chip that leaves reset before this block's reset
      // synchronizer must not hand over a word the mailbox cannot keep.
      mbox_c2h_ready_o    <= 1'b0;
      mb_h2c_overflow_q   <= 1'b0;
      mb_c2h_empty_read_q <= 1'b0;
    end else begin
      mb_h2c_full_q       <= mb_h2c_full_d;
      mbox_h2c_data_o     <= mb_h2c_data_d;
      mb_c2h_full_q       <= mb_c2h_full_d;
      mb_c2h_data_q       <= mb_c2h_data_d;
      mbox_c2h_ready_o    <= ~mb_c2h_full_d;
      mb_h2c_overflow_q   <= mb_h2c_overflow_d;
      mb_c2h_empty_read_q <= mb_c2h_empty_read_d;
    end
  end

  always @(*) begin
    mb_c2h_data_o = {IW_REC_DATA_W{1'b0}};
    if (mb_c2h_full_q) begin
      mb_c2h_data_o = mb_c2h_data_q;
    end
  end

  assign mbox_h2c_valid_o    = mb_h2c_full_q;
  assign mb_h2c_full_o       = mb_h2c_full_q;
  assign mb_c2h_full_o       = mb_c2h_full_q;
  assign mb_h2c_overflow_o   = mb_h2c_overflow_q;
  assign mb_c2h_empty_read_o = mb_c2h_empty_read_q;

endmodule
