// JTAG request channel test: iw_jchan_tck and iw_jchan_sys driven by a model of the
// TAP's Update-DR outputs, record and access window, and a register file model, on
// asynchronous clocks, checked against "Crossings", "JTAG request channel", "Debug chain
// frame", "Clocks and resets" and "Bad input" of the imp-watch debug bridge
// specification, with the two-phase (toggle) rules of "JTAG request channel". TRST_n is
// applied as it reaches the channel's inputs. +directed runs a directed case of the event
// bits instead of the random bench.
#include <cinttypes>
#include <map>
#include <memory>
#include <vector>

#include "Vtb_jchan.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

constexpr uint64_t kRecMask = (uint64_t{1} << 38) - 1;
constexpr int kRecWriteBit = 37;
constexpr int kRecAddrLsb = 32;
constexpr int kPayAccessBit = 38;
constexpr int kPayLenBit = 39;
constexpr int kPayOverrunBit = 40;
constexpr int kDebugChainLen = 38;
constexpr uint64_t kNever = ~uint64_t{0} >> 2;

int popcount64(uint64_t v) { return __builtin_popcountll(v); }

// One handshake as launched by the TCK half, with what the system half must show.
struct Request {
  bool access = false;
  bool len = false;
  bool ovr = false;
  uint64_t record = 0;
  uint64_t launch_ps = 0;
  uint64_t launch_sys_edge = 0;  // system edges seen before the launch
  bool seen_acc = false;
  bool seen_len = false;
  bool seen_ovr = false;
  uint64_t first_pulse_edge = 0;
  bool done() const { return seen_acc == access && seen_len == len && seen_ovr == ovr; }
};

// An error event raised by the TAP model at a TCK falling edge, until a request
// carries it. Events raised while the TCK half may be in reset are optional.
struct Event {
  uint64_t fall;  // index of the TCK falling edge
  bool mandatory;
};

// kTrst: TRST_n low, or released and waiting for the next rising TCK edge (the TAP then
// leaves Test-Logic-Reset for Run-Test/Idle).
enum TapState { kRunIdle, kSelectDr, kCaptureDr, kShiftDr, kExit1Dr, kUpdateDr, kTrst };
const char* const kTapStateName[] = {"Run-Test/Idle", "Select-DR", "Capture-DR", "Shift-DR",
                                     "Exit1-DR",      "Update-DR", "Test-Logic-Reset"};
enum ScanKind { kScanAccess, kScanLenDebug, kScanLenSelect };
// Dropped debug-chain Update-DRs since the last executed access or the channel's reset:
// none (the next drop raises the overrun event), some (further drops raise none), or not
// known (a drop near the reset release, which the TCK half may not have seen).
enum RunState { kRunNone, kRunDropped, kRunUnknown };

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("jchan"),
        sched_(rng_),
        watchdog_(chk_, args_.num("max_sys_cycles",
                                  args_.num("accesses", 3000) * 300 * args_.num("tck_period", 20000) /
                                          args_.num("sys_period", 2000) +
                                      200000)) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    // A failed assertion of a bound checker is reported and counted, and fails the run.
    context_->errorLimit(50);
    top_ = std::make_unique<Vtb_jchan>(context_.get(), "top");
    accesses_target_ = args_.num("accesses", 3000);
    sys_period_ = args_.num("sys_period", 2000);
    tck_period_ = args_.num("tck_period", 20000);
    rti_max_ = args_.num("rti_max", 4);
    rti_retry_max_ = args_.num("rti_retry_max", rti_max_);
    rti_fixed_ = args_.num("rti_fixed", 0);
    writes_only_ = args_.num("writes_only", 0) != 0;
    max_scans_per_access_ = args_.num("max_scans_per_access", 0);
    p_rti0_ = args_.real("p_rti0", 0.2);
    p_len_ = args_.real("p_len", 0.08);
    p_short_ = args_.real("p_short", 0.0);
    p_rogue_ = args_.real("p_rogue", 0.0);
    p_tck_stop_ = args_.real("p_tck_stop", 0.0);
    reset_every_ps_ = args_.num("reset_every", 0);
    p_reset_hit_ = args_.real("p_reset_hit", 0.0);
    check_rti1_ready_ = args_.num("check_rti1_ready", 0) != 0;
    p_trst_ = args_.real("p_trst", 0.0);
    // Each access the debugger finishes (its scan captured READY=1) is executed exactly
    // once, unless a reset or TRST_n may cut it, or a scan is not a real 38-bit one.
    track_once_ = p_rogue_ <= 0 && p_short_ <= 0 && p_trst_ <= 0 && reset_every_ps_ == 0 &&
                  p_reset_hit_ <= 0;
    for (auto& word : mem_) word = static_cast<uint32_t>(rng_.bits(32));
  }

  int run();
  int finish();

 private:
  // Evaluation with the register file answering the addressed read combinationally.
  void settle() {
    top_->eval();
    top_->dr_rdata_i = mem_[top_->js_acc_addr_o & 31];
    top_->eval();
  }

  // The TCK half's reset is rst_ni through a reset synchronizer on TCK: asserted at once,
  // released after two rising TCK edges. One more edge is left as a margin in which the
  // model accepts either behaviour.
  bool tck_in_reset() const { return !top_->rst_ni || tck_rises_since_release_ < 2; }
  bool tck_shadow() const { return !top_->rst_ni || tck_rises_since_release_ < 3; }
  bool sys_shadow() const { return !top_->rst_ni || sys_edges_since_release_ < 3; }
  // The TCK half's ack synchronizer output, when every sample it can hold agrees: 1 or 0,
  // or -1 while it may be changing. ack_hist_ bit 0 is the sample of the last rising
  // edge n. Two flops give ack as sampled at n-1 after edge n (READY, the next falling
  // edge) and at n-2 before it (the record flops on edge n); the synchronizers' extra
  // cycle one edge more. One more sample is kept as a margin.
  int ack_sync_known(bool before_rise) const {
    const uint64_t mask = before_rise ? 0x1C : 0xE;
    const uint64_t window = ack_hist_ & mask;
    return window == mask ? 1 : window == 0 ? 0 : -1;
  }

  uint64_t new_target() {
    uint64_t value;
    do {
      value = rng_.bits(38);
      if (writes_only_) value |= uint64_t{1} << kRecWriteBit;
    } while (popcount64(value ^ target_) < 12 || (track_once_ && exec_count_.count(value)));
    return value;
  }
  void plan_scan();
  void tck_rise();
  void tck_fall();
  void sys_rise();
  void tick();
  void apply_trst();
  void maybe_schedule_trst(uint64_t from_ps, uint64_t span_ps, double p) {
    if (p_trst_ <= 0 || draining_ || trst_at_ps_ != kNever || state_ == kTrst) return;
    if (rng_.chance(p)) trst_at_ps_ = from_ps + rng_.range(0, span_ps);
  }
  void add_event(std::vector<Event>& list, bool mandatory) {
    list.push_back({tck_falls_, mandatory});
  }
  // The debugger is done with the current target: its scan captured READY=1.
  void target_done() {
    if (track_once_) issued_.push_back(target_);
    if (scans_this_target_ > scans_per_target_worst_) scans_per_target_worst_ = scans_this_target_;
    scans_this_target_ = 0;
    ++n_targets_done_;
    target_ = new_target();
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Scheduler sched_;
  iw::Watchdog watchdog_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_jchan> top_;
  int clk_ = -1, tck_ = -1, tick_ = -1;

  // Run parameters.
  uint64_t accesses_target_;
  uint64_t sys_period_, tck_period_;
  uint64_t rti_max_, rti_retry_max_, rti_fixed_;
  bool writes_only_;
  uint64_t max_scans_per_access_;
  double p_rti0_, p_len_, p_short_, p_rogue_, p_tck_stop_, p_reset_hit_;
  uint64_t reset_every_ps_;
  bool check_rti1_ready_;
  double p_trst_ = 0.0;
  bool track_once_;

  // TAP model.
  TapState state_ = kRunIdle;
  ScanKind kind_ = kScanAccess;
  uint64_t rti_left_ = 2;
  uint64_t rti_planned_ = 2;
  int shifts_planned_ = kDebugChainLen;
  int shifted_ = 0;
  bool short_scan_ = false;
  bool rogue_ = false;
  bool captured_ready_ = false;
  uint64_t target_ = 0;
  uint64_t record_ = 0;
  bool draining_ = false;
  uint64_t drain_falls_ = 0;
  // READY after one Run-Test/Idle TCK: the previous scan's Update-DR launched the last
  // request and nothing disturbed it.
  bool rti1_candidate_ = false;
  uint64_t last_launch_fall_ = 0;
  uint64_t prev_update_fall_ = 0;
  // This scan is a real 38-bit access scan that captured READY=1 with the channel out of
  // reset, and no reset came since: its Update-DR must be executed.
  bool scan_ready1_ = false;

  // Channel model.
  std::vector<Event> pend_len_, pend_ovr_;
  RunState run_state_ = kRunNone;
  Request cur_;
  bool cur_valid_ = false;  // cur_ is outstanding or was completed, not dropped
  bool have_payload_ = false;
  uint64_t last_payload_ = 0;
  uint64_t ack_hist_ = 0;  // jc_ack_o sampled at TCK rising edges, bit 0 newest
  uint64_t win_hist_ = 0;  // tr_window_i sampled at system edges
  uint64_t req_hist_ = 0;  // jc_req_o sampled at system edges
  uint64_t tck_falls_ = 0, tck_rises_ = 0, sys_edges_ = 0;
  uint64_t tck_rises_since_release_ = 0, sys_edges_since_release_ = 0;
  uint64_t sys_release_edge_ = 0;
  bool deadline_reported_ = false;
  bool released_once_ = false;
  uint32_t mem_[32];
  uint64_t rsp_model_ = 0;
  // Accesses the debugger finished, and how often each record was executed.
  std::vector<uint64_t> issued_;
  std::map<uint64_t, int> exec_count_;
  uint64_t scans_this_target_ = 0, scans_per_target_worst_ = 0, n_targets_done_ = 0;

  // Timed actions on the tick clock.
  uint64_t next_reset_ps_ = kNever;
  uint64_t reset_release_ps_ = kNever;
  uint64_t tck_restart_ps_ = kNever;
  uint64_t trst_at_ps_ = kNever;
  uint64_t trst_release_ps_ = kNever;
  bool trst_low_ = false;
  bool update_fall_pending_ = false;  // in Update-DR, its falling edge still to come
  // The record flops were known free (loading) on the rising edge that entered Update-DR.
  bool record_loaded_at_update_ = false;

  // Figures.
  uint64_t landing_worst_ = 0;
  uint64_t n_access_ = 0, n_reads_ = 0, n_ready0_ = 0, n_launch_in_flight_ = 0;
  uint64_t n_len_events_ = 0, n_ovr_events_ = 0, n_len_pulses_ = 0, n_ovr_pulses_ = 0;
  uint64_t n_event_only_ = 0, n_tck_stops_ = 0, n_resets_ = 0, n_reset_mid_ = 0;
  uint64_t n_dropped_ = 0, n_rti1_checked_ = 0, n_rsp_checked_ = 0, n_window_checks_ = 0;
  uint64_t n_done_tck_stopped_ = 0;
  uint64_t n_trst_ = 0, n_trst_cancel_launch_ = 0, n_trst_in_flight_ = 0, n_trst_mid_shift_ = 0;
  uint64_t n_record_moving_ = 0;
  uint64_t n_drops_ = 0, n_later_drops_ = 0, n_ready1_scans_ = 0, n_ready1_dropped_ = 0;
  uint64_t n_held_by_window_ = 0, n_events_on_access_ = 0, n_event_only_checked_ = 0;
  uint64_t n_record_reload_ack_ = 0, n_ready_reset_checked_ = 0;
  uint64_t n_record_frozen_checked_ = 0, n_record_loaded_checked_ = 0;
  uint64_t n_event_bits_frozen_checked_ = 0, n_event_bits_free_checked_ = 0;
  uint64_t n_services_ = 0, n_ack_checked_ = 0, n_rogue_stale_record_ = 0;
};

