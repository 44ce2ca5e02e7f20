// Cell test wrapper: the observe-only cell and the update cell with both safe values,
// on one TCK, one TRST_n and one set of decodes, each with its own parallel and scan
// inputs.
module tb_bscan_cells (
    input  wire       tck_i,
    input  wire       trst_ni,
    input  wire       capture_dr_i,
    input  wire       shift_dr_i,
    input  wire       update_dr_i,
    input  wire       reset_i,
    input  wire [2:0] capture_i,
    input  wire [2:0] scan_i,
    output wire [2:0] scan_o,
    output wire [1:0] update_o
);

  ib_cell_obs u_cell_obs (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .ib_capture_dr_i(capture_dr_i),
      .ib_shift_dr_i  (shift_dr_i),
      .ib_capture_i   (capture_i[0]),
      .ib_scan_i      (scan_i[0]),
      .ib_scan_o      (scan_o[0])
  );

  ib_cell_upd #(
      .SAFE(1'b0)
  ) u_cell_upd_safe0 (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .ib_capture_dr_i(capture_dr_i),
      .ib_shift_dr_i  (shift_dr_i),
      .ib_capture_i   (capture_i[1]),
      .ib_scan_i      (scan_i[1]),
      .ib_scan_o      (scan_o[1]),
      .ib_reset_i     (reset_i),
      .ib_update_dr_i (update_dr_i),
      .ib_update_o    (update_o[0])
  );

  ib_cell_upd #(
      .SAFE(1'b1)
  ) u_cell_upd_safe1 (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .ib_capture_dr_i(capture_dr_i),
      .ib_shift_dr_i  (shift_dr_i),
      .ib_capture_i   (capture_i[2]),
      .ib_scan_i      (scan_i[2]),
      .ib_scan_o      (scan_o[2]),
      .ib_reset_i     (reset_i),
      .ib_update_dr_i (update_dr_i),
      .ib_update_o    (update_o[1])
  );
endmodule
