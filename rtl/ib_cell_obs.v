// imp_bscan observe-only cell: a capture/shift flop on rising TCK with no update stage,
// for the input pins, whose path from pad to core stays a plain wire.
module ib_cell_obs (
    input  wire tck_i,
    input  wire trst_ni,
    input  wire ib_capture_dr_i,
    input  wire ib_shift_dr_i,
    input  wire ib_capture_i,
    input  wire ib_scan_i,
    output wire ib_scan_o
);
  `include "imp_bscan_defs.vh"

  reg ib_shift_q;

  // Capture-DR loads the pin, Shift-DR the neighbour towards TDI; otherwise hold.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_shift_q <= 1'b0;
    end else if (ib_capture_dr_i) begin
      ib_shift_q <= ib_capture_i;
    end else if (ib_shift_dr_i) begin
      ib_shift_q <= ib_scan_i;
    end
  end

  assign ib_scan_o = ib_shift_q;

endmodule
