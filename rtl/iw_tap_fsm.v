// imp-watch TAP controller: the sixteen-state IEEE 1149.1 state machine on rising TCK,
// with Moore decodes of the states that the TAP registers act in.
module iw_tap_fsm (
    input  wire tck_i,
    input  wire trst_ni,
    input  wire tms_i,
    output wire tf_reset_o,
    output wire tf_capture_dr_o,
    output wire tf_shift_dr_o,
    output wire tf_update_dr_o,
    output wire tf_capture_ir_o,
    output wire tf_shift_ir_o,
    output wire tf_update_ir_o
);
  `include "imp_watch_defs.vh"

  // Binary as written: a one-hot recoding would add unreachable codes (all-zero among
  // them) from which TMS high never reaches Test-Logic-Reset.
  (* fsm_encoding = "none" *)
  reg [3:0] tf_state_q;
  reg [3:0] tf_state_d;

  // Next state as IEEE 1149.1 defines it from the state and TMS; TMS high walks every
  // state to Test-Logic-Reset within five edges.
  always @(*) begin
    tf_state_d = IW_TAP_RESET;
    case (tf_state_q)
      IW_TAP_RESET:      tf_state_d = tms_i ? IW_TAP_RESET : IW_TAP_RUN_IDLE;
      IW_TAP_RUN_IDLE:   tf_state_d = tms_i ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
      IW_TAP_SELECT_DR:  tf_state_d = tms_i ? IW_TAP_SELECT_IR : IW_TAP_CAPTURE_DR;
      IW_TAP_CAPTURE_DR: tf_state_d = tms_i ? IW_TAP_EXIT1_DR : IW_TAP_SHIFT_DR;
      IW_TAP_SHIFT_DR:   tf_state_d = tms_i ? IW_TAP_EXIT1_DR : IW_TAP_SHIFT_DR;
      IW_TAP_EXIT1_DR:   tf_state_d = tms_i ? IW_TAP_UPDATE_DR : IW_TAP_PAUSE_DR;
      IW_TAP_PAUSE_DR:   tf_state_d = tms_i ? IW_TAP_EXIT2_DR : IW_TAP_PAUSE_DR;
      IW_TAP_EXIT2_DR:   tf_state_d = tms_i ? IW_TAP_UPDATE_DR : IW_TAP_SHIFT_DR;
      IW_TAP_UPDATE_DR:  tf_state_d = tms_i ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
      IW_TAP_SELECT_IR:  tf_state_d = tms_i ? IW_TAP_RESET : IW_TAP_CAPTURE_IR;
      IW_TAP_CAPTURE_IR: tf_state_d = tms_i ? IW_TAP_EXIT1_IR : IW_TAP_SHIFT_IR;
      IW_TAP_SHIFT_IR:   tf_state_d = tms_i ? IW_TAP_EXIT1_IR : IW_TAP_SHIFT_IR;
      IW_TAP_EXIT1_IR:   tf_state_d = tms_i ? IW_TAP_UPDATE_IR : IW_TAP_PAUSE_IR;
      IW_TAP_PAUSE_IR:   tf_state_d = tms_i ? IW_TAP_EXIT2_IR : IW_TAP_PAUSE_IR;
      IW_TAP_EXIT2_IR:   tf_state_d = tms_i ? IW_TAP_UPDATE_IR : IW_TAP_SHIFT_IR;
      IW_TAP_UPDATE_IR:  tf_state_d = tms_i ? IW_TAP_SELECT_DR : IW_TAP_RUN_IDLE;
      default:           tf_state_d = IW_TAP_RESET;
    endcase
  end

  // TRST_n is released slowly against TCK with TMS high, so it needs no release
  // synchronizer: the controller stays in Test-Logic-Reset across the release.
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tf_state_q <= IW_TAP_RESET;
    end else begin
      tf_state_q <= tf_state_d;
    end
  end

  assign tf_reset_o      = (tf_state_q == IW_TAP_RESET);
  assign tf_capture_dr_o = (tf_state_q == IW_TAP_CAPTURE_DR);
  assign tf_shift_dr_o   = (tf_state_q == IW_TAP_SHIFT_DR);
  assign tf_update_dr_o  = (tf_state_q == IW_TAP_UPDATE_DR);
  assign tf_capture_ir_o = (tf_state_q == IW_TAP_CAPTURE_IR);
  assign tf_shift_ir_o   = (tf_state_q == IW_TAP_SHIFT_IR);
  assign tf_update_ir_o  = (tf_state_q == IW_TAP_UPDATE_IR);

endmodule