// TRST_n as it reaches the channel's inputs: asynchronously, the TAP is in
// Test-Logic-Reset, so the window and the Update-DR decodes fall. The specification
// does not list the debug chain's shift register among what TRST_n resets, so either
// happens: the record holds, or it clears. A launch not yet sampled by its falling edge
// is lost (the debugger repeats the scan); a request already launched completes once.
void Bench::apply_trst() {
  ++n_trst_;
  if (state_ == kUpdateDr && top_->tr_launch_i) {
    if (update_fall_pending_) ++n_trst_cancel_launch_;
    else if (kind_ == kScanAccess) target_done();  // sampled: the debugger moves on
  }
  if (state_ == kShiftDr) ++n_trst_mid_shift_;
  if (cur_valid_ && !cur_.done()) ++n_trst_in_flight_;
  state_ = kTrst;
  trst_low_ = true;
  update_fall_pending_ = false;
  rti1_candidate_ = false;
  captured_ready_ = false;
  scan_ready1_ = false;
  if (rng_.chance(0.5)) record_ = 0;
  top_->tr_record_i = record_;
  top_->tr_window_i = 0;
  top_->tr_launch_i = 0;
  top_->tr_overrun_i = 0;
  top_->tr_len_err_i = 0;
  settle();
  trst_release_ps_ = sched_.now() + rng_.range(500, 3 * tck_period_);
}

void Bench::plan_scan() {
  if (draining_) {
    rti_left_ = kNever;
    return;
  }
  // Run-Test/Idle TCKs before the next scan: none, OpenOCD's one, or a few; or a fixed
  // count for every scan (a debugger retrying at a fixed interval).
  // After READY=0 the debugger waits up to rti_retry_max TCKs before repeating.
  const bool retry = kind_ == kScanAccess && !captured_ready_;
  if (rti_fixed_ > 0) rti_planned_ = rti_fixed_;
  else if (rng_.chance(p_rti0_)) rti_planned_ = 0;
  else if (rng_.chance(0.5)) rti_planned_ = 1;
  else rti_planned_ = rng_.range(1, retry ? rti_retry_max_ : rti_max_);
  rti_left_ = rti_planned_;
  short_scan_ = false;
  rogue_ = false;
  if (rng_.chance(p_len_)) {
    kind_ = rng_.chance(0.5) ? kScanLenDebug : kScanLenSelect;
    static const int kBadCounts[] = {0, 1, 3, 5, 37, 39, 63};
    shifts_planned_ = kBadCounts[rng_.range(0, 6)];
    if (kind_ == kScanLenSelect && shifts_planned_ == 4) shifts_planned_ = 5;
  } else {
    kind_ = kScanAccess;
    short_scan_ = rng_.chance(p_short_);
    rogue_ = rng_.chance(p_rogue_);
    shifts_planned_ = short_scan_ ? static_cast<int>(rng_.range(0, 3)) : kDebugChainLen;
  }
}

