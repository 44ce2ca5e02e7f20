// imp-watch formal wrapper for iw_halt_ctrl: break_o rises only the clock after a
// recorded halt-mode hit or a landed DBGRQ (and always after such a hit), monitor-mode
// hits freeze and interrupt without a halt, cause and MON bits are set only by their
// event and never clear without a write of ones (an event on the clearing edge wins),
// REQ follows DBGRQ, hits are ignored while halted, and the outputs and the capture
// interface are as the halt protocol gives them.
module iw_halt_ctrl_fv #(
    parameter integer NUM_WP = 2
) (
    input wire              clk_i,
    input wire              rst_ni,
    input wire [NUM_WP-1:0] wp_hit_s1_i,
    input wire [       5:0] dr_ctrl_q_i,
    input wire [       5:0] dr_ctrl_d_i,
    input wire [NUM_WP-1:0] dr_wp_cause_clr_i,
    input wire              dr_req_cause_clr_i,
    input wire [NUM_WP-1:0] dr_mon_clr_i
);
  `include "imp_watch_defs.vh"

  wire              break_o;
  wire              freeze_o;
  wire              dbgack_o;
  wire              intdis_o;
  wire              monitor_irq_o;
  wire [NUM_WP-1:0] hc_wp_cause_o;
  wire              hc_req_cause_o;
  wire [NUM_WP-1:0] hc_mon_event_o;
  wire              hc_halted_o;
  wire              hc_capture_o;
  wire              hc_release_o;
  wire [NUM_WP-1:0] hc_hit_o;
  // Release 2.0 ports: ACTION 00 everywhere and no external halt keep the 1.0 protocol
  // proved here; their own rules are checked by the bound checker in simulation.
  wire [NUM_WP-1:0] trig_o;
  wire              hc_ext_cause_o;
  wire              hc_halt_rise_o;
  wire              hc_ext_hit_o;

  iw_halt_ctrl #(
      .NUM_WP(NUM_WP)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wp_fire_s1_i      (wp_hit_s1_i),
      .wp_action_i       ({2 * NUM_WP{1'b0}}),
      .bs_ext_halt_s1_i  (1'b0),
      .dr_ctrl_q_i       (dr_ctrl_q_i),
      .dr_ctrl_d_i       (dr_ctrl_d_i),
      .dr_wp_cause_clr_i (dr_wp_cause_clr_i),
      .dr_req_cause_clr_i(dr_req_cause_clr_i),
      .dr_ext_cause_clr_i(1'b0),
      .dr_mon_clr_i      (dr_mon_clr_i),
      .break_o           (break_o),
      .freeze_o          (freeze_o),
      .dbgack_o          (dbgack_o),
      .intdis_o          (intdis_o),
      .monitor_irq_o     (monitor_irq_o),
      .trig_o            (trig_o),
      .hc_wp_cause_o     (hc_wp_cause_o),
      .hc_req_cause_o    (hc_req_cause_o),
      .hc_ext_cause_o    (hc_ext_cause_o),
      .hc_mon_event_o    (hc_mon_event_o),
      .hc_halted_o       (hc_halted_o),
      .hc_halt_rise_o    (hc_halt_rise_o),
      .hc_capture_o      (hc_capture_o),
      .hc_release_o      (hc_release_o),
      .hc_hit_o          (hc_hit_o),
      .hc_ext_hit_o      (hc_ext_hit_o)
  );

  // Halt-mode and monitor-mode hits of this clock as the protocol records them: none
  // while halted (break_o is "halted"), and by MON_EN as it stands.
  wire              fv_mon_en = dr_ctrl_q_i[IW_CTRL_MON_EN];
  wire [NUM_WP-1:0] fv_halt_hits = (break_o || fv_mon_en) ? {NUM_WP{1'b0}} : wp_hit_s1_i;
  wire [NUM_WP-1:0] fv_mon_hits = (break_o || !fv_mon_en) ? {NUM_WP{1'b0}} : wp_hit_s1_i;

  // Values at the previous edge.
  reg               fv_started_q;
  reg               fv_rst_n_prev_q;
  reg               fv_break_prev_q;
  reg               fv_halt_hit_prev_q;
  reg  [NUM_WP-1:0] fv_halt_hits_prev_q;
  reg               fv_dbgrq_prev_q;
  reg  [NUM_WP-1:0] fv_wp_cause_prev_q;
  reg               fv_req_cause_prev_q;
  reg  [NUM_WP-1:0] fv_mon_prev_q;
  reg  [NUM_WP-1:0] fv_wp_clr_prev_q;
  reg               fv_req_clr_prev_q;
  reg  [NUM_WP-1:0] fv_mon_clr_prev_q;
  reg               fv_mon_hit_prev_q;
  reg  [NUM_WP-1:0] fv_mon_hits_prev_q;
  reg               fv_dbgack_prev_q;
  reg               fv_intdis_prev_q;
  reg               fv_release_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q        <= 1'b1;
    fv_rst_n_prev_q     <= rst_ni;
    fv_break_prev_q     <= break_o;
    fv_halt_hit_prev_q  <= |fv_halt_hits;
    fv_halt_hits_prev_q <= fv_halt_hits;
    fv_dbgrq_prev_q     <= dr_ctrl_d_i[IW_CTRL_DBGRQ];
    fv_wp_cause_prev_q  <= hc_wp_cause_o;
    fv_req_cause_prev_q <= hc_req_cause_o;
    fv_mon_prev_q       <= hc_mon_event_o;
    fv_wp_clr_prev_q    <= dr_wp_cause_clr_i;
    fv_req_clr_prev_q   <= dr_req_cause_clr_i;
    fv_mon_clr_prev_q   <= dr_mon_clr_i;
    fv_mon_hit_prev_q   <= |fv_mon_hits;
    fv_mon_hits_prev_q  <= fv_mon_hits;
    fv_dbgack_prev_q    <= dr_ctrl_d_i[IW_CTRL_DBGACK];
    fv_intdis_prev_q    <= dr_ctrl_d_i[IW_CTRL_INTDIS];
    fv_release_prev_q   <= hc_release_o;
  end
  wire fv_live = fv_started_q && rst_ni && fv_rst_n_prev_q;

  // Assumption: power-on, rst_ni is low on the first clock (no initial values).
  // Hits, the control value before and after the edge and the clear strobes are free:
  // the proof holds for any register-file behaviour.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_halt_ctrl_chk: a_break_rise_cause, a_break_latency,
  // a_wp_cause_no_spurious_clear, a_mon_no_spurious_clear, a_req_no_spurious_clear,
  // a_no_set_while_halted, a_break_is_halted.
  always @(*) begin
    if (fv_live) begin
      // break_o rises only on the clock after a recorded halt-mode hit or a DBGRQ write
      // landing; and a recorded halt-mode hit always halts on the next clock with its
      // cause bits (break latency 1).
      if (break_o && !fv_break_prev_q) begin
        fv_a_break_rise_cause : assert (fv_halt_hit_prev_q || fv_dbgrq_prev_q);
      end
      if (fv_halt_hit_prev_q) begin
        fv_a_break_latency :
        assert (break_o && (hc_wp_cause_o & fv_halt_hits_prev_q) == fv_halt_hits_prev_q);
      end
      // Cause, REQ and MON bits never clear without a write of ones to them.
      fv_a_wp_cause_no_clear :
      assert ((fv_wp_cause_prev_q & ~fv_wp_clr_prev_q & ~hc_wp_cause_o) == {NUM_WP{1'b0}});
      fv_a_mon_no_clear :
      assert ((fv_mon_prev_q & ~fv_mon_clr_prev_q & ~hc_mon_event_o) == {NUM_WP{1'b0}});
      if (fv_req_cause_prev_q && !fv_req_clr_prev_q) begin
        fv_a_req_no_clear : assert (hc_req_cause_o);
      end
      // While halted every hit is ignored: no WP or MON bit is newly set.
      if (fv_break_prev_q) begin
        fv_a_halted_ignores_hits :
        assert ((hc_wp_cause_o & ~fv_wp_cause_prev_q) == {NUM_WP{1'b0}} &&
                (hc_mon_event_o & ~fv_mon_prev_q) == {NUM_WP{1'b0}});
      end
      // break_o is "halted": some WP or REQ cause bit is set.
      fv_a_break_is_halted : assert (break_o == ((|hc_wp_cause_o) || hc_req_cause_o));
    end
  end

  // The halted state as the cause bits give it, and the hits recorded this clock.
  wire              fv_halted = (|hc_wp_cause_o) || hc_req_cause_o;
  wire [NUM_WP-1:0] fv_recorded = break_o ? {NUM_WP{1'b0}} : wp_hit_s1_i;

  // Concurrent twins in iw_halt_ctrl_chk: a_monitor_latency, a_wp_cause_clear,
  // a_mon_clear, a_wp_cause_set_by_hit, a_mon_set_by_hit, a_req_set, a_req_rise_cause,
  // a_req_clear, a_break_is_halted (hc_halted_o), a_freeze, a_monitor_irq, a_dbgack,
  // a_intdis, a_hit_recorded, a_capture_event, a_release.
  always @(*) begin
    if (fv_live) begin
      // A recorded monitor-mode hit sets its MON bits and raises freeze_o and
      // monitor_irq_o on the next clock (a_break_rise_cause keeps it from halting).
      if (fv_mon_hit_prev_q) begin
        fv_a_monitor_latency :
        assert (freeze_o && monitor_irq_o &&
                (hc_mon_event_o & fv_mon_hits_prev_q) == fv_mon_hits_prev_q);
      end
      // A write of ones clears its bits unless their event lands on the same edge.
      fv_a_wp_cause_clear :
      assert ((hc_wp_cause_o & fv_wp_clr_prev_q & ~fv_halt_hits_prev_q) == {NUM_WP{1'b0}});
      fv_a_mon_clear :
      assert ((hc_mon_event_o & fv_mon_clr_prev_q & ~fv_mon_hits_prev_q) == {NUM_WP{1'b0}});
      // WP and MON bits are set only by a recorded hit of their mode.
      fv_a_wp_cause_set_by_hit :
      assert ((hc_wp_cause_o & ~fv_wp_cause_prev_q & ~fv_halt_hits_prev_q) == {NUM_WP{1'b0}});
      fv_a_mon_set_by_hit :
      assert ((hc_mon_event_o & ~fv_mon_prev_q & ~fv_mon_hits_prev_q) == {NUM_WP{1'b0}});
      // REQ is set on the edge a DBGRQ of 1 lands, rises only then, and a write of one
      // clears it once DBGRQ is 0.
      if (fv_dbgrq_prev_q) begin
        fv_a_req_set : assert (hc_req_cause_o);
      end
      if (hc_req_cause_o && !fv_req_cause_prev_q) begin
        fv_a_req_rise_cause : assert (fv_dbgrq_prev_q);
      end
      if (fv_req_clr_prev_q && !fv_dbgrq_prev_q) begin
        fv_a_req_clear : assert (!hc_req_cause_o);
      end
      // Outputs: halted, freeze, monitor IRQ, DBGACK and INTDIS from the state after
      // the edge and the control value that landed on it.
      fv_a_halted_out : assert (hc_halted_o == fv_halted);
      fv_a_freeze : assert (freeze_o == (fv_halted || (|hc_mon_event_o)));
      fv_a_monitor_irq : assert (monitor_irq_o == (|hc_mon_event_o));
      fv_a_dbgack : assert (dbgack_o == (fv_halted || fv_dbgack_prev_q));
      fv_a_intdis : assert (intdis_o == (fv_intdis_prev_q || fv_halted));
      // Capture interface: the recorded hits, an event, and release (no cause or MON
      // bit after the edge).
      fv_a_hit_recorded : assert (hc_hit_o == fv_recorded);
      fv_a_capture_event : assert (hc_capture_o == (|fv_recorded));
      fv_a_release : assert (fv_release_prev_q == (!fv_halted && hc_mon_event_o == {NUM_WP{1'b0}}));
    end
  end

  // Reachability: a halt by a hit, a halt by DBGRQ, a resume, a hit while halted, a
  // monitor event, and a monitor hit on the edge that clears its MON bit.
  always @(*) begin
    fv_c_hit_halt : cover (fv_live && break_o && !fv_break_prev_q && fv_halt_hit_prev_q);
    fv_c_dbgrq_halt : cover (fv_live && break_o && !fv_break_prev_q && !fv_halt_hit_prev_q);
    fv_c_resume : cover (fv_live && !break_o && fv_break_prev_q);
    fv_c_hit_while_halted : cover (fv_live && break_o && (|wp_hit_s1_i));
    fv_c_monitor_event : cover (fv_live && monitor_irq_o && !break_o);
    fv_c_mon_event_beats_clear :
    cover (fv_live && ((fv_mon_clr_prev_q & fv_mon_hits_prev_q) != {NUM_WP{1'b0}}));
  end

endmodule
