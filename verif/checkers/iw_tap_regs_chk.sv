// imp-watch TAP registers checker: IR and select-register updates, capture and shift of
// every data register, the shift counter, the Update-DR decodes, the access window and
// TDO, and the external boundary-scan port's decodes and mode lines, bound into every
// iw_tap_regs.
module iw_tap_regs_chk #(
    parameter         [31:0] IDCODE_VALUE = 32'h2A3B4C5D,
    parameter integer        EXT_BSCAN    = 0
) (
    input wire        tck_i,
    input wire        trst_ni,
    input wire        tdi_i,
    input wire        tf_reset_i,
    input wire        tf_capture_dr_i,
    input wire        tf_shift_dr_i,
    input wire        tf_update_dr_i,
    input wire        tf_capture_ir_i,
    input wire        tf_shift_ir_i,
    input wire        tf_update_ir_i,
    input wire        jc_ready_i,
    input wire [36:0] js_rsp_i,
    input wire        tdo_o,
    input wire        tdo_oe_o,
    input wire [37:0] tr_record_o,
    input wire        tr_launch_o,
    input wire        tr_overrun_o,
    input wire        tr_len_err_o,
    input wire        tr_window_o,
    input wire [ 3:0] tr_ir_shift_q,
    input wire [ 3:0] tr_ir_q,
    input wire        tr_bypass_q,
    input wire [31:0] tr_idcode_shift_q,
    input wire [ 3:0] tr_sel_shift_q,
    input wire [ 3:0] tr_sel_q,
    input wire [37:0] tr_dbg_shift_q,
    input wire        tr_cap_ready_q,
    input wire [ 5:0] tr_count_q,
    input wire        tr_window_q,
    input wire        bscan_tdo_i,
    input wire        tr_bscan_select_o,
    input wire        tr_bscan_reset_o,
    input wire        tr_bscan_capture_dr_o,
    input wire        tr_bscan_shift_dr_o,
    input wire        tr_bscan_update_dr_o,
    input wire        tr_bscan_tdi_o,
    input wire        tr_bscan_extest_o,
    input wire        tr_bscan_clamp_o,
    input wire        tr_bscan_highz_o
);
  `include "imp_watch_defs.vh"

  localparam [5:0] CHK_COUNT_SEL = 6'd4;
  localparam [5:0] CHK_COUNT_DEBUG = 6'd38;

  // Checker model of the instruction decode, from the opcode table of the specification.
  wire chk_scan_n = (tr_ir_q == IW_IR_SCAN_N);
  wire chk_idcode = (tr_ir_q == IW_IR_IDCODE);
  wire chk_debug = (tr_ir_q == IW_IR_INTEST) && (tr_sel_q == IW_CHAIN_DEBUG);
  // The external register: EXTEST or SAMPLE/PRELOAD, only with the port present.
  wire chk_port = (EXT_BSCAN == 1);
  wire chk_ext = chk_port && ((tr_ir_q == IW_IR_EXTEST) || (tr_ir_q == IW_IR_SAMPLE));
  wire chk_one_bit = !chk_scan_n && !chk_idcode && !chk_debug && !chk_ext;
  wire chk_count_debug = (tr_count_q == CHK_COUNT_DEBUG);
  wire chk_count_sel = (tr_count_q == CHK_COUNT_SEL);
  wire chk_shift_debug = tf_shift_dr_i && chk_debug;

  reg  chk_dr_bit0;
  always @(*) begin
    chk_dr_bit0 = tr_bypass_q;
    if (chk_scan_n) chk_dr_bit0 = tr_sel_shift_q[0];
    if (chk_idcode) chk_dr_bit0 = tr_idcode_shift_q[0];
    if (chk_debug) chk_dr_bit0 = tr_dbg_shift_q[0];
    if (chk_ext) chk_dr_bit0 = bscan_tdo_i;
  end

  // Values at the previous rising edge, for the properties that look one edge back.
  reg        chk_trst_prev_q;
  reg        chk_tdi_prev_q;
  reg [ 3:0] chk_ir_shift_prev_q;
  reg [ 3:0] chk_ir_prev_q;
  reg        chk_bypass_prev_q;
  reg [31:0] chk_idcode_prev_q;
  reg [ 3:0] chk_sel_shift_prev_q;
  reg [ 3:0] chk_sel_prev_q;
  reg [37:0] chk_dbg_prev_q;
  reg        chk_ready_prev_q;
  reg [36:0] chk_rsp_prev_q;
  reg [ 5:0] chk_count_prev_q;
  reg        chk_window_prev_q;
  reg [ 2:0] chk_mode_prev_q;
  always @(posedge tck_i) begin
    chk_mode_prev_q      <= {tr_bscan_extest_o, tr_bscan_clamp_o, tr_bscan_highz_o};
    chk_trst_prev_q      <= trst_ni;
    chk_tdi_prev_q       <= tdi_i;
    chk_ir_shift_prev_q  <= tr_ir_shift_q;
    chk_ir_prev_q        <= tr_ir_q;
    chk_bypass_prev_q    <= tr_bypass_q;
    chk_idcode_prev_q    <= tr_idcode_shift_q;
    chk_sel_shift_prev_q <= tr_sel_shift_q;
    chk_sel_prev_q       <= tr_sel_q;
    chk_dbg_prev_q       <= tr_dbg_shift_q;
    chk_ready_prev_q     <= jc_ready_i;
    chk_rsp_prev_q       <= js_rsp_i;
    chk_count_prev_q     <= tr_count_q;
    chk_window_prev_q    <= tr_window_o;
  end
  wire [5:0] chk_count_next =
      (chk_count_prev_q == IW_DR_COUNT_MAX) ? IW_DR_COUNT_MAX : chk_count_prev_q + 6'd1;
  wire [37:0] chk_dbg_capture = chk_ready_prev_q ? {1'b1, chk_rsp_prev_q} : 38'd0;

  // Live after a rising edge with TRST_n high. TRST_n clears it asynchronously, so a
  // TRST_n pulse between two TCK edges (TCK stopped) also ends every attempt in flight:
  // the simulator evaluates disable iff only at clock ticks. Cleared at time zero, so a
  // start without TRST_n is checked from its second edge, once the look-back values exist.
  reg chk_live_q;
  initial chk_live_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_live_q <= 1'b0;
    end else begin
      chk_live_q <= 1'b1;
    end
  end

  // Instruction register. The IR is a falling-edge flop: at a rising edge it shows the
  // update made on the falling edge of the state sampled at the same rising edge.
  a_ir_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_ir_q != chk_ir_prev_q |->
      (tf_update_ir_i && tr_ir_q == tr_ir_shift_q) || (tf_reset_i && tr_ir_q == IW_IR_IDCODE));
  a_ir_update :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_ir_i |-> tr_ir_q == tr_ir_shift_q);
  a_ir_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_reset_i |-> tr_ir_q == IW_IR_IDCODE);
  a_ir_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_ir_i |=> tr_ir_shift_q == IW_IR_CAPTURE);
  a_ir_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_ir_i |=> tr_ir_shift_q == {chk_tdi_prev_q, chk_ir_shift_prev_q[3:1]});

  // Scan-chain select register: loaded only by an Update-DR of SCAN_N after four shifts.
  a_sel_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_sel_q != chk_sel_prev_q |->
      (tf_update_dr_i && chk_scan_n && chk_count_sel && tr_sel_q == tr_sel_shift_q) ||
      (tf_reset_i && tr_sel_q == IW_SEL_RESET));
  a_sel_load :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_dr_i && chk_scan_n && chk_count_sel |-> tr_sel_q == tr_sel_shift_q);
  a_sel_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_reset_i |-> tr_sel_q == IW_SEL_RESET);
  a_sel_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_scan_n |=> tr_sel_shift_q == IW_SEL_CAPTURE);
  a_sel_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i && chk_scan_n |=>
      tr_sel_shift_q == {chk_tdi_prev_q, chk_sel_shift_prev_q[3:1]});

  // IDCODE and the one-bit register.
  a_idcode_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_idcode |=> tr_idcode_shift_q == IDCODE_VALUE);
  a_idcode_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i && chk_idcode |=>
      tr_idcode_shift_q == {chk_tdi_prev_q, chk_idcode_prev_q[31:1]});
  a_one_bit_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_one_bit |=> !tr_bypass_q);
  a_one_bit_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i && chk_one_bit |=> tr_bypass_q == chk_tdi_prev_q);

  // Debug chain: READY-gated capture, shift, and no other change, so the record is steady
  // through Update-DR; the record port is the chain.
  a_dbg_capture :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_debug |=> tr_dbg_shift_q == chk_dbg_capture);
  a_dbg_capture_ready :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_debug |=> tr_cap_ready_q == chk_ready_prev_q);
  a_dbg_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_shift_debug |=> tr_dbg_shift_q == {chk_tdi_prev_q, chk_dbg_prev_q[37:1]});
  a_dbg_hold :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      !(chk_debug && (tf_capture_dr_i || tf_shift_dr_i)) |=> tr_dbg_shift_q == chk_dbg_prev_q);
  a_record_is_chain :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_record_o == tr_dbg_shift_q);

  // Shift counter: cleared in Capture-DR, counts Shift-DR edges, saturates.
  a_count_clear :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i |=> tr_count_q == 0);
  a_count_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i |=> tr_count_q == chk_count_next);
  a_count_hold :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      !tf_capture_dr_i && !tf_shift_dr_i && !tf_reset_i |=> tr_count_q == chk_count_prev_q);

  // Update-DR decodes.
  a_launch_only_count_38 :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_launch_o |-> tf_update_dr_i && chk_debug && chk_count_debug && tr_cap_ready_q);
  a_launch_when_due :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_dr_i && chk_debug && chk_count_debug && tr_cap_ready_q |-> tr_launch_o);
  a_overrun_decode :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_overrun_o == (tf_update_dr_i && chk_debug && chk_count_debug && !tr_cap_ready_q));
  a_len_err_decode :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_len_err_o ==
      (tf_update_dr_i && ((chk_debug && !chk_count_debug) || (chk_scan_n && !chk_count_sel))));

  // Access window: set leaving Capture-DR of the debug chain, cleared leaving Update-DR
  // or in Test-Logic-Reset, otherwise held.
  a_window_set :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_i && chk_debug |=> tr_window_o);
  a_window_clear :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_dr_i || tf_reset_i |=> !tr_window_o);
  a_window_hold :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      !(tf_capture_dr_i && chk_debug) && !tf_update_dr_i && !tf_reset_i |=>
      tr_window_o == chk_window_prev_q);

  // TDO pad: enable only after the falling edge of a Shift state; data is bit 0 of the
  // register being shifted. Both are falling-edge flops, sampled here at the next rise.
  a_tdo_oe_only_shift :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tdo_oe_o == (tf_shift_dr_i || tf_shift_ir_i));
  a_tdo_shift_ir :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_ir_i |-> tdo_o == tr_ir_shift_q[0]);
  a_tdo_shift_dr :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_i |-> tdo_o == chk_dr_bit0);

  // External boundary-scan port. The mode lines are falling-edge flops loaded with the
  // IR: at a rising edge they show the IR's opcode, and they change only in Update-IR or
  // Test-Logic-Reset. Without the port every output is 0.
  // Started without TRST_n, the IR and the mode flops hold unrelated values until the
  // first Test-Logic-Reset or Update-IR (specification, "Clocks and resets"), which the
  // decode checks wait for.
  reg chk_mode_known_q;
  initial chk_mode_known_q = 1'b0;
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      chk_mode_known_q <= 1'b1;
    end else if (tf_reset_i || tf_update_ir_i) begin
      chk_mode_known_q <= 1'b1;
    end
  end
  wire chk_mode_known = chk_mode_known_q || tf_reset_i || tf_update_ir_i || !chk_port;
  a_bscan_mode_decode :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_mode_known |-> tr_bscan_extest_o == (chk_port && tr_ir_q == IW_IR_EXTEST) &&
      tr_bscan_clamp_o == (chk_port && tr_ir_q == IW_IR_CLAMP) &&
      tr_bscan_highz_o == (chk_port && tr_ir_q == IW_IR_HIGHZ));
  a_bscan_mode_change_legal :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      {tr_bscan_extest_o, tr_bscan_clamp_o, tr_bscan_highz_o} != chk_mode_prev_q |->
      tf_update_ir_i || tf_reset_i);
  a_bscan_mode_one_hot :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      chk_mode_known |-> $onehot0(
      {tr_bscan_extest_o, tr_bscan_clamp_o, tr_bscan_highz_o}
  ));
  a_bscan_decodes :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tr_bscan_select_o == chk_ext && tr_bscan_reset_o == (chk_port && tf_reset_i) &&
      tr_bscan_capture_dr_o == (chk_ext && tf_capture_dr_i) &&
      tr_bscan_shift_dr_o == (chk_ext && tf_shift_dr_i) &&
      tr_bscan_update_dr_o == (chk_ext && tf_update_dr_i) &&
      tr_bscan_tdi_o == (chk_port && tdi_i));

  // TRST_n holds the control state at its reset values.
  a_trst_holds_reset :
  assert property (@(posedge tck_i)
      !trst_ni && !chk_trst_prev_q |->
      tr_ir_q == IW_IR_IDCODE && tr_sel_q == IW_SEL_RESET && tr_count_q == 0 && !tr_window_o &&
      !tdo_oe_o && !tr_bscan_extest_o && !tr_bscan_clamp_o && !tr_bscan_highz_o);

endmodule

bind iw_tap_regs iw_tap_regs_chk #(
    .IDCODE_VALUE(IDCODE_VALUE),
    .EXT_BSCAN(EXT_BSCAN)
) u_iw_tap_regs_chk (.*);