// Rising TCK: the TAP state flop moves; decodes, the window and the debug chain's shift
// register change just after the edge, so they are applied after the design has seen
// the edge. Like the TAP, the model changes the record only on edges leaving Capture-DR
// and Shift-DR of the debug chain: it holds on the edge entering Update-DR and after.
void Bench::tck_rise() {
  ++tck_rises_;
  if (top_->rst_ni) ++tck_rises_since_release_;
  // The ack synchronizer is held in reset with the TCK half and samples nothing then:
  // count its input as 0. It is released by the edge after the reset's release.
  ack_hist_ = (ack_hist_ << 1) | (tck_in_reset() ? 0 : (top_->jc_ack_o & 1));
  TapState next = state_;
  bool window = top_->tr_window_i;
  const uint64_t record_model_before = record_;
  const bool debug_chain = kind_ != kScanLenSelect;
  switch (state_) {
    case kRunIdle:
      if (rti_left_ == 0 || --rti_left_ == 0) next = kSelectDr;
      if (draining_) next = kRunIdle;
      break;
    case kSelectDr:
      next = kCaptureDr;
      break;
    case kCaptureDr: {
      captured_ready_ = top_->jc_ready_o;
      const uint64_t rsp = top_->js_rsp_o;
      scan_ready1_ = false;
      if (kind_ == kScanAccess) {
        if (!captured_ready_) ++n_ready0_;
        scan_ready1_ = captured_ready_ && !short_scan_ && !tck_shadow();
        if (captured_ready_ && !sys_shadow()) {
          ++n_rsp_checked_;
          IW_CHECK(chk_, rsp == rsp_model_,
                   "capture with READY=1: js_rsp=%010" PRIx64 ", expected %010" PRIx64, rsp,
                   rsp_model_);
        }
        if (check_rti1_ready_ && rti1_candidate_ && last_launch_fall_ == prev_update_fall_ &&
            rti_planned_ >= 1 && !sys_shadow()) {
          ++n_rti1_checked_;
          IW_CHECK(chk_, captured_ready_,
                   "READY=0 captured after one Run-Test/Idle TCK at the rated clock ratio");
        }
      }
      rti1_candidate_ = false;
      // The window opens on the edge leaving Capture-DR of the debug chain, where the
      // chain captures {READY, response} (a short scan stands for a full one and holds
      // its record from here). The select register's scan leaves the chain alone.
      window = debug_chain;
      if (debug_chain) {
        record_ = ((uint64_t)captured_ready_ << 37) | (captured_ready_ ? rsp : 0);
        if (short_scan_ && shifts_planned_ == 0) record_ = target_;
      }
      next = shifts_planned_ == 0 ? kExit1Dr : kShiftDr;
      shifted_ = 0;
      // TRST_n somewhere in the shift that follows.
      if (shifts_planned_ > 0)
        maybe_schedule_trst(sched_.now(), shifts_planned_ * tck_period_, p_trst_ * 0.3);
      break;
    }
    case kShiftDr: {
      // TDI enters the MSB; after 38 shifts the debug chain holds the target record.
      if (debug_chain) {
        const uint64_t tdi = (target_ >> shifted_) & 1;
        record_ = ((record_ >> 1) | (tdi << 37)) & kRecMask;
      }
      if (++shifted_ >= shifts_planned_) {
        next = kExit1Dr;
        if (short_scan_) record_ = target_;
      }
      break;
    }
    case kExit1Dr:
      next = kUpdateDr;
      break;
    case kUpdateDr:
      window = false;
      if (kind_ == kScanAccess) {
        ++scans_this_target_;
        if (max_scans_per_access_ > 0 && scans_this_target_ == max_scans_per_access_ + 1)
          chk_.fail("access %010" PRIx64 " not executed after %" PRIu64
                    " scans: the debugger's retries are locked out",
                    target_, max_scans_per_access_);
      }
      // The debugger moves on after a launch and repeats the scan after READY=0.
      if (kind_ == kScanAccess && top_->tr_launch_i) target_done();
      plan_scan();
      next = rti_planned_ == 0 && !draining_ ? kSelectDr : kRunIdle;
      break;
    case kTrst:
      window = false;
      if (!trst_low_) {
        // Test-Logic-Reset to Run-Test/Idle; the scan whose launch was lost is repeated
        // with the same record.
        plan_scan();
        if (rti_left_ == 0) rti_left_ = 1;
        next = kRunIdle;
      }
      break;
  }
  const bool req_at_edge = top_->jc_req_o;
  const uint64_t record_at_edge = top_->tr_record_i;
  const uint64_t pay_before = top_->jc_payload_o;
  // Busy = req != ack_sync, as the record flops sample it on this edge.
  const int ack_sync = tck_in_reset() ? -1 : ack_sync_known(true);
  const bool def_busy = ack_sync >= 0 && req_at_edge != (ack_sync != 0);
  const bool def_free = ack_sync >= 0 && req_at_edge == (ack_sync != 0);
  top_->tck_i = 1;
  settle();
  const uint64_t pay_after = top_->jc_payload_o;

  // The record bits are rising-edge flops loaded from the TAP's record while the channel
  // is free and frozen while it is busy; the event bits are falling-edge flops.
  if (def_busy) {
    ++n_record_frozen_checked_;
    IW_CHECK(chk_, (pay_after & kRecMask) == (pay_before & kRecMask),
             "payload record changed on a rising TCK edge with the channel busy (req %d, ack "
             "seen %d): %010" PRIx64 " -> %010" PRIx64,
             req_at_edge, ack_sync, pay_before & kRecMask, pay_after & kRecMask);
  } else if (def_free) {
    ++n_record_loaded_checked_;
    IW_CHECK(chk_, (pay_after & kRecMask) == record_at_edge,
             "payload record %010" PRIx64 " not loaded from the TAP's record %010" PRIx64
             " on a rising TCK edge with the channel free",
             pay_after & kRecMask, record_at_edge);
    // A reload after a served request (never read: the system side waits for req).
    if (have_payload_ && (pay_after & kRecMask) != (pay_before & kRecMask))
      ++n_record_reload_ack_;
  }
  IW_CHECK(chk_, (pay_after >> kPayAccessBit) == (pay_before >> kPayAccessBit),
           "ACCESS/LEN/OVERRUN bits changed on a rising TCK edge");

  state_ = next;
  top_->tr_window_i = window;
  top_->tr_launch_i = 0;
  top_->tr_overrun_i = 0;
  top_->tr_len_err_i = 0;
  if (state_ == kUpdateDr) {
    update_fall_pending_ = true;
    record_loaded_at_update_ = def_free;
    // The TAP's record does not change on the edge entering Update-DR.
    IW_CHECK(chk_, record_ == record_model_before && record_ == record_at_edge,
             "testbench: the TAP model changed its record entering Update-DR");
    // TRST_n between this rising edge and the falling edge that would sample it.
    maybe_schedule_trst(sched_.now(), tck_period_ / 4, p_trst_ * 0.4);
    if (kind_ == kScanAccess) {
      if (captured_ready_ || rogue_) top_->tr_launch_i = 1;
      else top_->tr_overrun_i = 1;
    } else {
      top_->tr_len_err_i = 1;
    }
    if (p_tck_stop_ > 0 && top_->tr_launch_i && rng_.chance(p_tck_stop_) &&
        tck_restart_ps_ == kNever) {
      // TCK rests low right after this Update-DR's falling edge.
      sched_.stop(tck_);
      tck_restart_ps_ = sched_.now() + tck_period_ + rng_.range(20000, 3000000);
      ++n_tck_stops_;
    }
  }
  top_->tr_record_i = record_;
  settle();

  // READY as it stands: 0 while the TCK half is held in reset, else req == ack_sync.
  const bool req = top_->jc_req_o;
  const bool ready = top_->jc_ready_o;
  if (tck_in_reset()) {
    ++n_ready_reset_checked_;
    IW_CHECK(chk_, !ready, "jc_ready_o=1 while the channel's TCK half is held in reset");
  } else if (ack_sync_known(false) >= 0) {
    const bool seen = ack_sync_known(false) != 0;
    IW_CHECK(chk_, ready == (req == seen), "jc_ready_o=%d with req %d and ack %d seen", ready,
             req, seen);
  }
}

