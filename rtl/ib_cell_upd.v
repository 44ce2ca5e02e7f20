// imp_bscan cell with an update stage: capture/shift flop on rising TCK and an update
// flop on falling TCK that resets to the cell's safe value; output, control and
// bidirectional cells.
module ib_cell_upd #(
    parameter [0:0] SAFE = 1'b0
) (
    input  wire tck_i,
    input  wire trst_ni,
    input  wire ib_reset_i,
    input  wire ib_capture_dr_i,
    input  wire ib_shift_dr_i,
    input  wire ib_update_dr_i,
    input  wire ib_capture_i,
    input  wire ib_scan_i,
    output wire ib_scan_o,
    output wire ib_update_o
);
  `include "imp_bscan_defs.vh"

  reg ib_shift_q;
  reg ib_update_q;

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_shift_q <= 1'b0;
    end else if (ib_capture_dr_i) begin
      ib_shift_q <= ib_capture_i;
    end else if (ib_shift_dr_i) begin
      ib_shift_q <= ib_scan_i;
    end
  end

  // Update on falling TCK so that the pin changes half a period after the last rising
  // edge of the scan, with the shift stage steady; any shift count is taken.
  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ib_update_q <= SAFE;
    end else if (ib_reset_i) begin
      ib_update_q <= SAFE;
    end else if (ib_update_dr_i) begin
      ib_update_q <= ib_shift_q;
    end
  end

  assign ib_scan_o   = ib_shift_q;
  assign ib_update_o = ib_update_q;

endmodule
