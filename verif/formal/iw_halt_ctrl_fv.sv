// imp-watch formal wrapper for iw_halt_ctrl: break_o rises only the clock after a
// recorded halt-mode hit or a landed DBGRQ (and always after such a hit), cause and MON
// bits never clear without a write of ones, and hits are ignored while halted.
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

  // Reachability: a halt by a hit, a halt by DBGRQ, a resume, and a hit while halted.
  always @(*) begin
    fv_c_hit_halt : cover (fv_live && break_o && !fv_break_prev_q && fv_halt_hit_prev_q);
    fv_c_dbgrq_halt : cover (fv_live && break_o && !fv_break_prev_q && !fv_halt_hit_prev_q);
    fv_c_resume : cover (fv_live && !break_o && fv_break_prev_q);
    fv_c_hit_while_halted : cover (fv_live && break_o && (|wp_hit_s1_i));
  end

endmodule