// Falling TCK: the channel's TCK half samples the Update-DR outputs and the window.
void Bench::tck_fall() {
  ++tck_falls_;
  const bool shadow = tck_shadow();
  const bool in_reset = tck_in_reset();
  const bool req_before = top_->jc_req_o;
  const bool launch = top_->tr_launch_i;
  const bool ovr_in = top_->tr_overrun_i;
  const bool len_in = top_->tr_len_err_i;
  const bool window = top_->tr_window_i;
  const uint64_t record = top_->tr_record_i;
  const uint64_t pay_before = top_->jc_payload_o;
  // Busy = req != ack_sync, with ack_sync as it stands after the last rising edge.
  const int ack_sync = in_reset ? -1 : ack_sync_known(false);
  const bool def_free = !shadow && ack_sync >= 0 && req_before == (ack_sync != 0);
  const bool def_busy = ack_sync >= 0 && req_before != (ack_sync != 0);
  const bool is_update = state_ == kUpdateDr;
  update_fall_pending_ = false;
  // Whether this edge has an event to decode at all: none pending, none raised.
  const bool no_event = pend_len_.empty() && pend_ovr_.empty() && !len_in && !ovr_in;

  top_->tck_i = 0;
  settle();
  const bool req_after = top_->jc_req_o;
  const uint64_t pay = top_->jc_payload_o;
  // A request is one change of req. In reset req holds its reset value; before the
  // first release the flop may take it only on this edge (no reset edge came before).
  const bool rose = !in_reset && req_before != req_after;

  if (in_reset) {
    if (released_once_)
      IW_CHECK(chk_, req_before == req_after,
               "jc_req_o changed while the channel's TCK half is held in reset");
    IW_CHECK(chk_, !top_->jc_ready_o,
             "jc_ready_o=1 while the channel's TCK half is held in reset");
  }
  if (rose) IW_CHECK(chk_, !def_busy, "jc_req_o changed while the channel was busy (ack not seen)");
  // Record bits are rising-edge flops.
  IW_CHECK(chk_, (pay & kRecMask) == (pay_before & kRecMask),
           "payload record changed on a falling TCK edge");

  const bool p_access = (pay >> kPayAccessBit) & 1;
  const bool p_len = (pay >> kPayLenBit) & 1;
  const bool p_ovr = (pay >> kPayOverrunBit) & 1;

  // The event bits are loaded on every falling edge while the channel is free, from that
  // edge's decodes, and frozen while it is busy: ACCESS is 1 exactly when this edge
  // launches an access, and with no event pending or raised LEN and OVERRUN are 0.
  if (def_busy) {
    ++n_event_bits_frozen_checked_;
    IW_CHECK(chk_, (pay >> kPayAccessBit) == (pay_before >> kPayAccessBit),
             "ACCESS/LEN/OVERRUN bits changed on a falling edge with the channel busy: %d%d%d -> "
             "%d%d%d",
             (int)((pay_before >> kPayOverrunBit) & 1), (int)((pay_before >> kPayLenBit) & 1),
             (int)((pay_before >> kPayAccessBit) & 1), p_ovr, p_len, p_access);
  } else if (def_free) {
    ++n_event_bits_free_checked_;
    IW_CHECK(chk_, p_access == (launch && rose),
             "payload ACCESS=%d after a falling edge with the channel free (launch %d, req "
             "changed %d): not this edge's decode",
             p_access, launch, rose);
    if (no_event)
      IW_CHECK(chk_, !p_len && !p_ovr,
               "payload LEN=%d OVERRUN=%d after a free falling edge with no event", p_len, p_ovr);
  }

  if (launch) {
    if (rose) {
      IW_CHECK(chk_, p_access, "launch on a free channel sent without ACCESS");
      // A launch carries the record shifted in by its own scan.
      // A launch carries the record shifted in by its own scan when it captured READY=1:
      // the channel stayed free and loaded the record up to the edge entering Update-DR.
      // A rogue launch (READY=0 captured, which the TAP never gives) can find the channel
      // free at the falling edge after the record flops were still frozen on that rising
      // edge; the specification promises nothing for its record.
      if (captured_ready_ || record_loaded_at_update_)
        IW_CHECK(chk_, (pay & kRecMask) == record && record == target_,
                 "payload record %010" PRIx64 " differs from the launched record %010" PRIx64
                 " (scan shifted %010" PRIx64 ", captured READY %d, rogue %d, short %d)",
                 pay & kRecMask, record, target_, captured_ready_, rogue_, short_scan_);
      else if ((pay & kRecMask) != record)
        ++n_rogue_stale_record_;
    } else {
      if (!shadow) IW_CHECK(chk_, !def_free, "launch on a free channel was not sent");
      if (def_busy) ++n_launch_in_flight_;
    }
  } else if (rose) {
    IW_CHECK(chk_, !p_access, "request with ACCESS but no launch");
  }

  // Overrun rule: the first dropped debug-chain Update-DR after an executed access (or
  // after the channel's reset) raises the event; further drops before the next executed
  // access raise none. A drop while the TCK half is held in reset is not seen at all.
  const bool taken = launch && rose;
  const bool drop = !in_reset && ((launch && !rose) || ovr_in);
  if (taken) {
    run_state_ = kRunNone;
  } else if (drop) {
    ++n_drops_;
    if (run_state_ == kRunDropped) {
      ++n_later_drops_;
    } else {
      add_event(pend_ovr_, !shadow && run_state_ == kRunNone);
      ++n_ovr_events_;
      run_state_ = shadow ? kRunUnknown : kRunDropped;
    }
  }
  if (len_in && !in_reset) {
    add_event(pend_len_, !shadow);
    ++n_len_events_;
  }

  // Pending events ride on the next request; with none, an event-only request leaves on
  // the first falling edge with the channel free and the TAP's access window closed.
  // The specification also lets them leave on the Update-DR falling edge of a scan
  // that launches no access (dropped or of the wrong length).
  const bool no_access_update = is_update && !taken && (launch || ovr_in || len_in);
  const bool window_shut = !window || no_access_update;
  bool held = false;
  auto settle_events = [&](std::vector<Event>& list, bool carried, const char* name) {
    if (carried) {
      IW_CHECK(chk_, !list.empty(), "request carries %s with no %s event raised", name, name);
      list.clear();
      return;
    }
    for (Event& e : list) {
      if (!e.mandatory) continue;
      if (rose || (def_free && window_shut)) {
        chk_.fail("%s event of TCK fall %" PRIu64 " not sent on the free channel at fall %" PRIu64
                  " (window %d, %s)",
                  name, e.fall, tck_falls_, window, rose ? "left off a request" : "no request");
        e.mandatory = false;  // one report per event
      } else if (def_free && !window_shut) {
        held = true;
      }
    }
  };

  if (rose) {
    if (cur_valid_ && !cur_.done())
      chk_.fail("new request launched before the previous one was performed");
    IW_CHECK(chk_, p_access || p_len || p_ovr, "request with no access and no event");
    if (!p_access) {
      ++n_event_only_checked_;
      IW_CHECK(chk_, window_shut,
               "event-only request (len=%d ovr=%d) launched while the access window is open "
               "(TAP in %s, launch=%d overrun=%d len_err=%d, payload %011" PRIx64 ")",
               p_len, p_ovr, kTapStateName[state_], launch, ovr_in, len_in, pay);
    } else if (p_len || p_ovr) {
      ++n_events_on_access_;
    }
    settle_events(pend_len_, p_len, "LEN");
    settle_events(pend_ovr_, p_ovr, "OVERRUN");
    cur_ = Request{};
    cur_.access = p_access;
    cur_.len = p_len;
    cur_.ovr = p_ovr;
    cur_.record = pay & kRecMask;
    cur_.launch_ps = sched_.now();
    cur_.launch_sys_edge = sys_edges_;
    cur_valid_ = true;
    deadline_reported_ = false;
    if (!p_access) ++n_event_only_;
    have_payload_ = true;
    last_payload_ = pay;
    last_launch_fall_ = tck_falls_;
    // TRST_n at a random point of this handshake.
    maybe_schedule_trst(sched_.now(), 12 * sys_period_, p_trst_ * 0.3);
    // Reset at a random point of this handshake.
    if (top_->rst_ni && !draining_ && reset_release_ps_ == kNever && rng_.chance(p_reset_hit_))
      next_reset_ps_ = sched_.now() + rng_.range(0, 12 * sys_period_);
  } else {
    settle_events(pend_len_, false, "LEN");
    settle_events(pend_ovr_, false, "OVERRUN");
  }
  if (held) ++n_held_by_window_;
  if (is_update) {
    // The next capture must show READY=1 after one idle TCK when this scan's own
    // request went out here and nothing else follows it.
    prev_update_fall_ = tck_falls_;
    rti1_candidate_ = rose && launch && !shadow;
    // A real scan that captured READY=1 is executed: the window kept the channel free.
    if (kind_ == kScanAccess && scan_ready1_ && !shadow) {
      ++n_ready1_scans_;
      if (!taken) {
        ++n_ready1_dropped_;
        chk_.fail("scan %010" PRIx64 " captured READY=1 but its Update-DR was dropped (req "
                  "%d, ack seen %d)",
                  target_, req_before, (int)(ack_hist_ & 1));
      }
    }
    scan_ready1_ = false;
  }
  if (draining_) ++drain_falls_;
}

