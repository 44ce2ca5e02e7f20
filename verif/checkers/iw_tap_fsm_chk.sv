// imp-watch TAP controller checker: IEEE 1149.1 transitions, the five-TMS-high reset
// and the Moore decodes, bound into every iw_tap_fsm.
module iw_tap_fsm_chk (
    input wire       tck_i,
    input wire       trst_ni,
    input wire       tms_i,
    input wire [3:0] tf_state_q,
    input wire       tf_reset_o,
    input wire       tf_capture_dr_o,
    input wire       tf_shift_dr_o,
    input wire       tf_update_dr_o,
    input wire       tf_capture_ir_o,
    input wire       tf_shift_ir_o,
    input wire       tf_update_ir_o
);
  `include "imp_watch_defs.vh"

  // Reference next state, written as the IEEE 1149.1 diagram's two exits of each state.
  function automatic [3:0] ieee_next(input [3:0] state, input tms);
    reg [3:0] exit_tms_low;
    reg [3:0] exit_tms_high;
    begin
      case (state)
        IW_TAP_RESET: begin
          exit_tms_low  = IW_TAP_RUN_IDLE;
          exit_tms_high = IW_TAP_RESET;
        end
        IW_TAP_RUN_IDLE: begin
          exit_tms_low  = IW_TAP_RUN_IDLE;
          exit_tms_high = IW_TAP_SELECT_DR;
        end
        IW_TAP_SELECT_DR: begin
          exit_tms_low  = IW_TAP_CAPTURE_DR;
          exit_tms_high = IW_TAP_SELECT_IR;
        end
        IW_TAP_CAPTURE_DR, IW_TAP_SHIFT_DR: begin
          exit_tms_low  = IW_TAP_SHIFT_DR;
          exit_tms_high = IW_TAP_EXIT1_DR;
        end
        IW_TAP_EXIT1_DR: begin
          exit_tms_low  = IW_TAP_PAUSE_DR;
          exit_tms_high = IW_TAP_UPDATE_DR;
        end
        IW_TAP_PAUSE_DR: begin
          exit_tms_low  = IW_TAP_PAUSE_DR;
          exit_tms_high = IW_TAP_EXIT2_DR;
        end
        IW_TAP_EXIT2_DR: begin
          exit_tms_low  = IW_TAP_SHIFT_DR;
          exit_tms_high = IW_TAP_UPDATE_DR;
        end
        IW_TAP_SELECT_IR: begin
          exit_tms_low  = IW_TAP_CAPTURE_IR;
          exit_tms_high = IW_TAP_RESET;
        end
        IW_TAP_CAPTURE_IR, IW_TAP_SHIFT_IR: begin
          exit_tms_low  = IW_TAP_SHIFT_IR;
          exit_tms_high = IW_TAP_EXIT1_IR;
        end
        IW_TAP_EXIT1_IR: begin
          exit_tms_low  = IW_TAP_PAUSE_IR;
          exit_tms_high = IW_TAP_UPDATE_IR;
        end
        IW_TAP_PAUSE_IR: begin
          exit_tms_low  = IW_TAP_PAUSE_IR;
          exit_tms_high = IW_TAP_EXIT2_IR;
        end
        IW_TAP_EXIT2_IR: begin
          exit_tms_low  = IW_TAP_SHIFT_IR;
          exit_tms_high = IW_TAP_UPDATE_IR;
        end
        default: begin
          // Update-DR and Update-IR.
          exit_tms_low  = IW_TAP_RUN_IDLE;
          exit_tms_high = IW_TAP_SELECT_DR;
        end
      endcase
      ieee_next = tms ? exit_tms_high : exit_tms_low;
    end
  endfunction

  // Checker model: the reference next state and TRST_n as they stood at the previous
  // rising edge, for the properties that look one edge back.
  wire [3:0] chk_state_next = ieee_next(tf_state_q, tms_i);
  reg  [3:0] chk_state_expect_q;
  reg        chk_trst_prev_q;
  always @(posedge tck_i) begin
    chk_state_expect_q <= chk_state_next;
    chk_trst_prev_q    <= trst_ni;
  end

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

  // Every edge out of reset takes the IEEE transition.
  a_ieee_transition :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      1'b1 |=> tf_state_q == chk_state_expect_q);

  a_tms_five_high_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tms_i ##1 tms_i ##1 tms_i ##1 tms_i ##1 tms_i |=> tf_state_q == IW_TAP_RESET);

  // TRST_n holds Test-Logic-Reset.
  a_trst_holds_reset :
  assert property (@(posedge tck_i) !trst_ni && !chk_trst_prev_q |-> tf_state_q == IW_TAP_RESET);

  a_decode_reset :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_reset_o == (tf_state_q == IW_TAP_RESET));
  a_decode_capture_dr :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_dr_o == (tf_state_q == IW_TAP_CAPTURE_DR));
  a_decode_shift_dr :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_dr_o == (tf_state_q == IW_TAP_SHIFT_DR));
  a_decode_update_dr :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_dr_o == (tf_state_q == IW_TAP_UPDATE_DR));
  a_decode_capture_ir :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_capture_ir_o == (tf_state_q == IW_TAP_CAPTURE_IR));
  a_decode_shift_ir :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_shift_ir_o == (tf_state_q == IW_TAP_SHIFT_IR));
  a_decode_update_ir :
  assert property (@(posedge tck_i) disable iff (!trst_ni || !chk_live_q)
      tf_update_ir_o == (tf_state_q == IW_TAP_UPDATE_IR));

endmodule

bind iw_tap_fsm iw_tap_fsm_chk u_iw_tap_fsm_chk (.*);
