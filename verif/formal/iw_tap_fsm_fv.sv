// imp-watch formal wrapper for iw_tap_fsm: every edge takes the IEEE 1149.1 transition,
// five TMS-high edges reach Test-Logic-Reset from any state, TRST_n gives
// Test-Logic-Reset, and the Moore decodes match the state.
module iw_tap_fsm_fv (
    input wire tck_i,
    input wire trst_ni,
    input wire tms_i
);
  `include "imp_watch_defs.vh"

  wire tf_reset_o;
  wire tf_capture_dr_o;
  wire tf_shift_dr_o;
  wire tf_update_dr_o;
  wire tf_capture_ir_o;
  wire tf_shift_ir_o;
  wire tf_update_ir_o;

  iw_tap_fsm u_dut (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tf_reset_o     (tf_reset_o),
      .tf_capture_dr_o(tf_capture_dr_o),
      .tf_shift_dr_o  (tf_shift_dr_o),
      .tf_update_dr_o (tf_update_dr_o),
      .tf_capture_ir_o(tf_capture_ir_o),
      .tf_shift_ir_o  (tf_shift_ir_o),
      .tf_update_ir_o (tf_update_ir_o)
  );

  wire [3:0] fv_state = u_dut.tf_state_q;

  // Reference next state, the two exits of each state of the IEEE 1149.1 diagram.
  function automatic [3:0] fv_ieee_next(input [3:0] state, input tms);
    begin
      case (state)
        IW_TAP_RESET:      fv_ieee_next = tms ? IW_TAP_RESET : IW_TAP_RUN_IDLE;
        IW_TAP_RUN_IDLE:   fv_ieee_next = tms ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
        IW_TAP_SELECT_DR:  fv_ieee_next = tms ? IW_TAP_SELECT_IR : IW_TAP_CAPTURE_DR;
        IW_TAP_CAPTURE_DR: fv_ieee_next = tms ? IW_TAP_EXIT1_DR : IW_TAP_SHIFT_DR;
        IW_TAP_SHIFT_DR:   fv_ieee_next = tms ? IW_TAP_EXIT1_DR : IW_TAP_SHIFT_DR;
        IW_TAP_EXIT1_DR:   fv_ieee_next = tms ? IW_TAP_UPDATE_DR : IW_TAP_PAUSE_DR;
        IW_TAP_PAUSE_DR:   fv_ieee_next = tms ? IW_TAP_EXIT2_DR : IW_TAP_PAUSE_DR;
        IW_TAP_EXIT2_DR:   fv_ieee_next = tms ? IW_TAP_UPDATE_DR : IW_TAP_SHIFT_DR;
        IW_TAP_UPDATE_DR:  fv_ieee_next = tms ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
        IW_TAP_SELECT_IR:  fv_ieee_next = tms ? IW_TAP_RESET : IW_TAP_CAPTURE_IR;
        IW_TAP_CAPTURE_IR: fv_ieee_next = tms ? IW_TAP_EXIT1_IR : IW_TAP_SHIFT_IR;
        IW_TAP_SHIFT_IR:   fv_ieee_next = tms ? IW_TAP_EXIT1_IR : IW_TAP_SHIFT_IR;
        IW_TAP_EXIT1_IR:   fv_ieee_next = tms ? IW_TAP_UPDATE_IR : IW_TAP_PAUSE_IR;
        IW_TAP_PAUSE_IR:   fv_ieee_next = tms ? IW_TAP_EXIT2_IR : IW_TAP_PAUSE_IR;
        IW_TAP_EXIT2_IR:   fv_ieee_next = tms ? IW_TAP_UPDATE_IR : IW_TAP_SHIFT_IR;
        default:           fv_ieee_next = tms ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
      endcase
    end
  endfunction

  // Observer state. The controller itself starts in any state (no assumption): the
  // properties hold from every state it can hold. Only the observer starts known: it
  // has seen no edge and no TMS-high run.
  reg       fv_started_q;
  reg [3:0] fv_expect_q;
  reg       fv_trst_prev_q;
  reg [2:0] fv_tms_high_q;
  initial begin
    fv_started_q  = 1'b0;
    fv_tms_high_q = 3'd0;
  end
  always @(posedge tck_i) begin
    fv_started_q   <= 1'b1;
    fv_expect_q    <= fv_ieee_next(fv_state, tms_i);
    fv_trst_prev_q <= trst_ni;
    // Rising edges in a row that sampled TMS high, saturating at five.
    if (!tms_i) begin
      fv_tms_high_q <= 3'd0;
    end else if (fv_tms_high_q != 3'd5) begin
      fv_tms_high_q <= fv_tms_high_q + 3'd1;
    end
  end

  // Concurrent twins in iw_tap_fsm_chk: a_ieee_transition, a_tms_five_high_reset,
  // a_trst_holds_reset, a_decode_*.
  always @(*) begin
    // An edge with TRST_n high before and after it takes the IEEE transition.
    if (fv_started_q && fv_trst_prev_q && trst_ni) begin
      fv_a_ieee_transition : assert (fv_state == fv_expect_q);
    end
    // Five rising edges with TMS high reach Test-Logic-Reset, from any state.
    if (fv_tms_high_q == 3'd5) begin
      fv_a_tms_five_high_reset : assert (fv_state == IW_TAP_RESET);
    end
    // TRST_n low holds Test-Logic-Reset, asynchronously.
    if (!trst_ni) begin
      fv_a_trst_reset : assert (fv_state == IW_TAP_RESET);
    end
    fv_a_decode_reset : assert (tf_reset_o == (fv_state == IW_TAP_RESET));
    fv_a_decode_capture_dr : assert (tf_capture_dr_o == (fv_state == IW_TAP_CAPTURE_DR));
    fv_a_decode_shift_dr : assert (tf_shift_dr_o == (fv_state == IW_TAP_SHIFT_DR));
    fv_a_decode_update_dr : assert (tf_update_dr_o == (fv_state == IW_TAP_UPDATE_DR));
    fv_a_decode_capture_ir : assert (tf_capture_ir_o == (fv_state == IW_TAP_CAPTURE_IR));
    fv_a_decode_shift_ir : assert (tf_shift_ir_o == (fv_state == IW_TAP_SHIFT_IR));
    fv_a_decode_update_ir : assert (tf_update_ir_o == (fv_state == IW_TAP_UPDATE_IR));
  end

  // Reachability, so that the proof is not vacuous: a run of five TMS-high edges from a
  // state other than Test-Logic-Reset, and Update-DR.
  always @(*) begin
    fv_c_tms_run : cover (fv_tms_high_q == 3'd4 && fv_state == IW_TAP_SELECT_IR);
    fv_c_update_dr : cover (fv_started_q && tf_update_dr_o);
  end

endmodule