void Bench::sys_rise() {
  ++sys_edges_;
  if (top_->rst_ni) ++sys_edges_since_release_;
  const bool in_reset = !top_->sys_rst_no;
  win_hist_ = (win_hist_ << 1) | (in_reset ? 0 : (top_->tr_window_i & 1));
  req_hist_ = (req_hist_ << 1) | (in_reset ? 0 : (top_->jc_req_o & 1));
  const bool acc = top_->js_acc_valid_o;
  const bool len = top_->js_len_err_o;
  const bool ovr = top_->js_overrun_o;
  const bool write = top_->js_acc_write_o;
  const uint32_t addr = top_->js_acc_addr_o;
  const uint32_t wdata = top_->js_acc_wdata_o;
  const bool ack_before = top_->jc_ack_o;
  bool completed_here = false;
  if (len) ++n_len_pulses_;
  if (ovr) ++n_ovr_pulses_;

  // The whole payload is static from the change of req until the system side has served
  // it: the TCK half is busy until it sees the ack, so the record and the event bits are
  // frozen.
  if (cur_valid_ && !cur_.done() && have_payload_)
    IW_CHECK(chk_, (uint64_t)top_->jc_payload_o == last_payload_,
             "payload not static while a request is outstanding: %011" PRIx64
             ", launched %011" PRIx64,
             (uint64_t)top_->jc_payload_o, last_payload_);

  // Before the first release, the system half's reset comes from the synchronizer's
  // random initial state and may not have fallen in simulation: the units see it only
  // at their first clock edge, so nothing is sampled until then.
  const bool initial_reset = !released_once_;
  if ((acc || len || ovr) && !initial_reset) {
    const bool outstanding = cur_valid_ && !cur_.done();
    if (!outstanding) {
      chk_.fail("system side shows acc=%d len=%d ovr=%d with no request outstanding (a repeat "
                "or a spurious access: w=%d a=%02x d=%08x)",
                acc, len, ovr, write, addr, wdata);
    } else {
      if (cur_.first_pulse_edge == 0) cur_.first_pulse_edge = sys_edges_;
      else chk_.fail("a request's access and event pulses are not on one system edge");
      IW_CHECK(chk_, acc == cur_.access && len == cur_.len && ovr == cur_.ovr,
               "request acc=%d len=%d ovr=%d shown as acc=%d len=%d ovr=%d", cur_.access, cur_.len,
               cur_.ovr, acc, len, ovr);
      if (acc && cur_.access && !cur_.seen_acc) {
        const bool exp_write = (cur_.record >> kRecWriteBit) & 1;
        const uint32_t exp_addr = (cur_.record >> kRecAddrLsb) & 31;
        const uint32_t exp_data = static_cast<uint32_t>(cur_.record);
        IW_CHECK(chk_,
                 write == exp_write && addr == exp_addr && (!write || wdata == exp_data),
                 "access w=%d a=%02x d=%08x, record %010" PRIx64, write, addr, wdata,
                 cur_.record);
        ++exec_count_[cur_.record];
        // The TAP's shift register may already hold the next scan's bits: a payload
        // that is not held while the channel is busy would show them, mixed with this one's.
        if (((uint64_t)top_->tr_record_i & kRecMask) != cur_.record) ++n_record_moving_;
        const uint64_t landing = sys_edges_ - cur_.launch_sys_edge;
        if (cur_.launch_sys_edge >= sys_release_edge_ + 2) {
          if (landing > landing_worst_) landing_worst_ = landing;
          IW_CHECK(chk_, landing >= 3 && landing <= 4,
                   "JTAG access landed at system edge %" PRIu64 " after the Update-DR fall",
                   landing);
        }
        // The register file model: reads answer the addressed word, writes land here.
        const uint32_t rdata = mem_[addr & 31];
        IW_CHECK(chk_, top_->dr_rdata_i == rdata, "testbench read data not applied");
        rsp_model_ = ((uint64_t)(addr & 31) << 32) | (write ? 0 : rdata);
        if (write) mem_[addr & 31] = wdata;
        else ++n_reads_;
        ++n_access_;
      }
      if (!sched_.running(tck_)) ++n_done_tck_stopped_;
      cur_.seen_acc |= acc;
      cur_.seen_len |= len;
      cur_.seen_ovr |= ovr;
      completed_here = true;
    }
  }

  top_->clk_i = 1;
  settle();

  if (!top_->sys_rst_no) {
    IW_CHECK(chk_, !top_->js_acc_valid_o && !top_->js_len_err_o && !top_->js_overrun_o &&
                       (initial_reset || (bool)top_->jc_ack_o == ack_before),
             "system half active in reset");
    return;
  }
  // One service per change of req: ack changes on the service edge only, to req's level
  // (req cannot change again before the TCK half has seen this ack).
  const bool ack = top_->jc_ack_o;
  if (completed_here) {
    ++n_services_;
    IW_CHECK(chk_, ack != ack_before, "ack did not change on the service edge");
    IW_CHECK(chk_, ack == (bool)top_->jc_req_o, "ack %d differs from req %d after the service",
             ack, top_->jc_req_o);
  }
  if (ack != ack_before) {
    ++n_ack_checked_;
    IW_CHECK(chk_, completed_here, "ack changed without a service edge (a second service of "
             "one change of req, or a request served with nothing to show)");
  }
  IW_CHECK(chk_, (uint64_t)top_->js_rsp_o == rsp_model_,
           "js_rsp=%010" PRIx64 ", expected %010" PRIx64 " (written only on access edges)",
           (uint64_t)top_->js_rsp_o, rsp_model_);
  // Every request reaches the system side within the budget, TCK running or not.
  if (cur_valid_ && !cur_.done() && !deadline_reported_) {
    const uint64_t from = std::max(cur_.launch_sys_edge, sys_release_edge_ + 2);
    if (sys_edges_ > from + 4) {
      chk_.fail("request (acc=%d len=%d ovr=%d) not performed %" PRIu64
                " system edges after its launch",
                cur_.access, cur_.len, cur_.ovr, sys_edges_ - cur_.launch_sys_edge);
      deadline_reported_ = true;
    }
  }
  // JTAG access window: synchronized tr_window OR a request not yet acked.
  const bool active = top_->js_active_o;
  ++n_window_checks_;
  if ((win_hist_ & 0xF) == 0xF) IW_CHECK(chk_, active, "js_active_o=0 inside the TAP window");
  if (top_->js_acc_valid_o) IW_CHECK(chk_, active, "js_active_o=0 with an access pending");
  // No request pending: req steady over the synchronizer's samples and equal to ack.
  const bool req_steady = (req_hist_ & 0xF) == 0 || (req_hist_ & 0xF) == 0xF;
  if ((win_hist_ & 0xF) == 0 && req_steady && (req_hist_ & 1) == ack)
    IW_CHECK(chk_, !active, "js_active_o=1 with no window and no pending request");
}

