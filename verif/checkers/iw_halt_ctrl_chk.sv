// imp-watch halt control checker: break latency, cause-bit set and clear rules, the
// output relations, the trigger pulses and the external halt of iw_halt_ctrl.
module iw_halt_ctrl_chk #(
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
    input wire [  NUM_WP-1:0] dr_mon_clr_i,
    input wire                break_o,
    input wire                freeze_o,
    input wire                dbgack_o,
    input wire                intdis_o,
    input wire                monitor_irq_o,
    input wire [  NUM_WP-1:0] trig_o,
    input wire [  NUM_WP-1:0] hc_wp_cause_o,
    input wire                hc_req_cause_o,
    input wire                hc_ext_cause_o,
    input wire [  NUM_WP-1:0] hc_mon_event_o,
    input wire                hc_halted_o,
    input wire                hc_halt_rise_o,
    input wire                hc_capture_o,
    input wire                hc_release_o,
    input wire [  NUM_WP-1:0] hc_hit_o,
    input wire                hc_ext_hit_o
);

  // A reset with no clock edge inside it (rst_ni pulsed in scan test mode) leaves $past,
  // $rose and $stable at values sampled before it, so the first rising clk_i edge after
  // such a reset (or after one before any clock edge) is not checked; a reset that spans
  // a rising edge disables nothing more.
  reg chk_reset_tgl_q;
  reg chk_clocked_tgl_q;
  initial begin
    chk_reset_tgl_q   = 1'b0;
    chk_clocked_tgl_q = 1'b0;
  end
  always @(negedge rst_ni) begin
    chk_reset_tgl_q <= !chk_reset_tgl_q;
  end
  always @(posedge clk_i) begin
    chk_clocked_tgl_q <= chk_reset_tgl_q;
  end
  wire chk_unclocked_reset = chk_clocked_tgl_q != chk_reset_tgl_q;
  // The shared include declares every project constant; a checker uses only a few.
  /* verilator lint_off UNUSEDPARAM */
  `include "imp_watch_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Halted as the cause bits say, the fires the protocol takes (none while halted), and
  // those that halt or raise a monitor event, by ACTION and MON_EN.
  wire                 chk_halted = (|hc_wp_cause_o) || hc_req_cause_o || hc_ext_cause_o;
  wire                 chk_mon_en = dr_ctrl_q_i[IW_CTRL_MON_EN];
  wire    [NUM_WP-1:0] chk_recorded = chk_halted ? '0 : wp_fire_s1_i;
  reg     [NUM_WP-1:0] chk_act_halt;
  reg     [NUM_WP-1:0] chk_act_mon;
  integer              chk_index;
  always @(*) begin
    for (chk_index = 0; chk_index < NUM_WP; chk_index = chk_index + 1) begin
      chk_act_halt[chk_index] = wp_action_i[2*chk_index+:2] == 2'b11 ||
          (wp_action_i[2*chk_index+:2] == 2'b00 && !chk_mon_en);
      chk_act_mon[chk_index] = wp_action_i[2*chk_index+:2] == 2'b01 ||
          (wp_action_i[2*chk_index+:2] == 2'b00 && chk_mon_en);
    end
  end
  wire [NUM_WP-1:0] chk_halt_hits = chk_recorded & chk_act_halt;
  wire [NUM_WP-1:0] chk_mon_hits = chk_recorded & chk_act_mon;
  wire              chk_ext_event = bs_ext_halt_s1_i && !chk_halted;
  wire [NUM_WP-1:0] chk_trig_only = chk_recorded & ~chk_act_halt & ~chk_act_mon;

  // The assertions are wrapped by hand: the formatter would put each $past() argument on
  // a line of its own.
  // verilog_format: off
  // break_o rises only on the edge after a recorded halt-mode hit, or with REQ.
  a_break_rise_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      $rose(break_o) |-> $past(|chk_halt_hits) || hc_req_cause_o || hc_ext_cause_o);
  // A recorded halt-mode hit halts on the next edge with its cause bits: latency 1.
  a_break_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) |chk_halt_hits |=>
      break_o && (hc_wp_cause_o & $past(chk_halt_hits)) == $past(chk_halt_hits));
  // A recorded monitor-mode hit freezes and interrupts on the next edge, without a halt.
  a_monitor_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) |chk_mon_hits |=>
      freeze_o && monitor_irq_o && (hc_mon_event_o & $past(chk_mon_hits)) == $past(chk_mon_hits));

  // Cause and MON bits never clear without their clear strobe.
  a_wp_cause_no_spurious_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (~hc_wp_cause_o & $past(hc_wp_cause_o & ~dr_wp_cause_clr_i)) == '0);
  a_mon_no_spurious_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (~hc_mon_event_o & $past(hc_mon_event_o & ~dr_mon_clr_i)) == '0);
  a_req_no_spurious_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      $fell(hc_req_cause_o) |-> $past(dr_req_cause_clr_i));
  // A clear strobe clears its bit unless a set lands on the same edge.
  a_wp_cause_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (hc_wp_cause_o & $past(dr_wp_cause_clr_i & ~chk_halt_hits)) == '0);
  a_mon_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (hc_mon_event_o & $past(dr_mon_clr_i & ~chk_mon_hits)) == '0);
  a_req_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_req_cause_clr_i && !dr_ctrl_d_i[IW_CTRL_DBGRQ] |=> !hc_req_cause_o);

  // Bits are set only by the event of their kind; while halted no hit sets anything.
  a_wp_cause_set_by_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (hc_wp_cause_o & ~$past(hc_wp_cause_o) & ~$past(chk_halt_hits)) == '0);
  a_mon_set_by_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> (hc_mon_event_o & ~$past(hc_mon_event_o) & ~$past(chk_mon_hits)) == '0);
  a_no_set_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_halted |=>
      (hc_wp_cause_o & ~$past(hc_wp_cause_o)) == '0 &&
      (hc_mon_event_o & ~$past(hc_mon_event_o)) == '0);
  // REQ is set on the edge the DBGRQ write lands and only then.
  a_req_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_ctrl_d_i[IW_CTRL_DBGRQ] |=> hc_req_cause_o);
  a_req_rise_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      $rose(hc_req_cause_o) |-> $past(dr_ctrl_d_i[IW_CTRL_DBGRQ]));

  // Output relations, every cycle.
  a_break_is_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      break_o == chk_halted && hc_halted_o == chk_halted);
  a_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      freeze_o == (chk_halted || (|hc_mon_event_o)));
  a_monitor_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      monitor_irq_o == (|hc_mon_event_o));
  a_dbgack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> dbgack_o == (chk_halted || $past(dr_ctrl_d_i[IW_CTRL_DBGACK])));
  a_intdis :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> intdis_o == ($past(dr_ctrl_d_i[IW_CTRL_INTDIS]) || chk_halted));

  // Capture interface: the recorded hits, an event, and the release after this edge.
  a_hit_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      hc_hit_o == (chk_halt_hits | chk_mon_hits));
  a_capture_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      hc_capture_o == ((|(chk_halt_hits | chk_mon_hits)) || chk_ext_event));
  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> $past(hc_release_o) == (!chk_halted && hc_mon_event_o == '0));

  a_capture_not_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hc_capture_o && hc_release_o));

  // Release 2.0: trigger pulses, trigger-only fires, the external halt and the halt start.
  // trig_o is one clock for each fire taken, whatever its action, and nothing else.
  a_trig_per_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> trig_o == $past(chk_recorded));
  // No fire is taken while halted: no trigger pulse follows a halted clock.
  a_no_fire_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) chk_halted |=> trig_o == '0);
  // A trigger-only fire (ACTION 10) sets no cause and no MON bit.
  a_trigger_only_no_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) 1'b1 |=>
      (((hc_wp_cause_o & ~$past(hc_wp_cause_o)) | (hc_mon_event_o & ~$past(hc_mon_event_o))) &
      $past(chk_trig_only)) == '0);
  // EXT is set on the edge after ext_halt_i is sampled, halted or not, and halts.
  a_ext_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      bs_ext_halt_s1_i |=> hc_ext_cause_o && break_o && freeze_o);
  a_ext_rise_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      $rose(hc_ext_cause_o) |-> $past(bs_ext_halt_s1_i));
  // EXT clears only by its W1C strobe, and not while the request is still sampled high.
  a_ext_no_spurious_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      $fell(hc_ext_cause_o) |-> $past(dr_ext_cause_clr_i) && !$past(bs_ext_halt_s1_i));
  a_ext_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      dr_ext_cause_clr_i && !bs_ext_halt_s1_i |=> !hc_ext_cause_o);
  // The EXT capture event: an external halt request sampled while not halted.
  a_ext_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset) hc_ext_hit_o == chk_ext_event);
  // Halt start: on this edge halted rises.
  a_halt_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni || chk_unclocked_reset)
      1'b1 |=> $past(hc_halt_rise_o) == (break_o && !$past(break_o)));

  // verilog_format: on

endmodule

bind iw_halt_ctrl iw_halt_ctrl_chk #(.NUM_WP(NUM_WP)) u_iw_halt_ctrl_chk (.*);
