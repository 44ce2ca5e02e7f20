// imp-watch formal wrapper for iw_halt_ctrl (release 2.0): a shadow model of the cause,
// MON, trigger and output flops written from the specification's "Halt protocol",
// "Actions" and "Hit capture", with the fires, ACTIONs, ext_halt_i and clears free.
module iw_halt_ctrl_fv #(
    parameter integer NUM_WP = 2
) (
    input wire                clk_i,
    input wire                rst_ni,
    input wire [  NUM_WP-1:0] wp_fire_s1_i,
    input wire [2*NUM_WP-1:0] wp_action_i,
    input wire                bs_ext_halt_s1_i,
    input wire [         5:0] dr_ctrl_q_i,
    input wire [         5:0] dr_ctrl_d_i,
    input wire [  NUM_WP-1:0] dr_wp_cause_clr_i,
    input wire                dr_req_cause_clr_i,
    input wire                dr_ext_cause_clr_i,
    input wire [  NUM_WP-1:0] dr_mon_clr_i
);
  `include "imp_watch_defs.vh"

  wire              break_o;
  wire              freeze_o;
  wire              dbgack_o;
  wire              intdis_o;
  wire              monitor_irq_o;
  wire [NUM_WP-1:0] trig_o;
  wire [NUM_WP-1:0] hc_wp_cause_o;
  wire              hc_req_cause_o;
  wire              hc_ext_cause_o;
  wire [NUM_WP-1:0] hc_mon_event_o;
  wire              hc_halted_o;
  wire              hc_halt_rise_o;
  wire              hc_capture_o;
  wire              hc_release_o;
  wire [NUM_WP-1:0] hc_hit_o;
  wire              hc_ext_hit_o;

  iw_halt_ctrl #(
      .NUM_WP(NUM_WP)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wp_fire_s1_i      (wp_fire_s1_i),
      .wp_action_i       (wp_action_i),
      .bs_ext_halt_s1_i  (bs_ext_halt_s1_i),
      .dr_ctrl_q_i       (dr_ctrl_q_i),
      .dr_ctrl_d_i       (dr_ctrl_d_i),
      .dr_wp_cause_clr_i (dr_wp_cause_clr_i),
      .dr_req_cause_clr_i(dr_req_cause_clr_i),
      .dr_ext_cause_clr_i(dr_ext_cause_clr_i),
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

  // Shadow state: cause bits WPn, REQ, EXT, MON bits, the trig_o flops and the DBGACK and
  // INTDIS control bits as loaded on the last edge. All reset 0.
  reg     [NUM_WP-1:0] fv_wp_q;
  reg                  fv_req_q;
  reg                  fv_ext_q;
  reg     [NUM_WP-1:0] fv_mon_q;
  reg     [NUM_WP-1:0] fv_trig_q;
  reg                  fv_dbgack_bit_q;
  reg                  fv_intdis_bit_q;

  // halted = any of WPn, REQ, EXT; fires are ignored while halted.
  wire                 fv_halted = (|fv_wp_q) || fv_req_q || fv_ext_q;
  wire                 fv_mon_en = dr_ctrl_q_i[IW_CTRL_MON_EN];
  wire    [NUM_WP-1:0] fv_taken = fv_halted ? {NUM_WP{1'b0}} : wp_fire_s1_i;

  // "Actions": 00 halt (a monitor event with MON_EN = 1), 01 monitor event whatever
  // MON_EN, 10 trigger only, 11 halt whatever MON_EN.
  reg     [NUM_WP-1:0] fv_halt_action;
  reg     [NUM_WP-1:0] fv_mon_action;
  integer              fv_index;
  always @(*) begin
    for (fv_index = 0; fv_index < NUM_WP; fv_index = fv_index + 1) begin
      case (wp_action_i[2*fv_index+:2])
        2'b00: begin
          fv_halt_action[fv_index] = !fv_mon_en;
          fv_mon_action[fv_index]  = fv_mon_en;
        end
        2'b01: begin
          fv_halt_action[fv_index] = 1'b0;
          fv_mon_action[fv_index]  = 1'b1;
        end
        2'b10: begin
          fv_halt_action[fv_index] = 1'b0;
          fv_mon_action[fv_index]  = 1'b0;
        end
        default: begin
          fv_halt_action[fv_index] = 1'b1;
          fv_mon_action[fv_index]  = 1'b0;
        end
      endcase
    end
  end
  wire [NUM_WP-1:0] fv_halt_fires = fv_taken & fv_halt_action;
  wire [NUM_WP-1:0] fv_mon_fires = fv_taken & fv_mon_action;

  // Next state: each set event wins over its W1C clear on the same edge; REQ is set while
  // DBGRQ is 1 as after this edge; EXT is set by the sampled ext_halt_i, halted or not.
  wire [NUM_WP-1:0] fv_wp_d = fv_halt_fires | (fv_wp_q & ~dr_wp_cause_clr_i);
  wire [NUM_WP-1:0] fv_mon_d = fv_mon_fires | (fv_mon_q & ~dr_mon_clr_i);
  wire              fv_req_d = dr_ctrl_d_i[IW_CTRL_DBGRQ] || (fv_req_q && !dr_req_cause_clr_i);
  wire              fv_ext_d = bs_ext_halt_s1_i || (fv_ext_q && !dr_ext_cause_clr_i);
  wire              fv_halted_d = (|fv_wp_d) || fv_req_d || fv_ext_d;

  // "Hit capture": a capture event is a fire recorded as WPn or MONn, or EXT set from
  // ext_halt_i sampled while not halted.
  wire [NUM_WP-1:0] fv_hits = fv_halt_fires | fv_mon_fires;
  wire              fv_ext_hit = bs_ext_halt_s1_i && !fv_halted;
  wire              fv_capture = (|fv_hits) || fv_ext_hit;
  wire              fv_release = !fv_halted_d && fv_mon_d == {NUM_WP{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_wp_q         <= {NUM_WP{1'b0}};
      fv_req_q        <= 1'b0;
      fv_ext_q        <= 1'b0;
      fv_mon_q        <= {NUM_WP{1'b0}};
      fv_trig_q       <= {NUM_WP{1'b0}};
      fv_dbgack_bit_q <= 1'b0;
      fv_intdis_bit_q <= 1'b0;
    end else begin
      fv_wp_q         <= fv_wp_d;
      fv_req_q        <= fv_req_d;
      fv_ext_q        <= fv_ext_d;
      fv_mon_q        <= fv_mon_d;
      // Every fire taken, any action, pulses trig_o[n] at N+1.
      fv_trig_q       <= fv_taken;
      fv_dbgack_bit_q <= dr_ctrl_d_i[IW_CTRL_DBGACK];
      fv_intdis_bit_q <= dr_ctrl_d_i[IW_CTRL_INTDIS];
    end
  end

  // Values at the previous edge.
  reg              fv_started_q;
  reg              fv_rst_n_prev_q;
  reg              fv_break_prev_q;
  reg              fv_halt_fire_prev_q;
  reg [NUM_WP-1:0] fv_halt_fires_prev_q;
  reg              fv_mon_fire_prev_q;
  reg [NUM_WP-1:0] fv_mon_fires_prev_q;
  reg [NUM_WP-1:0] fv_taken_prev_q;
  reg              fv_dbgrq_prev_q;
  reg              fv_ext_in_prev_q;
  reg              fv_ext_clr_prev_q;
  reg [NUM_WP-1:0] fv_wp_cause_prev_q;
  reg              fv_req_cause_prev_q;
  reg              fv_ext_cause_prev_q;
  reg [NUM_WP-1:0] fv_mon_prev_q;
  reg [NUM_WP-1:0] fv_wp_clr_prev_q;
  reg              fv_req_clr_prev_q;
  reg [NUM_WP-1:0] fv_mon_clr_prev_q;
  reg [NUM_WP-1:0] fv_trig_only_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q         <= 1'b1;
    fv_rst_n_prev_q      <= rst_ni;
    fv_break_prev_q      <= break_o;
    fv_halt_fire_prev_q  <= |fv_halt_fires;
    fv_halt_fires_prev_q <= fv_halt_fires;
    fv_mon_fire_prev_q   <= |fv_mon_fires;
    fv_mon_fires_prev_q  <= fv_mon_fires;
    fv_taken_prev_q      <= fv_taken;
    fv_dbgrq_prev_q      <= dr_ctrl_d_i[IW_CTRL_DBGRQ];
    fv_ext_in_prev_q     <= bs_ext_halt_s1_i;
    fv_ext_clr_prev_q    <= dr_ext_cause_clr_i;
    fv_wp_cause_prev_q   <= hc_wp_cause_o;
    fv_req_cause_prev_q  <= hc_req_cause_o;
    fv_ext_cause_prev_q  <= hc_ext_cause_o;
    fv_mon_prev_q        <= hc_mon_event_o;
    fv_wp_clr_prev_q     <= dr_wp_cause_clr_i;
    fv_req_clr_prev_q    <= dr_req_cause_clr_i;
    fv_mon_clr_prev_q    <= dr_mon_clr_i;
    fv_trig_only_prev_q  <= fv_taken & ~fv_halt_action & ~fv_mon_action;
  end
  wire fv_live = fv_started_q && rst_ni && fv_rst_n_prev_q;
  wire fv_dut_halted = (|hc_wp_cause_o) || hc_req_cause_o || hc_ext_cause_o;

  // Assumption: power-on, rst_ni is low on the first clock (no initial values).
  // Fires, ACTIONs, ext_halt_i, the control value before and after the edge and the clear
  // strobes are free: the proof holds for any register-file and watchpoint behaviour.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_halt_ctrl_chk: the shadow-model equalities as the set, clear
  // and hold rules (a_break_latency, a_monitor_latency, a_*_no_spurious_clear, a_*_clear,
  // a_*_set_by_hit, a_req_set, a_req_rise_cause, a_trig_per_fire, a_ext_set,
  // a_ext_rise_cause, a_ext_no_spurious_clear, a_ext_clear), a_break_is_halted, a_freeze,
  // a_monitor_irq, a_dbgack, a_intdis, a_halt_rise, a_hit_recorded, a_ext_hit,
  // a_capture_event, a_release, a_capture_not_release, a_break_rise_cause,
  // a_no_set_while_halted, a_no_fire_while_halted, a_trigger_only_no_cause.
  always @(*) begin
    if (fv_live) begin
      // The state against the shadow model.
      fv_a_wp_cause : assert (hc_wp_cause_o == fv_wp_q);
      fv_a_req_cause : assert (hc_req_cause_o == fv_req_q);
      fv_a_ext_cause : assert (hc_ext_cause_o == fv_ext_q);
      fv_a_mon_event : assert (hc_mon_event_o == fv_mon_q);
      fv_a_trig : assert (trig_o == fv_trig_q);
      // Output relations: break_o and the halted flop are "halted"; freeze, IRQ, DBGACK
      // and INTDIS as the protocol lists them.
      fv_a_break_is_halted : assert (break_o == fv_dut_halted);
      fv_a_halted_flop : assert (hc_halted_o == fv_dut_halted);
      fv_a_freeze : assert (freeze_o == (fv_dut_halted || (|hc_mon_event_o)));
      fv_a_monitor_irq : assert (monitor_irq_o == (|hc_mon_event_o));
      fv_a_dbgack : assert (dbgack_o == (fv_halted || fv_dbgack_bit_q));
      fv_a_intdis : assert (intdis_o == (fv_intdis_bit_q || fv_halted));
      // Decodes about this edge: halt start, capture event, recorded fires, EXT capture,
      // release.
      fv_a_halt_rise : assert (hc_halt_rise_o == (!fv_halted && fv_halted_d));
      fv_a_hit : assert (hc_hit_o == fv_hits);
      fv_a_ext_hit : assert (hc_ext_hit_o == fv_ext_hit);
      fv_a_capture : assert (hc_capture_o == fv_capture);
      fv_a_release : assert (hc_release_o == fv_release);
      // A capture event sets some cause, MON or EXT bit, so it never meets a release.
      fv_a_capture_not_release : assert (!(hc_capture_o && hc_release_o));
      // The 1.0 properties, kept with the 2.0 causes: break_o rises only after a
      // halt-action fire, a DBGRQ landing or a sampled ext_halt_i; a halt-action fire
      // halts on the next clock with its cause bits (break latency 1).
      if (break_o && !fv_break_prev_q) begin
        fv_a_break_rise_cause : assert (fv_halt_fire_prev_q || fv_dbgrq_prev_q || fv_ext_in_prev_q);
      end
      if (fv_halt_fire_prev_q) begin
        fv_a_break_latency :
        assert (break_o && (hc_wp_cause_o & fv_halt_fires_prev_q) == fv_halt_fires_prev_q);
      end
      // A monitor-event fire freezes and interrupts on the next clock, with no halt of
      // its own.
      if (fv_mon_fire_prev_q) begin
        fv_a_monitor_latency :
        assert (freeze_o && monitor_irq_o &&
                (hc_mon_event_o & fv_mon_fires_prev_q) == fv_mon_fires_prev_q);
      end
      // An external halt sampled at N: EXT, break_o and freeze_o at N+1, halted or not.
      if (fv_ext_in_prev_q) begin
        fv_a_ext_halts : assert (hc_ext_cause_o && break_o && freeze_o);
      end
      // EXT clears only by its W1C strobe with ext_halt_i sampled low on that edge.
      if (fv_ext_cause_prev_q && !hc_ext_cause_o) begin
        fv_a_ext_clear_rule : assert (fv_ext_clr_prev_q && !fv_ext_in_prev_q);
      end
      // Cause, REQ and MON bits never clear without a write of ones to them.
      fv_a_wp_cause_no_clear :
      assert ((fv_wp_cause_prev_q & ~fv_wp_clr_prev_q & ~hc_wp_cause_o) == {NUM_WP{1'b0}});
      fv_a_mon_no_clear :
      assert ((fv_mon_prev_q & ~fv_mon_clr_prev_q & ~hc_mon_event_o) == {NUM_WP{1'b0}});
      if (fv_req_cause_prev_q && !fv_req_clr_prev_q) begin
        fv_a_req_no_clear : assert (hc_req_cause_o);
      end
      // While halted every fire is ignored: no WP or MON bit newly set, no trig_o pulse.
      if (fv_break_prev_q) begin
        fv_a_halted_ignores_fires :
        assert ((hc_wp_cause_o & ~fv_wp_cause_prev_q) == {NUM_WP{1'b0}} &&
                (hc_mon_event_o & ~fv_mon_prev_q) == {NUM_WP{1'b0}} &&
                trig_o == {NUM_WP{1'b0}});
      end
      // A trigger-only fire sets no cause and no MON bit.
      fv_a_trigger_only_no_cause :
      assert ((((hc_wp_cause_o & ~fv_wp_cause_prev_q) | (hc_mon_event_o & ~fv_mon_prev_q)) &
               fv_trig_only_prev_q) == {NUM_WP{1'b0}});
    end
  end

  // Reachability: a fire of each action with MON_EN 0 and 1, a trigger pulse while a
  // monitor event is pending, a halt by DBGRQ, by EXT, EXT set while halted by a
  // watchpoint and by REQ, an EXT clear that loses, a resume and a fire while halted.
  always @(*) begin
    fv_c_action_00_halt :
    cover (fv_live && (|(wp_fire_s1_i & fv_halt_action)) && !fv_halted && !fv_mon_en);
    fv_c_action_00_mon :
    cover (fv_live && (|(fv_taken & fv_mon_action)) && fv_mon_en &&
           wp_action_i[1:0] == 2'b00 && wp_fire_s1_i[0]);
    fv_c_action_01 : cover (fv_live && fv_taken[0] && wp_action_i[1:0] == 2'b01 && !fv_mon_en);
    fv_c_action_10 : cover (fv_live && fv_taken[0] && wp_action_i[1:0] == 2'b10);
    fv_c_action_11_mon_en :
    cover (fv_live && fv_taken[0] && wp_action_i[1:0] == 2'b11 && fv_mon_en);
    fv_c_trig_pulse : cover (fv_live && trig_o[0] && !break_o);
    fv_c_dbgrq_halt : cover (fv_live && break_o && !fv_break_prev_q && hc_req_cause_o);
    fv_c_ext_halt :
    cover (fv_live && break_o && !fv_break_prev_q && hc_ext_cause_o && !hc_req_cause_o);
    fv_c_ext_while_wp_halted : cover (fv_live && (|hc_wp_cause_o) && bs_ext_halt_s1_i && !fv_ext_q);
    fv_c_ext_while_req_halted : cover (fv_live && hc_req_cause_o && bs_ext_halt_s1_i && !fv_ext_q);
    fv_c_ext_clear_loses : cover (fv_live && fv_ext_q && dr_ext_cause_clr_i && bs_ext_halt_s1_i);
    fv_c_resume : cover (fv_live && !break_o && fv_break_prev_q);
    fv_c_fire_while_halted : cover (fv_live && break_o && (|wp_fire_s1_i));
    fv_c_capture_ext_mon : cover (fv_live && fv_ext_hit && (|fv_mon_fires));
  end

endmodule