// Timed actions: reset at random points and TCK restarts.
void Bench::tick() {
  const uint64_t now = sched_.now();
  if (trst_at_ps_ <= now) {
    trst_at_ps_ = kNever;
    apply_trst();
  }
  if (trst_low_ && trst_release_ps_ <= now) {
    trst_low_ = false;
    trst_release_ps_ = kNever;
  }
  if (tck_restart_ps_ <= now && !sched_.running(tck_)) {
    sched_.start(tck_, tck_period_ / 2);
    tck_restart_ps_ = kNever;
  }
  if (reset_release_ps_ <= now) {
    top_->rst_ni = 1;
    settle();
    reset_release_ps_ = kNever;
    released_once_ = true;
    tck_rises_since_release_ = 0;
    sys_edges_since_release_ = 0;
    sys_release_edge_ = sys_edges_;
    // The TCK half stays in reset until two rising TCK edges have passed.
    IW_CHECK(chk_, !top_->jc_ready_o, "jc_ready_o=1 at the release of rst_ni");
  }
  if (next_reset_ps_ <= now && !draining_) {
    if (cur_valid_ && !cur_.done()) {
      ++n_reset_mid_;
      ++n_dropped_;
    }
    cur_valid_ = false;
    pend_len_.clear();
    pend_ovr_.clear();
    run_state_ = kRunNone;
    rti1_candidate_ = false;
    scan_ready1_ = false;
    ack_hist_ = 0;
    top_->rst_ni = 0;
    settle();
    rsp_model_ = 0;
    ++n_resets_;
    IW_CHECK(chk_, top_->jc_req_o == top_->jc_ack_o && !top_->js_acc_valid_o,
             "reset did not leave both channel halves free (req %d, ack %d)", top_->jc_req_o,
             top_->jc_ack_o);
    IW_CHECK(chk_, !top_->jc_ready_o, "jc_ready_o=1 with rst_ni low");
    reset_release_ps_ = now + rng_.range(3000, 600000);
    next_reset_ps_ = reset_every_ps_ ? reset_release_ps_ +
                                           rng_.range(reset_every_ps_ / 4, reset_every_ps_ * 2)
                                     : kNever;
  }
}

int Bench::run() {
  const uint64_t sys_jitter = args_.num("sys_jitter", 0);
  const uint64_t tck_jitter = args_.num("tck_jitter", 0);
  clk_ = sched_.add_clock(sys_period_, rng_.range(1, sys_period_ - 1), sys_jitter);
  tck_ = sched_.add_clock(tck_period_, rng_.range(1, tck_period_ - 1), tck_jitter);
  tick_ = sched_.add_clock(997, rng_.range(1, 996));

  top_->clk_i = 0;
  top_->tck_i = 0;
  top_->rst_ni = 1;
  top_->tr_record_i = 0;
  top_->tr_launch_i = 0;
  top_->tr_overrun_i = 0;
  top_->tr_len_err_i = 0;
  top_->tr_window_i = 0;
  settle();
  // The reset's falling edge, so that the asynchronous resets act.
  top_->rst_ni = 0;
  settle();
  reset_release_ps_ = rng_.range(40000, 200000) + 4 * sys_period_;
  if (reset_every_ps_) next_reset_ps_ = reset_release_ps_ + rng_.range(0, reset_every_ps_);
  target_ = new_target();
  plan_scan();

  iw::Scheduler::Edge edge;
  while (sched_.next(edge)) {
    chk_.set_time(sched_.now());
    if (edge.clock == clk_) {
      if (edge.rising) {
        if (!watchdog_.tick()) break;
        sys_rise();
      } else {
        top_->clk_i = 0;
        settle();
      }
    } else if (edge.clock == tck_) {
      if (edge.rising) tck_rise();
      else tck_fall();
    } else if (edge.rising) {
      tick();
    }
    if (!draining_ && n_access_ >= accesses_target_) {
      draining_ = true;
      drain_falls_ = 0;
      tck_restart_ps_ = std::min(tck_restart_ps_, sched_.now());
    }
    if (draining_ && drain_falls_ > 200) break;
  }
  return finish();
}

