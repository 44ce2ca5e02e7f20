// imp-watch halt control: halt-cause (WPn, REQ, EXT) and monitor-event (MONn) flops, the
// trigger pulses, and the break, freeze, debug-acknowledge, interrupt-disable and
// monitor-interrupt outputs, all loaded from next-state values on the cause bits' edge.
module iw_halt_ctrl #(
    parameter integer NUM_WP = 2
) (
    input  wire                clk_i,
    input  wire                rst_ni,
    // Fires of the cycle sampled on the previous edge and each watchpoint's ACTION
    input  wire [  NUM_WP-1:0] wp_fire_s1_i,
    input  wire [2*NUM_WP-1:0] wp_action_i,
    // External halt request, sampled with the bus
    input  wire                bs_ext_halt_s1_i,
    // Debug control as it stands and as after this edge; DISABLE is applied in the
    // watchpoints and SBZ is never set, so only MON_EN, DBGRQ, DBGACK and INTDIS are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         5:0] dr_ctrl_q_i,
    input  wire [         5:0] dr_ctrl_d_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Write-one-to-clear strobes of the halt-cause register
    input  wire [  NUM_WP-1:0] dr_wp_cause_clr_i,
    input  wire                dr_req_cause_clr_i,
    input  wire                dr_ext_cause_clr_i,
    input  wire [  NUM_WP-1:0] dr_mon_clr_i,
    output wire                break_o,
    output wire                freeze_o,
    output wire                dbgack_o,
    output wire                intdis_o,
    output wire                monitor_irq_o,
    output wire [  NUM_WP-1:0] trig_o,
    output wire [  NUM_WP-1:0] hc_wp_cause_o,
    output wire                hc_req_cause_o,
    output wire                hc_ext_cause_o,
    output wire [  NUM_WP-1:0] hc_mon_event_o,
    output wire                hc_halted_o,
    // About this edge: halted rises, and the hit capture in the register file
    output wire                hc_halt_rise_o,
    output wire                hc_capture_o,
    output wire                hc_release_o,
    output wire [  NUM_WP-1:0] hc_hit_o,
    output wire                hc_ext_hit_o
);
  `include "imp_watch_defs.vh"

  reg  [NUM_WP-1:0] hc_wp_cause_q;
  reg  [NUM_WP-1:0] hc_wp_cause_d;
  reg               hc_req_cause_q;
  reg               hc_req_cause_d;
  reg               hc_ext_cause_q;
  reg               hc_ext_cause_d;
  reg  [NUM_WP-1:0] hc_mon_event_q;
  reg  [NUM_WP-1:0] hc_mon_event_d;
  reg  [NUM_WP-1:0] hc_fire;
  reg  [NUM_WP-1:0] hc_halt_fire;
  reg  [NUM_WP-1:0] hc_mon_fire;
  reg  [NUM_WP-1:0] hc_hit;
  wire [NUM_WP-1:0] hc_act_halt;
  wire [NUM_WP-1:0] hc_act_mon;
  reg               hc_halted_d;
  reg               hc_mon_any_d;
  // Output flops; the halted flop drives break_o and is the "halted" of the fire gate.
  reg               hc_halted_q;
  reg               hc_freeze_q;
  reg               hc_dbgack_q;
  reg               hc_intdis_q;
  reg               hc_irq_q;
  reg  [NUM_WP-1:0] hc_trig_q;

  wire              hc_mon_en = dr_ctrl_q_i[IW_CTRL_MON_EN];

  // While halted the sequencer is stalled and its bus holds no new cycle, so fires are
  // ignored (the watchpoints gate them too; the gate here keeps the protocol whole on
  // its own). EXT is set whatever the state. A set wins over a write-one-to-clear.
  always @(*) begin
    hc_fire        = wp_fire_s1_i & {NUM_WP{~hc_halted_q}};
    hc_halt_fire   = hc_fire & hc_act_halt;
    hc_mon_fire    = hc_fire & hc_act_mon;
    hc_hit         = hc_halt_fire | hc_mon_fire;
    hc_wp_cause_d  = hc_halt_fire | (hc_wp_cause_q & ~dr_wp_cause_clr_i);
    hc_mon_event_d = hc_mon_fire | (hc_mon_event_q & ~dr_mon_clr_i);
    hc_ext_cause_d = bs_ext_halt_s1_i | (hc_ext_cause_q & ~dr_ext_cause_clr_i);
    // REQ follows the control write that sets DBGRQ on the edge it lands, and holds
    // while DBGRQ is 1.
    hc_req_cause_d = dr_ctrl_d_i[IW_CTRL_DBGRQ] | (hc_req_cause_q & ~dr_req_cause_clr_i);
    hc_halted_d    = (|hc_wp_cause_d) | hc_req_cause_d | hc_ext_cause_d;
    hc_mon_any_d   = |hc_mon_event_d;
  end

  // ACTION decode: 00 follows MON_EN, 01 is always an event, 11 always a halt, 10 neither.
  genvar act_index;
  generate
    for (act_index = 0; act_index < NUM_WP; act_index = act_index + 1) begin : g_action
      wire [IW_ACTION_W-1:0] hc_action = wp_action_i[IW_ACTION_W*act_index+:IW_ACTION_W];
      assign hc_act_halt[act_index] = hc_action == IW_ACTION_HALT_ALWAYS ||
          (hc_action == IW_ACTION_HALT && !hc_mon_en);
      assign hc_act_mon[act_index] = hc_action == IW_ACTION_MONITOR ||
          (hc_action == IW_ACTION_HALT && hc_mon_en);
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hc_wp_cause_q  <= {NUM_WP{1'b0}};
      hc_req_cause_q <= 1'b0;
      hc_ext_cause_q <= 1'b0;
      hc_mon_event_q <= {NUM_WP{1'b0}};
      hc_halted_q    <= 1'b0;
      hc_freeze_q    <= 1'b0;
      hc_dbgack_q    <= 1'b0;
      hc_intdis_q    <= 1'b0;
      hc_irq_q       <= 1'b0;
      hc_trig_q      <= {NUM_WP{1'b0}};
    end else begin
      hc_wp_cause_q  <= hc_wp_cause_d;
      hc_req_cause_q <= hc_req_cause_d;
      hc_ext_cause_q <= hc_ext_cause_d;
      hc_mon_event_q <= hc_mon_event_d;
      hc_halted_q    <= hc_halted_d;
      hc_freeze_q    <= hc_halted_d | hc_mon_any_d;
      hc_dbgack_q    <= hc_halted_d | dr_ctrl_d_i[IW_CTRL_DBGACK];
      hc_intdis_q    <= dr_ctrl_d_i[IW_CTRL_INTDIS] | hc_halted_d;
      hc_irq_q       <= hc_mon_any_d;
      hc_trig_q      <= hc_fire;
    end
  end

  assign break_o        = hc_halted_q;
  assign freeze_o       = hc_freeze_q;
  assign dbgack_o       = hc_dbgack_q;
  assign intdis_o       = hc_intdis_q;
  assign monitor_irq_o  = hc_irq_q;
  assign trig_o         = hc_trig_q;
  assign hc_wp_cause_o  = hc_wp_cause_q;
  assign hc_req_cause_o = hc_req_cause_q;
  assign hc_ext_cause_o = hc_ext_cause_q;
  assign hc_mon_event_o = hc_mon_event_q;
  assign hc_halted_o    = hc_halted_q;

  // A capture event is a fire recorded as WPn or MONn, or an EXT set while not halted.
  assign hc_hit_o       = hc_hit;
  assign hc_ext_hit_o   = bs_ext_halt_s1_i & ~hc_halted_q;
  assign hc_capture_o   = (|hc_hit) | hc_ext_hit_o;
  assign hc_release_o   = ~hc_halted_d & ~hc_mon_any_d;

  // The edge on which halted rises, from any cause; it clears the chain latches.
  assign hc_halt_rise_o = hc_halted_d & ~hc_halted_q;

endmodule
