// imp-watch formal wrapper for iw_tap_regs, driven by the real iw_tap_fsm: requests
// are raised only by an honoured debug-chain Update-DR, the record and the decodes are
// steady through Update-DR, and IR, select and window follow the specification.
module iw_tap_regs_fv (
    input wire        tck_i,
    input wire        trst_ni,
    input wire        tms_i,
    input wire        tdi_i,
    input wire        jc_ready_i,
    input wire [36:0] js_rsp_i
);
  `include "imp_watch_defs.vh"

  wire        tf_reset;
  wire        tf_capture_dr;
  wire        tf_shift_dr;
  wire        tf_update_dr;
  wire        tf_capture_ir;
  wire        tf_shift_ir;
  wire        tf_update_ir;
  wire        tdo_o;
  wire        tdo_oe_o;
  wire [37:0] tr_record_o;
  wire        tr_launch_o;
  wire        tr_overrun_o;
  wire        tr_len_err_o;
  wire        tr_window_o;

  // The decodes come from the real controller (proved on its own), so the registers
  // see only the state sequences IEEE 1149.1 allows.
  iw_tap_fsm u_fsm (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tms_i          (tms_i),
      .tf_reset_o     (tf_reset),
      .tf_capture_dr_o(tf_capture_dr),
      .tf_shift_dr_o  (tf_shift_dr),
      .tf_update_dr_o (tf_update_dr),
      .tf_capture_ir_o(tf_capture_ir),
      .tf_shift_ir_o  (tf_shift_ir),
      .tf_update_ir_o (tf_update_ir)
  );

  iw_tap_regs u_dut (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .tdi_i          (tdi_i),
      .tf_reset_i     (tf_reset),
      .tf_capture_dr_i(tf_capture_dr),
      .tf_shift_dr_i  (tf_shift_dr),
      .tf_update_dr_i (tf_update_dr),
      .tf_capture_ir_i(tf_capture_ir),
      .tf_shift_ir_i  (tf_shift_ir),
      .tf_update_ir_i (tf_update_ir),
      .jc_ready_i     (jc_ready_i),
      .js_rsp_i       (js_rsp_i),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe_o),
      .tr_record_o    (tr_record_o),
      .tr_launch_o    (tr_launch_o),
      .tr_overrun_o   (tr_overrun_o),
      .tr_len_err_o   (tr_len_err_o),
      .tr_window_o    (tr_window_o)
  );

  wire [ 3:0] fv_state = u_fsm.tf_state_q;
  wire [ 3:0] fv_dut_ir = u_dut.tr_ir_q;
  wire [ 3:0] fv_dut_sel = u_dut.tr_sel_q;

  // Reference model of the instruction register, the select register, the shift
  // counter, the captured READY and the access window, written from the specification.
  reg  [ 3:0] fv_ir_shift_q;
  reg  [ 3:0] fv_ir_q;
  reg  [ 3:0] fv_sel_shift_q;
  reg  [ 3:0] fv_sel_q;
  reg  [ 5:0] fv_count_q;
  reg  [37:0] fv_dbg_shift_q;
  reg         fv_cap_ready_q;
  reg         fv_window_q;
  wire        fv_scan_n = (fv_ir_q == IW_IR_SCAN_N);
  wire        fv_debug = (fv_ir_q == IW_IR_INTEST) && (fv_sel_q == IW_CHAIN_DEBUG);
  wire        fv_in_update_dr = (fv_state == IW_TAP_UPDATE_DR);

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      fv_ir_shift_q  <= IW_IR_CAPTURE;
      fv_sel_shift_q <= IW_SEL_CAPTURE;
      fv_count_q     <= 6'd0;
      fv_dbg_shift_q <= 38'd0;
      fv_cap_ready_q <= 1'b0;
      fv_window_q    <= 1'b0;
    end else begin
      case (fv_state)
        IW_TAP_CAPTURE_IR: fv_ir_shift_q <= IW_IR_CAPTURE;
        IW_TAP_SHIFT_IR:   fv_ir_shift_q <= {tdi_i, fv_ir_shift_q[3:1]};
        default:           fv_ir_shift_q <= fv_ir_shift_q;
      endcase
      if (fv_scan_n && fv_state == IW_TAP_CAPTURE_DR) begin
        fv_sel_shift_q <= IW_SEL_CAPTURE;
      end else if (fv_scan_n && fv_state == IW_TAP_SHIFT_DR) begin
        fv_sel_shift_q <= {tdi_i, fv_sel_shift_q[3:1]};
      end
      if (fv_state == IW_TAP_RESET || fv_state == IW_TAP_CAPTURE_DR) begin
        fv_count_q <= 6'd0;
      end else if (fv_state == IW_TAP_SHIFT_DR && fv_count_q != 6'd63) begin
        fv_count_q <= fv_count_q + 6'd1;
      end
      // The debug chain captures READY and, only with READY, the last response.
      if (fv_debug && fv_state == IW_TAP_CAPTURE_DR) begin
        fv_dbg_shift_q <= jc_ready_i ? {1'b1, js_rsp_i} : 38'd0;
        fv_cap_ready_q <= jc_ready_i;
      end else if (fv_debug && fv_state == IW_TAP_SHIFT_DR) begin
        fv_dbg_shift_q <= {tdi_i, fv_dbg_shift_q[37:1]};
      end
      if (fv_state == IW_TAP_RESET || fv_in_update_dr) begin
        fv_window_q <= 1'b0;
      end else if (fv_debug && fv_state == IW_TAP_CAPTURE_DR) begin
        fv_window_q <= 1'b1;
      end
    end
  end

  always @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      fv_ir_q  <= IW_IR_IDCODE;
      fv_sel_q <= IW_SEL_RESET;
    end else begin
      if (fv_state == IW_TAP_RESET) begin
        fv_ir_q <= IW_IR_IDCODE;
      end else if (fv_state == IW_TAP_UPDATE_IR) begin
        fv_ir_q <= fv_ir_shift_q;
      end
      if (fv_state == IW_TAP_RESET) begin
        fv_sel_q <= IW_SEL_RESET;
      end else if (fv_in_update_dr && fv_scan_n && fv_count_q == 6'd4) begin
        fv_sel_q <= fv_sel_shift_q;
      end
    end
  end

  // Values before the last TCK edge: each is sampled on one edge, and the level of TCK
  // tells which edge came last. Nothing in the unit changes between edges but by TRST_n.
  reg [37:0] fv_record_rise_q;
  reg [37:0] fv_record_fall_q;
  reg [ 3:0] fv_sel_rise_q;
  reg [ 3:0] fv_sel_fall_q;
  reg        fv_launch_fall_q;
  reg        fv_overrun_fall_q;
  reg        fv_len_err_fall_q;
  reg        fv_started_q;
  initial fv_started_q = 1'b0;
  always @(posedge tck_i) begin
    fv_started_q     <= 1'b1;
    fv_record_rise_q <= tr_record_o;
    fv_sel_rise_q    <= fv_dut_sel;
  end
  always @(negedge tck_i) begin
    fv_record_fall_q  <= tr_record_o;
    fv_sel_fall_q     <= fv_dut_sel;
    fv_launch_fall_q  <= tr_launch_o;
    fv_overrun_fall_q <= tr_overrun_o;
    fv_len_err_fall_q <= tr_len_err_o;
  end
  wire [37:0] fv_record_prev = tck_i ? fv_record_rise_q : fv_record_fall_q;
  wire [ 3:0] fv_sel_prev = tck_i ? fv_sel_rise_q : fv_sel_fall_q;

  // Assumption: the TAP starts in TRST_n until the first rising TCK edge (power-on
  // reset of the JTAG side). Every register is then at its reset value and the model
  // starts with it; afterwards TRST_n, TMS, TDI, READY and the response are free.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_trst : assume (!trst_ni);
    end
  end

`ifndef FV_REACH
  // Concurrent twins in iw_tap_regs_chk: a_launch_only_count_38, a_launch_when_due,
  // a_overrun_decode, a_len_err_decode, a_dbg_hold (record steady outside capture and
  // shift), a_sel_change_legal, and for the model: a_ir_capture, a_ir_shift,
  // a_ir_change_legal, a_sel_capture, a_sel_shift, a_sel_load, a_count_clear, _shift,
  // _hold, a_dbg_capture, a_dbg_shift, a_dbg_capture_ready, a_window_set, _clear, _hold.
  // They sample rising edges only: the falling-edge steadiness of the decodes, and the
  // shift registers and captured READY holding between their loads, have no twin.
  always @(*) begin
    if (trst_ni) begin
      // A request is raised only in Update-DR under INTEST with select 2, after exactly
      // 38 shifts, with READY captured 1; and always then.
      fv_a_launch_only_due :
      assert (!tr_launch_o ||
              (fv_in_update_dr && fv_debug && fv_count_q == 6'd38 && fv_cap_ready_q));
      fv_a_launch_when_due :
      assert (tr_launch_o ||
              !(fv_in_update_dr && fv_debug && fv_count_q == 6'd38 && fv_cap_ready_q));
      fv_a_overrun_decode :
      assert (tr_overrun_o ==
              (fv_in_update_dr && fv_debug && fv_count_q == 6'd38 && !fv_cap_ready_q));
      fv_a_len_err_decode :
      assert (tr_len_err_o == (fv_in_update_dr && ((fv_debug && fv_count_q != 6'd38) ||
                                                   (fv_scan_n && fv_count_q != 6'd4))));
      // The record (the request's payload) does not change on entering Update-DR nor
      // on its falling edge, where the channel takes it.
      if (fv_started_q && fv_in_update_dr) begin
        fv_a_record_steady : assert (tr_record_o == fv_record_prev);
      end
      // The three Update-DR decodes are steady across the falling edge.
      if (fv_in_update_dr && !tck_i) begin
        fv_a_launch_steady : assert (tr_launch_o == fv_launch_fall_q);
        fv_a_overrun_steady : assert (tr_overrun_o == fv_overrun_fall_q);
        fv_a_len_err_steady : assert (tr_len_err_o == fv_len_err_fall_q);
      end
      // A select Update-DR after a count other than 4 leaves the select unchanged.
      if (fv_started_q && fv_in_update_dr && fv_scan_n && fv_count_q != 6'd4) begin
        fv_a_sel_kept_wrong_count : assert (fv_dut_sel == fv_sel_prev);
      end
      // Every register of the unit holds what the specification says at all times.
      fv_a_ir_shift_model : assert (u_dut.tr_ir_shift_q == fv_ir_shift_q);
      fv_a_ir_model : assert (fv_dut_ir == fv_ir_q);
      fv_a_sel_shift_model : assert (u_dut.tr_sel_shift_q == fv_sel_shift_q);
      fv_a_sel_model : assert (fv_dut_sel == fv_sel_q);
      fv_a_count_model : assert (u_dut.tr_count_q == fv_count_q);
      fv_a_dbg_model : assert (tr_record_o == fv_dbg_shift_q);
      fv_a_cap_ready_model : assert (u_dut.tr_cap_ready_q == fv_cap_ready_q);
      fv_a_window_model : assert (tr_window_o == fv_window_q);
    end
  end

`else
  // Reach target: a request is launched (IR, select and a 38-bit scan from TRST_n take
  // about 70 TCK cycles, too deep for a cover search). This assertion must fail, with
  // the trace as the witness; the task fails if it holds.
  always @(*) begin
    fv_r_launch : assert (!(trst_ni && tr_launch_o));
  end
`endif

  // Reachability: the select loaded with the debug chain, a wrong-length debug-chain
  // Update-DR, and a select Update-DR after a wrong count.
  always @(*) begin
    fv_c_sel_debug : cover (trst_ni && fv_dut_sel == IW_CHAIN_DEBUG);
    fv_c_debug_len_err : cover (trst_ni && tr_len_err_o && fv_debug);
    fv_c_sel_wrong_count : cover (trst_ni && tr_len_err_o && fv_scan_n);
  end

endmodule