int Bench::finish() {
  for (const Event& e : pend_len_)
    if (e.mandatory) chk_.fail("LEN event of TCK fall %" PRIu64 " never sent", e.fall);
  for (const Event& e : pend_ovr_)
    if (e.mandatory) chk_.fail("OVERRUN event of TCK fall %" PRIu64 " never sent", e.fall);
  if (cur_valid_ && !cur_.done())
    chk_.fail("last request (acc=%d len=%d ovr=%d) never performed", cur_.access, cur_.len,
              cur_.ovr);
  // The access the debugger was still repeating counts towards the worst.
  if (scans_this_target_ > scans_per_target_worst_) scans_per_target_worst_ = scans_this_target_;
  // Every access the debugger finished was executed exactly once, and nothing else was.
  uint64_t n_once_checked = 0;
  if (track_once_) {
    std::map<uint64_t, int> issued_count;
    for (uint64_t rec : issued_) ++issued_count[rec];
    for (const auto& [rec, times] : issued_count) {
      const auto it = exec_count_.find(rec);
      const int executed = it == exec_count_.end() ? 0 : it->second;
      ++n_once_checked;
      IW_CHECK(chk_, executed == times,
               "access %010" PRIx64 " finished by the debugger %d times, executed %d times", rec,
               times, executed);
    }
    for (const auto& [rec, times] : exec_count_)
      IW_CHECK(chk_, issued_count.count(rec), "access %010" PRIx64 " executed %d times, never "
               "finished by the debugger", rec, times);
  }
  std::printf("INFO jchan: %" PRIu64 " accesses (%" PRIu64 " reads), %" PRIu64
              " READY=0 captures, %" PRIu64 " launches found in flight, LEN events %" PRIu64
              " -> pulses %" PRIu64 ", OVERRUN events %" PRIu64 " -> pulses %" PRIu64 ", %" PRIu64
              " event-only requests, %" PRIu64 " TCK stops (%" PRIu64
              " requests done with TCK stopped), %" PRIu64 " resets (%" PRIu64
              " with a request outstanding), %" PRIu64 " READY-after-one-idle checks, %" PRIu64
              " response captures checked\n",
              n_access_, n_reads_, n_ready0_, n_launch_in_flight_, n_len_events_, n_len_pulses_,
              n_ovr_events_, n_ovr_pulses_, n_event_only_, n_tck_stops_, n_done_tck_stopped_,
              n_resets_, n_reset_mid_, n_rti1_checked_, n_rsp_checked_);
  std::printf("INFO jchan: %" PRIu64 " accesses while the TAP's record differed from the launched "
              "one (payload held), %" PRIu64 " TRST_n assertions: %" PRIu64
              " before a launch's falling edge (launch lost, scan repeated), %" PRIu64
              " mid-shift, %" PRIu64 " with a request outstanding\n",
              n_record_moving_, n_trst_, n_trst_cancel_launch_, n_trst_mid_shift_,
              n_trst_in_flight_);
  std::printf("INFO jchan: overrun rule: %" PRIu64 " dropped Update-DRs, %" PRIu64
              " later in a run (no event); window: %" PRIu64
              " falls holding events with the channel free, %" PRIu64
              " event-only requests checked outside it, %" PRIu64
              " accesses carrying events; %" PRIu64
              " record reloads on the free channel after a request; %" PRIu64
              " READY checks in reset\n",
              n_drops_, n_later_drops_, n_held_by_window_, n_event_only_checked_,
              n_events_on_access_, n_record_reload_ack_, n_ready_reset_checked_);
  std::printf("INFO jchan: toggle rules: record loaded on %" PRIu64 " free and frozen on %" PRIu64
              " busy rising edges; event bits checked on %" PRIu64 " free and %" PRIu64
              " busy falling edges; %" PRIu64 " services, %" PRIu64 " ack changes; %" PRIu64
              " rogue launches taken over a record not reloaded\n",
              n_record_loaded_checked_, n_record_frozen_checked_, n_event_bits_free_checked_,
              n_event_bits_frozen_checked_, n_services_, n_ack_checked_, n_rogue_stale_record_);
  std::printf("INFO jchan: %" PRIu64 " READY=1 scans, %" PRIu64 " of them dropped; %" PRIu64
              " accesses finished, at most %" PRIu64 " scans for one; %" PRIu64
              " checked executed exactly once%s\n",
              n_ready1_scans_, n_ready1_dropped_, n_targets_done_, scans_per_target_worst_,
              n_once_checked, track_once_ ? "" : " (not tracked: resets, TRST_n or short scans)");
  std::printf("INFO jchan: clock ratio %.2f (system %" PRIu64 " ps, TCK %" PRIu64 " ps), %" PRIu64
              " accesses\n",
              (double)tck_period_ / (double)sys_period_, sys_period_, tck_period_, n_access_);
  std::printf("MEASURE jtag_landing_worst=%" PRIu64 "\n", landing_worst_);
  std::printf("MEASURE jtag_ready0_per_access=%.2f\n",
              n_access_ ? (double)n_ready0_ / (double)n_access_ : 0.0);
  std::printf("MEASURE jtag_ready1_dropped=%" PRIu64 "\n", n_ready1_dropped_);
  if (rti_fixed_ > 0) std::printf("MEASURE jtag_scans_per_access_worst=%" PRIu64 "\n",
                                  scans_per_target_worst_);
  // The run must have reached what it was set up for.
  IW_CHECK(chk_, n_access_ >= accesses_target_, "only %" PRIu64 " accesses performed", n_access_);
  IW_CHECK(chk_, landing_worst_ > 0, "no landing measured");
  IW_CHECK(chk_, n_ready1_scans_ > 0, "no READY=1 scan checked");
  IW_CHECK(chk_, n_ready1_dropped_ == 0, "%" PRIu64 " READY=1 scans dropped", n_ready1_dropped_);
  IW_CHECK(chk_, n_record_loaded_checked_ > 0 && n_record_frozen_checked_ > 0,
           "record rule not checked on both a free and a busy rising edge");
  IW_CHECK(chk_, n_event_bits_free_checked_ > 0 && n_event_bits_frozen_checked_ > 0,
           "event-bit rule not checked on both a free and a busy falling edge");
  IW_CHECK(chk_, n_services_ > 0 && n_ack_checked_ == n_services_,
           "%" PRIu64 " services, %" PRIu64 " ack changes", n_services_, n_ack_checked_);
  if (track_once_) IW_CHECK(chk_, n_once_checked > 0, "no access checked for exactly once");
  if (p_len_ > 0) IW_CHECK(chk_, n_len_pulses_ > 0, "no LEN event reached the system side");
  // With the two-phase channel a request at the system clock 3 times TCK is over before
  // the shortest scan after it reaches Update-DR, so those runs set +expect_in_flight=0.
  if ((p_rogue_ > 0 || p_short_ > 0) && args_.num("expect_in_flight", 1) != 0)
    IW_CHECK(chk_, n_launch_in_flight_ > 0, "no launch found the channel in flight");
  if (p_tck_stop_ > 0)
    IW_CHECK(chk_, n_done_tck_stopped_ > 0, "no request completed with TCK stopped");
  if (reset_every_ps_ > 0 || p_reset_hit_ > 0) {
    IW_CHECK(chk_, n_reset_mid_ > 0, "no reset hit a request in flight");
    IW_CHECK(chk_, n_ready_reset_checked_ > 0, "READY not checked in reset");
  }
  if (check_rti1_ready_) IW_CHECK(chk_, n_rti1_checked_ > 0, "READY after one idle TCK not checked");
  if (args_.has("expect_ready0")) IW_CHECK(chk_, n_ready0_ > 0, "no READY=0 capture");
  if (args_.has("expect_record_moving"))
    IW_CHECK(chk_, n_record_moving_ > 0, "no access while the TAP's record had moved on");
  if (args_.has("expect_later_drop"))
    IW_CHECK(chk_, n_later_drops_ > 0, "no second drop in a run of dropped scans");
  if (args_.has("expect_window_hold"))
    IW_CHECK(chk_, n_held_by_window_ > 0, "no event held by the access window");
  if (p_trst_ > 0) {
    IW_CHECK(chk_, n_trst_cancel_launch_ > 0, "no TRST_n between a launch's rising and falling edge");
    IW_CHECK(chk_, n_trst_mid_shift_ > 0, "no TRST_n mid-shift");
    IW_CHECK(chk_, n_trst_in_flight_ > 0, "no TRST_n with a request outstanding");
  }
  top_->final();
  IW_CHECK(chk_, context_->errorCount() == 0, "%d assertion failures in the bound checkers",
           context_->errorCount());
  return chk_.finish();
}

// Directed case for the event bits (+directed): a 38-bit access is launched, executed
// and acked; the next falling edge with the channel free and no launch must leave ACCESS
// (payload bit 38) at 0, that edge's decode, with LEN and OVERRUN 0. Then a 37-bit scan:
// its Update-DR falling edge, with the channel free, sends an event-only request with
// ACCESS = 0 and LEN = 1, which the system side shows as a length event and no access;
// after it, a free falling edge with nothing to send leaves all three bits 0.
class Directed {
 public:
  Directed(int argc, char** argv)
      : args_(argc, argv), rng_(args_.num("seed", 1)), chk_("jchan_directed"), sched_(rng_) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->errorLimit(50);
    top_ = std::make_unique<Vtb_jchan>(context_.get(), "top");
    sys_period_ = args_.num("sys_period", 2000);
    tck_period_ = args_.num("tck_period", 20000);
  }
  int run();

 private:
  struct Pulse {
    uint64_t edge;
    bool acc, write, len, ovr;
    uint32_t addr, wdata;
  };
  void settle() {
    top_->eval();
    top_->dr_rdata_i = 0x5EED0000u | (top_->js_acc_addr_o & 31);
    top_->eval();
  }
  // Runs the clocks until the next TCK edge of this kind has been applied.
  void to_tck(bool rising) {
    iw::Scheduler::Edge edge;
    while (sched_.next(edge)) {
      chk_.set_time(sched_.now());
      if (edge.clock == clk_) {
        if (edge.rising) {
          ++sys_edges_;
          // Before the first release the units' flops hold their random initial state
          // until a clock edge resets them: nothing is sampled there.
          if (released_ && top_->sys_rst_no &&
              (top_->js_acc_valid_o || top_->js_len_err_o || top_->js_overrun_o))
            pulses_.push_back({sys_edges_, (bool)top_->js_acc_valid_o, (bool)top_->js_acc_write_o,
                               (bool)top_->js_len_err_o, (bool)top_->js_overrun_o,
                               (uint32_t)top_->js_acc_addr_o, (uint32_t)top_->js_acc_wdata_o});
        }
        top_->clk_i = edge.rising;
        settle();
      } else if (edge.clock == tck_) {
        top_->tck_i = edge.rising;
        settle();
        if (edge.rising == rising) return;
      }
    }
  }
  void tck_cycles(int n) {
    for (int i = 0; i < n; ++i) {
      to_tck(true);
      to_tck(false);
    }
  }
  uint64_t payload() const { return top_->jc_payload_o; }
  int bit(int n) const { return (int)((payload() >> n) & 1); }
  // One scan's Update-DR falling edge: the decode raised just after the rising edge that
  // enters Update-DR, the window open until the rising edge that leaves it.
  void update_fall(bool launch, bool len_err) {
    top_->tr_launch_i = launch;
    top_->tr_len_err_i = len_err;
    settle();
    to_tck(false);
  }
  void leave_update() {
    to_tck(true);
    top_->tr_launch_i = 0;
    top_->tr_len_err_i = 0;
    top_->tr_window_i = 0;
    settle();
  }
  // TCK cycles until the system side has shown `want` pulses in all and the TCK half
  // reads READY=1 after a rising edge; false after max_cycles.
  bool until_served(size_t want, int max_cycles) {
    for (int i = 0; i < max_cycles; ++i) {
      to_tck(false);
      to_tck(true);
      if (pulses_.size() >= want && top_->jc_ready_o) return true;
    }
    return false;
  }
  // A falling edge with the channel free, no launch, no event and the window closed: the
  // event bits take that edge's decodes, all 0, and req stays.
  void quiet_fall(const char* after) {
    IW_CHECK(chk_, top_->jc_ready_o, "%s: channel not free before the quiet falling edge", after);
    const bool req_before = top_->jc_req_o;
    to_tck(false);
    ++quiet_falls_;
    IW_CHECK(chk_, bit(kPayAccessBit) == 0,
             "%s: payload ACCESS=1 after a falling edge with the channel free and no launch "
             "(payload %011" PRIx64 "): the bit holds an earlier edge's decode",
             after, payload());
    IW_CHECK(chk_, bit(kPayLenBit) == 0 && bit(kPayOverrunBit) == 0,
             "%s: payload LEN=%d OVERRUN=%d after a free falling edge with no event", after,
             bit(kPayLenBit), bit(kPayOverrunBit));
    IW_CHECK(chk_, top_->jc_req_o == req_before, "%s: req changed with nothing to send", after);
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Scheduler sched_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_jchan> top_;
  int clk_ = -1, tck_ = -1;
  uint64_t sys_period_, tck_period_;
  uint64_t sys_edges_ = 0;
  std::vector<Pulse> pulses_;
  int quiet_falls_ = 0;
  bool released_ = false;
};

