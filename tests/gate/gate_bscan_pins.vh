// imp_bscan in its default configuration for the gate-level benches, included inside the
// bench module after its trst_ni: the chain constants, the block's pins, the pads' feedback
// from the board, the netlist instance and the outputs in one vector.

  // Default configuration ("Default configuration"): 4 inputs, 4 outputs on enable cell 0,
  // 2 bidirectional pins; field p of the order is the cell index at chain position p.
  localparam integer GB_NUM_IN = 4;
  localparam integer GB_NUM_OUT = 4;
  localparam integer GB_NUM_BIDIR = 2;
  localparam integer GB_L = 13;
  localparam [8*GB_L-1:0] GB_CHAIN_ORDER = {
    8'd0, 8'd1, 8'd2, 8'd3, 8'd9, 8'd10, 8'd11, 8'd12, 8'd7, 8'd6, 8'd5, 8'd4, 8'd8
  };
  // Cell indices ("Parameters"): inputs from 0, outputs from 4, the one enable cell 8,
  // then a data and a control cell per bidirectional pin from 9.
  localparam integer GB_CELL_OUT = 4;
  localparam integer GB_CELL_OUT_EN = 8;
  localparam integer GB_CELL_BIDIR = 9;

  reg                     tck_i;
  reg                     tms_i;
  reg                     tdi_i;
  wire                    tdo_o;
  wire                    tdo_oe_o;
  reg  [   GB_NUM_IN-1:0] pad_in_i;
  wire [   GB_NUM_IN-1:0] core_in_o;
  reg  [  GB_NUM_OUT-1:0] core_out_i;
  reg  [             0:0] core_out_en_i;
  wire [  GB_NUM_OUT-1:0] pad_out_o;
  wire [  GB_NUM_OUT-1:0] pad_out_en_o;
  reg  [GB_NUM_BIDIR-1:0] core_bidir_out_i;
  reg  [GB_NUM_BIDIR-1:0] core_bidir_en_i;
  wire [GB_NUM_BIDIR-1:0] core_bidir_in_o;
  wire [GB_NUM_BIDIR-1:0] pad_bidir_in_i;
  wire [GB_NUM_BIDIR-1:0] pad_bidir_out_o;
  wire [GB_NUM_BIDIR-1:0] pad_bidir_en_o;
  // The board's level on each bidirectional pin when no one drives it.
  reg  [GB_NUM_BIDIR-1:0] gb_board_bidir;

  // A bidirectional pad feeds its input buffer back: the driven level while enabled.
  genvar pin_index;
  generate
    for (pin_index = 0; pin_index < GB_NUM_BIDIR; pin_index = pin_index + 1) begin : g_pad
      assign pad_bidir_in_i[pin_index] = pad_bidir_en_o[pin_index] ?
          pad_bidir_out_o[pin_index] : gb_board_bidir[pin_index];
    end
  endgenerate

  // The netlist is mapped in the default configuration and has no parameters.
  imp_bscan u_dut (
      .tck_i           (tck_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .trst_ni         (trst_ni),
      .tdo_o           (tdo_o),
      .tdo_oe_o        (tdo_oe_o),
      .pad_in_i        (pad_in_i),
      .core_in_o       (core_in_o),
      .core_out_i      (core_out_i),
      .core_out_en_i   (core_out_en_i),
      .pad_out_o       (pad_out_o),
      .pad_out_en_o    (pad_out_en_o),
      .core_bidir_out_i(core_bidir_out_i),
      .core_bidir_en_i (core_bidir_en_i),
      .core_bidir_in_o (core_bidir_in_o),
      .pad_bidir_in_i  (pad_bidir_in_i),
      .pad_bidir_out_o (pad_bidir_out_o),
      .pad_bidir_en_o  (pad_bidir_en_o)
  );

  // Every control and pin output of the block but tdo_o, in one vector: pad_out_o,
  // pad_out_en_o, pad_bidir_out_o, pad_bidir_en_o, core_in_o, core_bidir_in_o, tdo_oe_o.
  wire [18:0] gb_outputs = {
    pad_out_o, pad_out_en_o, pad_bidir_out_o, pad_bidir_en_o, core_in_o, core_bidir_in_o, tdo_oe_o
  };

  // ---- the specification's chain: cell at a position and position of a cell ----
  function integer gb_cell_at;
    input integer position;
    begin
      gb_cell_at = GB_CHAIN_ORDER[8*position+:8];
    end
  endfunction

  function integer gb_position_of;
    input integer cell_index;
    integer position;
    begin
      gb_position_of = -1;
      for (position = 0; position < GB_L; position = position + 1) begin
        if (gb_cell_at(position) == cell_index) gb_position_of = position;
      end
    end
  endfunction
