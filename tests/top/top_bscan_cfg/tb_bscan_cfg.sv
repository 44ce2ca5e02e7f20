// imp_bscan in a configuration given by its pin counts and a chain-order formula:
// position p holds cell index (ORDER_MUL * p + ORDER_ADD) mod L, the safe value of
// position p is 1 when (5p + 1) mod 3 is 0, and output k is on enable cell
// k mod NUM_OUT_EN. ib::Config::formula() computes the same configuration.
module tb_bscan_cfg #(
    parameter integer NUM_IN     = 1,
    parameter integer NUM_OUT    = 1,
    parameter integer NUM_OUT_EN = 1,
    parameter integer NUM_BIDIR  = 1,
    parameter integer ORDER_MUL  = 2,
    parameter integer ORDER_ADD  = 1
) (
    input  wire                  tck_i,
    input  wire                  tms_i,
    input  wire                  tdi_i,
    input  wire                  trst_ni,
    output wire                  tdo_o,
    output wire                  tdo_oe_o,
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
  localparam integer L = NUM_IN + NUM_OUT + NUM_OUT_EN + 2 * NUM_BIDIR;

  function automatic [8*L-1:0] order_f(input integer unused);
    integer p;
    begin
      order_f = {8 * L{1'b0}};
      for (p = 0; p < L; p = p + 1) order_f[8*p+:8] = 8'((ORDER_MUL * p + ORDER_ADD) % L);
    end
  endfunction

  function automatic [L-1:0] safe_f(input integer unused);
    integer p;
    begin
      safe_f = {L{1'b0}};
      for (p = 0; p < L; p = p + 1) safe_f[p] = ((5 * p + 1) % 3) == 0;
    end
  endfunction

  function automatic [8*NUM_OUT-1:0] map_f(input integer unused);
    integer k;
    begin
      map_f = {8 * NUM_OUT{1'b0}};
      for (k = 0; k < NUM_OUT; k = k + 1) map_f[8*k+:8] = 8'(k % NUM_OUT_EN);
    end
  endfunction

  imp_bscan #(
      .NUM_IN      (NUM_IN),
      .NUM_OUT     (NUM_OUT),
      .NUM_OUT_EN  (NUM_OUT_EN),
      .NUM_BIDIR   (NUM_BIDIR),
      .OUT_EN_MAP  (map_f(0)),
      .CHAIN_ORDER (order_f(0)),
      .SAFE_VALUE  (safe_f(0)),
      .IDCODE_VALUE(32'h1B5C0A3D)
  ) u_bscan (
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
endmodule