int Directed::run() {
  clk_ = sched_.add_clock(sys_period_, rng_.range(1, sys_period_ - 1));
  tck_ = sched_.add_clock(tck_period_, rng_.range(1, tck_period_ - 1));
  // Enough TCK cycles for one handshake: 4 system edges and the ack synchronizer.
  const int handshake_tck = (int)(6 * sys_period_ / tck_period_) + 8;
  top_->clk_i = 0;
  top_->tck_i = 0;
  top_->rst_ni = 1;
  top_->tr_record_i = 0;
  top_->tr_launch_i = 0;
  top_->tr_overrun_i = 0;
  top_->tr_len_err_i = 0;
  top_->tr_window_i = 0;
  settle();
  top_->rst_ni = 0;
  settle();
  tck_cycles(handshake_tck);
  top_->rst_ni = 1;
  released_ = true;
  settle();
  tck_cycles(handshake_tck);
  IW_CHECK(chk_, top_->sys_rst_no && top_->jc_ready_o, "channel not out of reset and free");
  const size_t pulses_at_start = pulses_.size();
  IW_CHECK(chk_, pulses_at_start == 0, "system side pulses before any request");

  // 1. A 38-bit write scan that captured READY=1: window open from Capture-DR, the record
  // shifted in, launched at its Update-DR falling edge.
  const uint64_t rec = (uint64_t{1} << kRecWriteBit) | (uint64_t{0x09} << kRecAddrLsb) |
                       (rng_.bits(32) | 1u);
  to_tck(true);
  top_->tr_window_i = 1;
  settle();
  to_tck(true);
  top_->tr_record_i = rec;
  settle();
  to_tck(true);  // the edge that enters Update-DR: the record is loaded here
  IW_CHECK(chk_, (payload() & kRecMask) == rec,
           "record %010" PRIx64 " not loaded (payload %011" PRIx64 ")", rec, payload());
  const bool req0 = top_->jc_req_o;
  update_fall(true, false);
  IW_CHECK(chk_, top_->jc_req_o != req0, "the launch did not change req");
  IW_CHECK(chk_, bit(kPayAccessBit) == 1 && bit(kPayLenBit) == 0 && bit(kPayOverrunBit) == 0,
           "launched payload %011" PRIx64 ": expected ACCESS=1, LEN=0, OVERRUN=0", payload());
  IW_CHECK(chk_, !top_->jc_ready_o, "READY=1 right after a launch");
  leave_update();
  const bool served_a = until_served(1, handshake_tck);
  IW_CHECK(chk_, served_a, "the access was not served and acked within %d TCK cycles",
           handshake_tck);
  if (served_a) {
    const Pulse& p = pulses_[0];
    IW_CHECK(chk_, pulses_.size() == 1 && p.acc && p.write && !p.len && !p.ovr && p.addr == 0x09 &&
                       p.wdata == (uint32_t)rec,
             "system side showed acc=%d w=%d len=%d ovr=%d a=%02x d=%08x for record %010" PRIx64,
             p.acc, p.write, p.len, p.ovr, p.addr, p.wdata, rec);
    IW_CHECK(chk_, top_->jc_ack_o == top_->jc_req_o, "ack %d not equal to req %d after the service",
             top_->jc_ack_o, top_->jc_req_o);
  }
  // 2. The falling edge after the ack is seen: free, no launch.
  quiet_fall("after the access");
  quiet_fall("one TCK later");

  // 3. A 37-bit debug-chain scan: a length event at its Update-DR, with the channel free.
  to_tck(true);
  top_->tr_window_i = 1;
  settle();
  to_tck(true);
  top_->tr_record_i = rec >> 1;
  settle();
  to_tck(true);
  const bool req1 = top_->jc_req_o;
  update_fall(false, true);
  IW_CHECK(chk_, top_->jc_req_o != req1,
           "no event-only request at the Update-DR falling edge of a 37-bit scan on a free "
           "channel");
  IW_CHECK(chk_, bit(kPayAccessBit) == 0 && bit(kPayLenBit) == 1 && bit(kPayOverrunBit) == 0,
           "event-only request of a 37-bit scan: payload %011" PRIx64
           " has ACCESS=%d LEN=%d OVERRUN=%d, expected 0, 1, 0",
           payload(), bit(kPayAccessBit), bit(kPayLenBit), bit(kPayOverrunBit));
  leave_update();
  const bool served_b = until_served(2, handshake_tck);
  IW_CHECK(chk_, served_b, "the length event was not served and acked within %d TCK cycles",
           handshake_tck);
  if (served_b) {
    const Pulse& p = pulses_[1];
    IW_CHECK(chk_, pulses_.size() == 2 && !p.acc && p.len && !p.ovr,
             "event-only request shown as acc=%d len=%d ovr=%d", p.acc, p.len, p.ovr);
    IW_CHECK(chk_, top_->jc_ack_o == top_->jc_req_o, "ack %d not equal to req %d after the service",
             top_->jc_ack_o, top_->jc_req_o);
  }
  quiet_fall("after the event-only request");
  tck_cycles(handshake_tck);
  IW_CHECK(chk_, pulses_.size() == 2, "%zu system side pulses for two requests", pulses_.size());
  std::printf("INFO jchan_directed: system clock %" PRIu64 " ps, TCK %" PRIu64
              " ps, %d quiet falling edges checked, %zu system side pulses\n",
              sys_period_, tck_period_, quiet_falls_, pulses_.size());
  top_->final();
  IW_CHECK(chk_, context_->errorCount() == 0, "%d assertion failures in the bound checkers",
           context_->errorCount());
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  if (iw::Args(argc, argv).has("directed")) {
    Directed directed(argc, argv);
    return directed.run();
  }
  Bench bench(argc, argv);
  return bench.run();
}
