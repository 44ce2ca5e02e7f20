// imp_bscan boundary register without a TAP: one cell per chain position in the order
// CHAIN_ORDER gives, the update stage and the pin muxes; driven by the decodes and mode
// lines of a TAP (imp_bscan's own, or imp-watch's external boundary-scan port).
module imp_bscan_chain #(
    parameter integer NUM_IN = 4,
    parameter integer NUM_OUT = 4,
    parameter integer NUM_OUT_EN = 1,
    parameter integer NUM_BIDIR = 2,
    parameter [8*NUM_OUT-1:0] OUT_EN_MAP = {(8 * NUM_OUT) {1'b0}},
    parameter [8*(NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR)-1:0] CHAIN_ORDER = {
      8'd0, 8'd1, 8'd2, 8'd3, 8'd9, 8'd10, 8'd11, 8'd12, 8'd7, 8'd6, 8'd5, 8'd4, 8'd8
    },
    parameter [NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR-1:0] SAFE_VALUE = 13'h004A
) (
    input  wire                  tck_i,
    input  wire                  trst_ni,
    input  wire                  bscan_reset_i,
    input  wire                  bscan_capture_dr_i,
    input  wire                  bscan_shift_dr_i,
    input  wire                  bscan_update_dr_i,
    input  wire                  bscan_tdi_i,
    output wire                  bscan_tdo_o,
    input  wire                  bscan_extest_i,
    input  wire                  bscan_clamp_i,
    input  wire                  bscan_highz_i,
    // Pins and core
    input  wire [    NUM_IN-1:0] pad_in_i,
    output wire [    NUM_IN-1:0] core_in_o,
    input  wire [   NUM_OUT-1:0] core_out_i,
    input  wire [NUM_OUT_EN-1:0] core_out_en_i,
    output wire [   NUM_OUT-1:0] pad_out_o,
    output wire [   NUM_OUT-1:0] pad_out_en_o,
    input  wire [ NUM_BIDIR-1:0] core_bidir_out_i,
    input  wire [ NUM_BIDIR-1:0] core_bidir_en_i,
    output wire [ NUM_BIDIR-1:0] core_bidir_in_o,
    input  wire [ NUM_BIDIR-1:0] pad_bidir_in_i,
    output wire [ NUM_BIDIR-1:0] pad_bidir_out_o,
    output wire [ NUM_BIDIR-1:0] pad_bidir_en_o
);
  `include "imp_bscan_defs.vh"

  // Chain length, and the number of cells with an update stage (every cell index from
  // NUM_IN up: outputs, output-enable cells, then data and control of each bidir pin).
  localparam integer IB_LEN = NUM_IN + NUM_OUT + NUM_OUT_EN + 2 * NUM_BIDIR;
  localparam integer IB_UPD_LEN = IB_LEN - NUM_IN;
  // Update-stage index of the first output-enable cell and of the first bidir cell.
  localparam integer IB_UPD_EN_BASE = NUM_OUT;
  localparam integer IB_UPD_BIDIR_BASE = NUM_OUT + NUM_OUT_EN;

  // 1 when CHAIN_ORDER names every cell index exactly once.
  function integer ib_order_ok;
    input [IB_FIELD_W*IB_LEN-1:0] order;
    integer position;
    integer cell_index;
    integer seen;
    begin
      ib_order_ok = 1;
      for (cell_index = 0; cell_index < IB_LEN; cell_index = cell_index + 1) begin
        seen = 0;
        for (position = 0; position < IB_LEN; position = position + 1) begin
          if ({24'd0, order[IB_FIELD_W*position+:IB_FIELD_W]} == cell_index) begin
            seen = seen + 1;
          end
        end
        if (seen != 1) begin
          ib_order_ok = 0;
        end
      end
    end
  endfunction

  // 1 when every OUT_EN_MAP field names an enable cell and every enable cell is used.
  function integer ib_en_map_ok;
    input [IB_FIELD_W*NUM_OUT-1:0] en_map;
    integer out_index;
    integer en_index;
    integer seen;
    begin
      ib_en_map_ok = 1;
      for (out_index = 0; out_index < NUM_OUT; out_index = out_index + 1) begin
        if ({24'd0, en_map[IB_FIELD_W*out_index+:IB_FIELD_W]} >= NUM_OUT_EN) begin
          ib_en_map_ok = 0;
        end
      end
      for (en_index = 0; en_index < NUM_OUT_EN; en_index = en_index + 1) begin
        seen = 0;
        for (out_index = 0; out_index < NUM_OUT; out_index = out_index + 1) begin
          if ({24'd0, en_map[IB_FIELD_W*out_index+:IB_FIELD_W]} == en_index) begin
            seen = seen + 1;
          end
        end
        if (seen == 0) begin
          ib_en_map_ok = 0;
        end
      end
    end
  endfunction

  // Any illegal parameter value stops elaboration on a module that does not exist.
  generate
    if (NUM_IN < 1 || NUM_IN > IB_NUM_MAX || NUM_OUT < 1 || NUM_OUT > IB_NUM_MAX ||
        NUM_OUT_EN < 1 || NUM_OUT_EN > NUM_OUT || NUM_BIDIR < 1 || NUM_BIDIR > IB_NUM_MAX ||
        IB_LEN > IB_LEN_MAX || ib_order_ok(
            CHAIN_ORDER
        ) != 1 || ib_en_map_ok(
            OUT_EN_MAP
        ) != 1) begin : g_unsupported_parameter
      ib_unsupported_parameter u_unsupported_parameter ();
    end
  endgenerate

  // Capture values by cell index.
  wire [    IB_LEN-1:0] ib_capture_by_cell;
  // Shift stage by chain position, and what each position shifts in.
  wire [    IB_LEN-1:0] ib_scan;
  wire [    IB_LEN-1:0] ib_scan_in = {bscan_tdi_i, ib_scan[IB_LEN-1:1]};
  // Update stage by update-stage index (cell index - NUM_IN).
  wire [IB_UPD_LEN-1:0] ib_update;

  // Pins from the update stage in EXTEST, CLAMP and HIGHZ; enables from it in EXTEST and
  // CLAMP, forced off in HIGHZ. The mode lines are flops of the TAP, one at a time.
  wire                  ib_test_data = bscan_extest_i || bscan_clamp_i || bscan_highz_i;
  wire                  ib_test_en = bscan_extest_i || bscan_clamp_i;

  genvar index;
  generate
    for (index = 0; index < NUM_BIDIR; index = index + 1) begin : g_bidir_capture
      assign ib_capture_by_cell[NUM_IN+NUM_OUT+NUM_OUT_EN+2*index]   = pad_bidir_in_i[index];
      assign ib_capture_by_cell[NUM_IN+NUM_OUT+NUM_OUT_EN+2*index+1] = core_bidir_en_i[index];
    end
  endgenerate
  assign ib_capture_by_cell[NUM_IN-1:0]                                 = pad_in_i;
  assign ib_capture_by_cell[NUM_IN+NUM_OUT-1:NUM_IN]                    = core_out_i;
  assign ib_capture_by_cell[NUM_IN+NUM_OUT+NUM_OUT_EN-1:NUM_IN+NUM_OUT] = core_out_en_i;

  // One cell per chain position; the cell index at the position decides its kind.
  generate
    for (index = 0; index < IB_LEN; index = index + 1) begin : g_cell
      localparam integer CELL = {24'd0, CHAIN_ORDER[IB_FIELD_W*index+:IB_FIELD_W]};
      if (CELL < NUM_IN) begin : g_obs
        ib_cell_obs u_cell (
            .tck_i          (tck_i),
            .trst_ni        (trst_ni),
            .ib_capture_dr_i(bscan_capture_dr_i),
            .ib_shift_dr_i  (bscan_shift_dr_i),
            .ib_capture_i   (ib_capture_by_cell[CELL]),
            .ib_scan_i      (ib_scan_in[index]),
            .ib_scan_o      (ib_scan[index])
        );
      end else begin : g_upd
        ib_cell_upd #(
            .SAFE(SAFE_VALUE[index])
        ) u_cell (
            .tck_i          (tck_i),
            .trst_ni        (trst_ni),
            .ib_reset_i     (bscan_reset_i),
            .ib_capture_dr_i(bscan_capture_dr_i),
            .ib_shift_dr_i  (bscan_shift_dr_i),
            .ib_update_dr_i (bscan_update_dr_i),
            .ib_capture_i   (ib_capture_by_cell[CELL]),
            .ib_scan_i      (ib_scan_in[index]),
            .ib_scan_o      (ib_scan[index]),
            .ib_update_o    (ib_update[CELL-NUM_IN])
        );
      end
    end
  endgenerate

  // Pin muxes.
  generate
    for (index = 0; index < NUM_OUT; index = index + 1) begin : g_out
      localparam integer EN = {24'd0, OUT_EN_MAP[IB_FIELD_W*index+:IB_FIELD_W]};
      assign pad_out_o[index] = ib_test_data ? ib_update[index] : core_out_i[index];
      assign pad_out_en_o[index] = bscan_highz_i ? 1'b0 :
          ib_test_en ? ib_update[IB_UPD_EN_BASE+EN] : core_out_en_i[EN];
    end
    for (index = 0; index < NUM_BIDIR; index = index + 1) begin : g_bidir
      assign pad_bidir_out_o[index] =
          ib_test_data ? ib_update[IB_UPD_BIDIR_BASE+2*index] : core_bidir_out_i[index];
      assign pad_bidir_en_o[index] = bscan_highz_i ? 1'b0 :
          ib_test_en ? ib_update[IB_UPD_BIDIR_BASE+2*index+1] : core_bidir_en_i[index];
    end
  endgenerate

  // Observe-only input cells: the core always sees the pins.
  assign core_in_o       = pad_in_i;
  assign core_bidir_in_o = pad_bidir_in_i;
  assign bscan_tdo_o     = ib_scan[0];

endmodule
