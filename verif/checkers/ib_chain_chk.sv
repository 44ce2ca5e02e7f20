// imp_bscan boundary register checker: the pins equal the core values whenever no mode
// line is 1, equal the update stage in EXTEST and CLAMP, have every enable off in HIGHZ,
// and the core always sees the pins. Bound into every imp_bscan_chain.
module ib_chain_chk #(
    parameter integer                                                 NUM_IN      = 4,
    parameter integer                                                 NUM_OUT     = 4,
    parameter integer                                                 NUM_OUT_EN  = 1,
    parameter integer                                                 NUM_BIDIR   = 2,
    parameter         [                                8*NUM_OUT-1:0] OUT_EN_MAP  = 0,
    parameter         [8*(NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR)-1:0] CHAIN_ORDER = 0,
    parameter         [    NUM_IN+NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR-1:0] SAFE_VALUE  = 0
) (
    input wire                                      tck_i,
    input wire                                      trst_ni,
    input wire                                      bscan_reset_i,
    input wire                                      bscan_extest_i,
    input wire                                      bscan_clamp_i,
    input wire                                      bscan_highz_i,
    input wire [                        NUM_IN-1:0] pad_in_i,
    input wire [                        NUM_IN-1:0] core_in_o,
    input wire [                       NUM_OUT-1:0] core_out_i,
    input wire [                    NUM_OUT_EN-1:0] core_out_en_i,
    input wire [                       NUM_OUT-1:0] pad_out_o,
    input wire [                       NUM_OUT-1:0] pad_out_en_o,
    input wire [                     NUM_BIDIR-1:0] core_bidir_out_i,
    input wire [                     NUM_BIDIR-1:0] core_bidir_en_i,
    input wire [                     NUM_BIDIR-1:0] core_bidir_in_o,
    input wire [                     NUM_BIDIR-1:0] pad_bidir_in_i,
    input wire [                     NUM_BIDIR-1:0] pad_bidir_out_o,
    input wire [                     NUM_BIDIR-1:0] pad_bidir_en_o,
    input wire [NUM_OUT+NUM_OUT_EN+2*NUM_BIDIR-1:0] ib_update
);
  // Checker model of the pin values, from the cell-index layout of the specification:
  // update-stage index k is output k, NUM_OUT + g enable cell g, NUM_OUT + NUM_OUT_EN +
  // 2b and + 2b + 1 the data and control cells of bidirectional pin b.
  reg     [  NUM_OUT-1:0] chk_core_en;
  reg     [  NUM_OUT-1:0] chk_upd_out;
  reg     [  NUM_OUT-1:0] chk_upd_en;
  reg     [NUM_BIDIR-1:0] chk_upd_bidir_out;
  reg     [NUM_BIDIR-1:0] chk_upd_bidir_en;
  integer                 chk_index;
  always @(*) begin
    for (chk_index = 0; chk_index < NUM_OUT; chk_index = chk_index + 1) begin
      chk_core_en[chk_index] = core_out_en_i[OUT_EN_MAP[8*chk_index+:8]];
      chk_upd_out[chk_index] = ib_update[chk_index];
      chk_upd_en[chk_index]  = ib_update[NUM_OUT+OUT_EN_MAP[8*chk_index+:8]];
    end
    for (chk_index = 0; chk_index < NUM_BIDIR; chk_index = chk_index + 1) begin
      chk_upd_bidir_out[chk_index] = ib_update[NUM_OUT+NUM_OUT_EN+2*chk_index];
      chk_upd_bidir_en[chk_index]  = ib_update[NUM_OUT+NUM_OUT_EN+2*chk_index+1];
    end
  end

  wire chk_function = !bscan_extest_i && !bscan_clamp_i && !bscan_highz_i;
  wire chk_driven = bscan_extest_i || bscan_clamp_i;

  reg  chk_live_q;
  initial chk_live_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_live_q <= 1'b0;
    end else begin
      chk_live_q <= 1'b1;
    end
  end

  // Checked at rising TCK, where neither the mode flops nor the update stage change (both
  // are falling-edge flops); the core values are the testbench's, steady at the edge.
  a_function_pins :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_function |->
      pad_out_o == core_out_i && pad_out_en_o == chk_core_en &&
      pad_bidir_out_o == core_bidir_out_i && pad_bidir_en_o == core_bidir_en_i);
  a_test_pins :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_driven |->
      pad_out_o == chk_upd_out && pad_out_en_o == chk_upd_en &&
      pad_bidir_out_o == chk_upd_bidir_out && pad_bidir_en_o == chk_upd_bidir_en);
  a_highz_pins :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      bscan_highz_i |->
      pad_out_en_o == 0 && pad_bidir_en_o == 0 && pad_out_o == chk_upd_out &&
      pad_bidir_out_o == chk_upd_bidir_out);
  // The mode lines come from the TAP's IR; started without TRST_n they are known only
  // after the first Test-Logic-Reset (the TAP's own checker covers Update-IR too).
  reg chk_mode_known_q;
  initial chk_mode_known_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_mode_known_q <= 1'b1;
    end else if (bscan_reset_i) begin
      chk_mode_known_q <= 1'b1;
    end
  end
  a_one_mode :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_mode_known_q || bscan_reset_i |-> $onehot0(
      {bscan_extest_i, bscan_clamp_i, bscan_highz_i}
  ));
  a_core_sees_pins :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      core_in_o == pad_in_i && core_bidir_in_o == pad_bidir_in_i);

  // TRST_n: function pins whatever the update stage holds.
  a_trst_function :
  assert property (@(posedge tck_i)
      !trst_ni |->
      pad_out_o == core_out_i && pad_out_en_o == chk_core_en &&
      pad_bidir_out_o == core_bidir_out_i && pad_bidir_en_o == core_bidir_en_i);

endmodule

bind imp_bscan_chain ib_chain_chk #(
    .NUM_IN     (NUM_IN),
    .NUM_OUT    (NUM_OUT),
    .NUM_OUT_EN (NUM_OUT_EN),
    .NUM_BIDIR  (NUM_BIDIR),
    .OUT_EN_MAP (OUT_EN_MAP),
    .CHAIN_ORDER(CHAIN_ORDER),
    .SAFE_VALUE (SAFE_VALUE)
) u_ib_chain_chk (.*);
