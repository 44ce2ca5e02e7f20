// Top-level harness for imp_watch: clocks on the picosecond scheduler, JTAG and SPI
// masters, a sequencer bus and a mailbox chip, and a scoreboard that steps the C++
// reference model on every clk_i rising edge. The model is aligned on the arbitrated
// access seen at the register file's port; every access must carry the record that a
// host sent, once, within the specification's 4-clock budget; outputs, JTAG captures and
// SPI responses are compared against the model and the specification's layouts. SPI
// frames are refused or executed by the JTAG access-window rule, and a system reset
// drops what is in flight, as the specification's crossing and reset rules say. A
// debug-chain scan that captured READY=1 is executed whenever the channel's TCK half is
// out of reset at its Update-DR, at any clock ratio (two-phase request channel).
// trig_o and aux_addr_o are compared on every clock; the auxiliary port's strobes are
// compared with the decode of the access before each edge, and a stand-in companion
// (iw::AuxCompanion, the same as the model's) answers on aux_rdata_i from its flops and
// pops on the access edge. A bench whose top wires a companion of its own to the port
// (no aux_rdata_i pin) defines IWTOP_AUX_INTERNAL before including this file.
#pragma once

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "iw_jtag_driver.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "iw_spi_driver.h"

namespace iwtop {

// Rated clocks and figures of the specification.
constexpr uint64_t kClkPs = 2000, kTckPs = 20000, kSclkPs = 40000;
constexpr uint64_t kCshMinPs = 6 * kClkPs;  // t_CSH(min), 6 system clocks
constexpr uint32_t kIdcode = 0x2A3B4C5Du;
constexpr int kLandingBudget = 4;  // a write reaches the comparators within 4 clocks
// An event pulse (length, overrun, frame, busy) rides the same crossings as an access;
// the specification gives it no figure of its own, so the harness allows 8 clocks.
constexpr int kEventWindow = 8;
// Falling TCK edges within which a JTAG event held for a busy channel must leave.
constexpr int kEventTckFalls = 6;

constexpr int kSpiBusyBit = 39, kSpiErrorBit = 38, kSpiDoneBit = 37;

inline uint64_t record(bool write, uint32_t addr, uint32_t data) {
  return (uint64_t(write) << 37) | (uint64_t(addr & 31) << 32) | uint64_t(data);
}
inline std::vector<bool> lsb_bits(uint64_t value, int n) {
  std::vector<bool> bits;
  for (int i = 0; i < n; ++i) bits.push_back(i < 64 && ((value >> i) & 1));
  return bits;
}
inline uint64_t lsb_value(const std::vector<bool>& bits, size_t first = 0, size_t n = 64) {
  uint64_t v = 0;
  for (size_t i = 0; i < n && first + i < bits.size(); ++i) v |= uint64_t(bits[first + i]) << i;
  return v;
}

enum EventKind { kEvJtagLen, kEvJtagOverrun, kEvSpiFrame, kEvSpiBusy, kEvKinds };
inline const char* event_name(int k) {
  static const char* names[] = {"JTAG_LEN", "JTAG_OVERRUN", "SPI_FRAME", "SPI_BUSY"};
  return names[k];
}

// SPI frame tags.
constexpr uint64_t kTagExpectBusy = 1;  // the frame overlaps a JTAG access window

// How an SPI frame's CS_n-low period lies against the JTAG access windows: clear of
// every window, overlapping one, or too close to a window's edge for the synchronizers
// to decide (either outcome is then accepted).
enum WindowOverlap { kClear, kMaybe, kOverlap };

class Harness {
 public:
  // With scan_power_up the pins start with test_mode_i = 1, rst_ni and TRST_n high, every
  // flop at its random initial value and no clock edge yet: the test pulses rst_ni itself
  // (scan_pulse), then calls scan_power_up_tap.
  Harness(int argc, char** argv, const std::string& name, bool scan_power_up = false)
      : ctx_(new VerilatedContext),
        args(argc, argv),
        rng(args.num("seed", 1)),
        chk(name),
        sched(rng),
        timers(sched),
        clk_id(sched.add_clock(args.num("clk_ps", kClkPs), rng.range(0, kClkPs - 1),
                               jitter(args.num("clk_ps", kClkPs)))),
        jtag(sched, timers, chk, args.num("tck_ps", kTckPs), jitter(args.num("tck_ps", kTckPs))),
        spi(sched, timers, args.num("sclk_ps", kSclkPs), jitter(args.num("sclk_ps", kSclkPs))),
        model(iw::ModelConfig{}),
        wd(chk, args.num("max_cycles", 2000000)) {
    ctx_->commandArgs(argc, argv);
    top_ = new Vtb_top(ctx_.get());
    trace_ = args.has("trace");
    rated_ = args.num("clk_ps", kClkPs) == kClkPs && args.num("tck_ps", kTckPs) == kTckPs &&
             args.num("sclk_ps", kSclkPs) == kSclkPs;
    clk_jitter_ps_ = jitter(args.num("clk_ps", kClkPs));
    jtag.set_start_phase(rng.range(0, kClkPs - 1));
    spi.set_start_phase(rng.range(1, kClkPs - 1));
    jtag.on_capture_dr = [this](int reg, bool idle) { on_capture(reg, idle); };
    jtag.on_update = [this](const iw::JtagDriver::UpdateEvent& ev) { on_update(ev); };
    jtag.on_trst = [this]() { close_window(); };
    spi.on_cs_fall = [this](const iw::SpiDriver::Frame& f) { on_cs_fall(f); };
    spi.on_cs_rise = [this](const iw::SpiDriver::Frame& f) { on_cs_rise(f); };
    if (scan_power_up)
      power_up_scan();
    else
      power_up();
  }
  ~Harness() {
    top_->final();
    delete top_;
  }

  Vtb_top* dut() { return top_; }
  uint64_t cycle() const { return cyc_; }
  bool in_reset() const { return !rst_n_ || release_edges_ < 2; }

  // ---- Running ---------------------------------------------------------------------
  // Advances until cond() holds; fails and returns false on time-out or watchdog.
  bool run_until(const std::function<bool()>& cond, uint64_t max_cycles, const char* what) {
    uint64_t start = cyc_;
    while (!cond()) {
      if (wd.expired() || stopped_) return false;
      if (cyc_ - start > max_cycles) {
        chk.fail("timed out after %llu cycles waiting for %s", (unsigned long long)max_cycles, what);
        stopped_ = true;
        return false;
      }
      step();
    }
    return true;
  }
  void run_cycles(uint64_t n) {
    uint64_t end = cyc_ + n;
    run_until([&] { return cyc_ >= end; }, n + 1, "cycles");
  }
  void wait_jtag() {
    run_until([&] { return jtag.idle(); }, 200000, "the JTAG driver");
    run_cycles(kEventWindow + 2);
  }
  void wait_spi() {
    run_until([&] { return spi.idle(); }, 400000, "the SPI driver");
    run_cycles(kEventWindow + 2);
  }
  bool ok() const { return !stopped_ && !wd.expired() && chk.errors() == 0; }
  bool alive() const { return !stopped_ && !wd.expired(); }

  // ---- JTAG host -------------------------------------------------------------------
  // Test-Logic-Reset by TMS, then SCAN_N, select the debug chain, INTEST.
  void jtag_init() {
    jtag.tms_bits(std::vector<bool>(5, true));
    jtag.idle_cycles(2);
    jtag.ir_scan(iw::jtag::kIrScanN, 4);
    jtag.dr_scan(lsb_bits(iw::jtag::kChainDebug, 4));
    jtag.ir_scan(iw::jtag::kIrIntest, 4);
    jtag.idle_cycles(1);
    wait_jtag();
  }
  // One 38-bit debug-chain scan, through Run-Test/Idle afterwards.
  int jtag_frame(bool write, uint32_t addr, uint32_t data, int idle = 1) {
    int id = jtag.dr_scan(lsb_bits(record(write, addr, data), 38));
    if (idle > 1) jtag.idle_cycles(idle);
    return id;
  }
  void jtag_write(uint32_t addr, uint32_t data) {
    jtag_frame(true, addr, data);
    wait_jtag();
  }
  // A read frame and a flush scan (a read of the identification register) whose
  // capture brings the data; the harness checks both captures.
  uint32_t jtag_read(uint32_t addr) {
    jtag_frame(false, addr, 0);
    int id = jtag_frame(false, iw::reg::kIdent, 0);
    wait_jtag();
    const auto& s = jtag.scan(id);
    IW_CHECK(chk, s.tdo.size() == 38 && s.tdo[37], "JTAG read of 0x%02X: flush capture not READY",
             addr);
    IW_CHECK(chk, lsb_value(s.tdo, 32, 5) == addr, "JTAG read of 0x%02X: address echo 0x%02llX",
             addr, (unsigned long long)lsb_value(s.tdo, 32, 5));
    return (uint32_t)lsb_value(s.tdo, 0, 32);
  }

  // ---- SPI host --------------------------------------------------------------------
  // CS_n high time, from the previous CS_n rise: 30% of the frames at t_CSH(min). With
  // clk_i jitter the minimum is widened by the worst drift of 12 half periods, so that
  // CS_n high still spans 6 rising clk_i edges.
  uint64_t csh_min_ps() const { return kCshMinPs + 12 * clk_jitter_ps_; }
  iw::SpiDriver::Timing spi_timing() {
    iw::SpiDriver::Timing t;
    t.gap_ps = rng.chance(0.3) ? csh_min_ps() : csh_min_ps() + rng.range(0, 20000);
    t.lead_ps = kSclkPs / 2 + rng.range(0, 5000);
    t.lag_ps = kSclkPs / 2 + rng.range(0, 5000);
    return t;
  }
  int spi_frame(bool write, uint32_t addr, uint32_t data, uint64_t tag = 0) {
    return spi.send_word(record(write, addr, data), 40, spi_timing(), tag);
  }
  void spi_write(uint32_t addr, uint32_t data) {
    spi_frame(true, addr, data);
    wait_spi();
  }
  uint32_t spi_read(uint32_t addr) {
    spi_frame(false, addr, 0);
    int id = spi_frame(false, iw::reg::kIdent, 0);
    wait_spi();
    uint64_t rsp = iw::SpiDriver::word(spi.frame(id).miso);
    IW_CHECK(chk, ((rsp >> kSpiDoneBit) & 7) == 1 && ((rsp >> 32) & 31) == addr,
             "SPI read of 0x%02X: response 0x%010llX not DONE with the address", addr,
             (unsigned long long)rsp);
    return (uint32_t)rsp;
  }

  // ---- System reset ----------------------------------------------------------------
  // rst_ni low after delay_ps for hold_ps, asynchronous to every clock.
  void reset_pulse(uint64_t delay_ps, uint64_t hold_ps) {
    timers.after(delay_ps, [this, hold_ps] {
      set_rst(false);
      timers.after(hold_ps, [this] { set_rst(true); });
    });
  }

  // ---- Scan test mode ----------------------------------------------------------------
  // test_mode_i is static: it is changed only while rst_ni is low. With it at 1 the
  // block's own resets are rst_ni itself, so a reset takes effect and ends with no clock
  // edge, and the harness releases its bookkeeping with rst_ni.
  bool test_mode() const { return test_mode_; }
  void set_test_mode(bool on) {
    if (rst_n_) chk.fail("test_mode_i changed by the test while rst_ni is high");
    test_mode_ = on;
    top_->test_mode_i = on;
    top_->eval();
  }
  // rst_ni low and high again at this instant, with no edge of any clock in between;
  // check(false) runs with rst_ni low, check(true) after its rise.
  void scan_pulse(const std::function<void(bool released)>& check) {
    if (!test_mode_) chk.fail("scan_pulse outside scan test mode");
    set_rst(false);
    check(false);
    set_rst(true);
    check(true);
  }
  // The TAP's power-up after a scan power-up: TRST_n pulsed with TCK stopped and TMS
  // high, then a few system clocks.
  void scan_power_up_tap() {
    jtag.force_trst(false);
    apply_async_pins();
    timers.after(rng.range(6000, 30000), [this] {
      jtag.force_trst(true);
      jtag.pin_change_ = true;
    });
    run_until([&] { return top_->trst_ni; }, 1000, "TRST_n release");
    run_cycles(4);
  }
  // rst_ni low now; test_mode_i set to mode while it is low; rst_ni released after
  // hold_ps and the reset run out (two clk_i edges in function).
  void reset_into_mode(bool mode, uint64_t hold_ps) {
    set_rst(false);
    set_test_mode(mode);
    reset_pulse_release_after(hold_ps);
    run_until([&] { return !in_reset(); }, hold_ps / sched.period(clk_id) + 100, "reset release");
  }

  // Prints the measured figures and the verdict; returns the exit code.
  int finish() {
    run_cycles(kEventWindow + 2);
    for (const auto& e : exp_acc_)
      chk.fail("access 0x%010llX never reached the register file", (unsigned long long)e.rec);
    for (const auto& e : exp_ev_) chk.fail("%s event never happened", event_name(e.kind));
    IW_CHECK(chk, accesses_ > 0, "no register access was observed");
    std::printf("MEASURE landing_worst=%d\n", landing_worst_);
    std::printf("MEASURE accesses=%llu\n", (unsigned long long)accesses_);
    if (wp_halts_)
      std::printf("MEASURE wp_halts=%llu break_latency_worst=%d\n", (unsigned long long)wp_halts_,
                  break_latency_worst_);
    if (trig_pulses[0] || trig_pulses[1] || trig_pulses[2])
      std::printf("MEASURE trig_pulses=%llu/%llu/%llu\n", (unsigned long long)trig_pulses[0],
                  (unsigned long long)trig_pulses[1], (unsigned long long)trig_pulses[2]);
    if (aux_accesses_) std::printf("MEASURE aux_accesses=%llu\n", (unsigned long long)aux_accesses_);
    if (spi_frames_ > 1)
      std::printf("MEASURE spi_frames=%llu csh_min_clocks=%d csh_at_min=%llu\n",
                  (unsigned long long)spi_frames_, csh_min_clocks_,
                  (unsigned long long)csh_at_min_);
    if (spi_refused_ || spi_maybe_)
      std::printf("MEASURE spi_refused=%llu spi_window_undecided=%llu\n",
                  (unsigned long long)spi_refused_, (unsigned long long)spi_maybe_);
    if (events_seen_[0] || events_seen_[1] || events_seen_[2] || events_seen_[3])
      std::printf("MEASURE events JTAG_LEN=%llu JTAG_OVERRUN=%llu SPI_FRAME=%llu SPI_BUSY=%llu\n",
                  (unsigned long long)events_seen_[0], (unsigned long long)events_seen_[1],
                  (unsigned long long)events_seen_[2], (unsigned long long)events_seen_[3]);
    if (jtag_undecided_drops)
      std::printf("MEASURE jtag_ready1_dropped=%llu\n", (unsigned long long)jtag_undecided_drops);
    if (resets_ > 1)
      std::printf("MEASURE resets=%llu dropped_jtag=%llu dropped_spi=%llu dropped_events=%llu\n",
                  (unsigned long long)(resets_ - 1), (unsigned long long)dropped_jtag_,
                  (unsigned long long)dropped_spi_, (unsigned long long)dropped_events_);
    int rc = chk.finish();
    return rc;
  }

  // ---- Test hooks --------------------------------------------------------------------
  // Called after each clk_i rising edge (model stepped and compared) to drive the next
  // bus cycle and chip inputs; defaults: a random bus that stalls while break_o is 1,
  // and an idle mailbox chip.
  std::function<void(iw::BusPins&)> bus_gen;
  // The default sequencer, for a bus_gen that adds cycles of its own.
  void random_bus(iw::BusPins& b) { default_bus(b); }
  std::function<void(iw::ChipPins&)> chip_gen;
  std::function<void()> on_cycle;  // after the model compare of each rising edge

  // Counts of what the run covered.
  uint64_t accesses_ = 0;
  int landing_worst_ = 0;
  uint64_t events_seen_[kEvKinds] = {};
  // Clock count at the last debug-chain Update-DR fall and at the last CS_n rise.
  uint64_t last_jtag_update_cyc = 0, last_spi_rise_cyc = 0;
  // Clocks allowed for an event pulse; a test raises it where the channel is slowed.
  int event_window = kEventWindow;
  // The default sequencer stalls while break_o is high, and the harness fails a bus
  // cycle driven then; a test that shows the bus to a halted design sets this.
  bool bus_may_run_while_halted = false;
  // The access performed on the last rising edge (valid 0 if none), as the model took it.
  iw::HostAccess last_acc{false, false, 0, 0};
  // Just before the last rising clk_i edge: mbox_c2h_ready_o (with mbox_c2h_valid_i, the
  // chip's handshake on that edge) and rst_ni; and whether the system side was held in
  // reset on that edge (rst_ni low or the reset synchronizer not yet released).
  bool c2h_ready_before_edge = false;
  bool rst_n_before_edge = false;
  bool last_edge_in_reset = true;
  bool rst_n() const { return rst_n_; }
  // trig_o pulses seen per watchpoint, and auxiliary port accesses seen on the pins.
  uint64_t trig_pulses[3] = {};
  uint64_t aux_accesses_ = 0;
  // The stand-in companion on the auxiliary port pins.
  iw::AuxCompanion aux_pins_;

  // System reset bookkeeping, for tests that assert rst_ni mid-traffic.
  struct ResetRecord {
    uint64_t cycle;
    int jtag_in_flight;  // launched JTAG requests not yet executed
    int spi_in_flight;   // committed-pending SPI frames, plus one if CS_n was low
    bool spi_mid_frame;
    bool bus_valid;
    bool jtag_shifting;  // the TAP was in Shift-DR or Shift-IR
  };
  std::vector<ResetRecord> reset_log;
  // The TCK half of the request channel is out of reset: rst_ni high and two rising
  // TCK edges since its release (its reset synchronizer); the count stops at 3.
  bool tck_half_active() const { return rst_n_ && tck_rst_edges_ >= 2; }
  uint64_t jtag_updates_in_reset = 0;  // debug or select Update-DRs the channel dropped
  uint64_t jtag_undecided_drops = 0;   // READY=1 scans dropped by a channel leaving reset

 private:
  std::unique_ptr<VerilatedContext> ctx_;

 public:
  iw::Args args;
  iw::Rng rng;
  iw::Checker chk;
  iw::Scheduler sched;
  iw::OneShotTimers timers;
  int clk_id;
  iw::JtagDriver jtag;
  iw::SpiDriver spi;
  iw::Model model;
  iw::Watchdog wd;
  iw::BusPins bus{};
  iw::ChipPins chip{};
  uint64_t jtag_rsp() const { return jtag_rsp_; }

 private:
  struct ExpAccess {
    uint64_t rec;
    uint64_t ev_cyc;
    bool jtag;
    int frame;
    // SPI only: the frame's CS_n-low period, for the JTAG access-window rule.
    uint64_t cs_fall_ps = 0, cs_rise_ps = 0;
    bool expect_busy = false;    // tagged by the test: must be refused
    bool may_frame_err = false;  // CS_n fell too near a reset release to decide
    // JTAG only: captured READY=1 before a system reset, with its Update-DR on the
    // channel's first edge out of reset, where the harness can't be sure that the TCK half
    // has left reset: executed, or dropped without a flag ("Bad input", rst_ni low in
    // operation). A READY=1 scan with the channel out of reset is always executed.
    bool may_drop = false;
  };
  struct Window {
    uint64_t open_ps;
    uint64_t close_ps;   // valid once closed
    uint64_t update_ps;  // Update-DR fall of the scan, 0 if none
    bool open;
  };
  struct ExpEvent {
    int kind;
    uint64_t ev_cyc;
    int tck_falls = 0;  // JTAG events: falling TCK edges seen since the Update-DR
  };

  uint64_t jitter(uint64_t period) { return period * args.num("jitter_pct", 0) / 200; }

  void power_up() {
    // Pins at 1 first, so that the falls of rst_ni and TRST_n are edges the RTL sees.
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->test_mode_i = 0;
    top_->trst_ni = 1;
    top_->tck_i = 0;
    top_->tms_i = 1;
    top_->tdi_i = 0;
    top_->spi_sclk_i = 0;
    top_->spi_cs_ni = 1;
    top_->spi_mosi_i = 0;
    top_->ext_halt_i = 0;
#ifndef IWTOP_AUX_INTERNAL
    top_->aux_rdata_i = 0;
#endif
    apply_sys_pins();
    top_->eval();
    model = iw::Model(iw::ModelConfig{(int)top_->obs_num_wp_o, 32, 32, (bool)top_->obs_ext_bscan_o});
    aux_pins_.clear();
    set_rst(false);
    jtag.force_trst(false);
    apply_async_pins();
    timers.after(rng.range(6000, 30000), [this] {
      jtag.force_trst(true);
      jtag.pin_change_ = true;
    });
    // An asynchronous reset that starts at its asserted level is no edge to the simulator,
    // so the flops reset by a derived reset (the SCLK flops by the frame reset, the TCK
    // channel half by its TCK reset synchronizer) get one SCLK and one TCK pulse while
    // rst_ni and TRST_n hold those resets (CS_n high, TMS high).
    timers.after(2 * kClkPs + 100, [this] {
      top_->spi_sclk_i = 1;
      top_->tck_i = 1;
      top_->eval();
      top_->spi_sclk_i = 0;
      top_->tck_i = 0;
      top_->eval();
    });
    reset_pulse_release_after(rng.range(8 * kClkPs, 20 * kClkPs));
    run_until([&] { return rst_n_ && release_edges_ >= 2 && top_->trst_ni; }, 1000, "power-up reset");
    run_cycles(4);
  }
  // Scan power-up: pins at their idle levels with test_mode_i = 1 and both resets high,
  // every flop still at its random initial value.
  void power_up_scan() {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->test_mode_i = 1;
    test_mode_ = true;
    top_->trst_ni = 1;
    top_->tck_i = 0;
    top_->tms_i = 1;
    top_->tdi_i = 0;
    top_->spi_sclk_i = 0;
    top_->spi_cs_ni = 1;
    top_->spi_mosi_i = 0;
    apply_sys_pins();
    top_->eval();
    model = iw::Model(iw::ModelConfig{(int)top_->obs_num_wp_o, 32, 32});
  }
  void reset_pulse_release_after(uint64_t ps) {
    timers.after(ps, [this] { set_rst(true); });
  }
  void set_rst(bool level) {
    if (level == rst_n_) return;
    rst_n_ = level;
    if (trace_) std::printf("TRACE %llu rst_ni %d\n", (unsigned long long)sched.now(), (int)level);
    if (!level) {
      // Everything in flight is dropped: the system side and both channel halves reset.
      if (resets_ > 0) {
        ResetRecord r{cyc_, 0, 0, spi.in_frame(), bus.valid,
                      jtag.state() == iw::tap::kShiftDr || jtag.state() == iw::tap::kShiftIr};
        for (const auto& e : exp_acc_) ++(e.jtag ? r.jtag_in_flight : r.spi_in_flight);
        if (r.spi_mid_frame) ++r.spi_in_flight;
        dropped_jtag_ += r.jtag_in_flight;
        dropped_spi_ += r.spi_in_flight;
        dropped_events_ += exp_ev_.size();
        reset_log.push_back(r);
      }
      release_edges_ = 0;
      tck_rst_edges_ = 0;
      // In scan test mode the flops reset at once, clock or no clock.
      if (test_mode_) model.reset();
      exp_acc_.clear();
      exp_ev_.clear();
      jtag_rsp_ = 0;
      spi_prev_rsp_ = 0;
      spi_prev_pending_ = false;
      ovr_raised_ = false;
      hs_phase_ = kHsIdle;
      if (spi.in_frame()) {
        // The frame state is cleared and held until CS_n rises: the frame is dropped, and
        // MISO shows the cleared response from here on. In scan test mode it is released
        // with rst_ni and counts again, so only a frame with rising SCLK edges before the
        // reset ends short.
        if (!test_mode_ || spi.edges_in_frame() > 0) frame_reset_touched_ = true;
        frame_miso_zero_from_ = std::min(frame_miso_zero_from_, spi.edges_in_frame());
      }
      ++resets_;
    } else {
      rst_rise_ps_ = sched.now();
      if (test_mode_) {
        // The derived resets are rst_ni itself: the system side and the channel's TCK
        // half are out of reset now, with no synchronizer edges.
        release_edges_ = 2;
        tck_rst_edges_ = 3;
        reset_edges_ = std::max<uint64_t>(reset_edges_, 3);
      }
    }
    apply_async_pins();
  }
  // After a system reset the SCLK frame reset is held until the synchronized CS_n is
  // seen high: a CS_n fall within 8 clocks of the release may come before or after that.
  // In scan test mode it is rst_ni, released with it: every later CS_n fall is clean.
  bool cs_fall_undecided() const {
    return !test_mode_ && rst_n_ && resets_ > 1 &&
           sched.now() <= rst_rise_ps_ + 8 * sched.period(clk_id);
  }
  void apply_sys_pins() {
    top_->bus_valid_i = bus.valid;
    top_->bus_addr_i = bus.addr;
    top_->bus_data_i = bus.data;
    top_->bus_ctrl_i = bus.ctrl & 31;
    top_->bus_extern_i = bus.ext & ((1u << top_->obs_num_wp_o) - 1);
    top_->mbox_h2c_ready_i = chip.h2c_ready;
    top_->mbox_c2h_valid_i = chip.c2h_valid;
    top_->mbox_c2h_data_i = chip.c2h_data;
    top_->ext_halt_i = bus.ext_halt;
#ifndef IWTOP_AUX_INTERNAL
    // The companion answers from its flops through a mux on aux_addr_o (a flop).
    top_->aux_rdata_i = aux_pins_.rdata(top_->aux_addr_o);
#endif
  }
  void apply_async_pins() {
    bool change = top_->rst_ni != rst_n_ || top_->trst_ni != jtag.trst_n() ||
                  top_->tms_i != jtag.tms() || top_->tdi_i != jtag.tdi() ||
                  top_->spi_cs_ni != spi.cs_n() || top_->spi_mosi_i != spi.mosi();
    top_->rst_ni = rst_n_;
    top_->trst_ni = jtag.trst_n();
    top_->tms_i = jtag.tms();
    top_->tdi_i = jtag.tdi();
    top_->spi_cs_ni = spi.cs_n();
    top_->spi_mosi_i = spi.mosi();
    if (change) top_->eval();
    IW_CHECK(chk, top_->spi_miso_oe_o == !spi.cs_n(), "spi_miso_oe_o=%d with CS_n=%d",
             top_->spi_miso_oe_o, spi.cs_n());
  }

  void step() {
    apply_async_pins();  // pins a test call changed since the last edge
    iw::Scheduler::Edge e;
    if (!sched.next(e)) {
      chk.fail("no clock is running");
      stopped_ = true;
      return;
    }
    chk.set_time(sched.now());
    ctx_->time(sched.now());
    if (trace_ && e.clock == jtag.clock() && e.rising)
      std::printf("TRACE %llu tck state=%X tms=%d tdi=%d tdo=%d oe=%d dut_state=%X\n",
                  (unsigned long long)sched.now(), jtag.state(), jtag.tms(), jtag.tdi(), top_->tdo_o,
                  top_->tdo_oe_o, top_->obs_tap_state_o);
    if (e.clock == clk_id) {
      clk_edge(e.rising);
    } else if (e.clock == jtag.clock()) {
      int state_before = jtag.state();
      jtag.pre_edge(e, top_->tdo_o, top_->tdo_oe_o);
      if (e.rising) {
        if (rst_n_ && tck_rst_edges_ < 3) ++tck_rst_edges_;
        if (hs_phase_ == kHsServed && ++hs_count_ >= 3) hs_phase_ = kHsIdle;
        // tr_window clears on the rising edge that leaves Update-DR.
        if (state_before == iw::tap::kUpdateDr) close_window();
      }
      top_->tck_i = e.rising;
      top_->eval();
      // A held JTAG event leaves on the first falling TCK edge with the channel free and
      // the access window closed (or rides on the access of the scan that holds the
      // window open): at the rated clocks, with the synchronizers' extra cycle, within
      // kEventTckFalls falling edges with the window closed. Its event window starts on
      // the last of them.
      if (!e.rising && !(windows_.size() && windows_.back().open))
        for (auto& x : exp_ev_)
          if ((x.kind == kEvJtagLen || x.kind == kEvJtagOverrun) && ++x.tck_falls <= kEventTckFalls)
            x.ev_cyc = cyc_;
      jtag.post_edge(e);
      apply_async_pins();
    } else if (e.clock == spi.clock()) {
      if (e.rising)
        IW_CHECK(chk, top_->spi_miso_oe_o == !spi.cs_n(), "spi_miso_oe_o=%d with CS_n=%d",
                 top_->spi_miso_oe_o, spi.cs_n());
      spi.pre_edge(e, top_->spi_miso_o);
      top_->spi_sclk_i = e.rising;
      top_->eval();
      spi.post_edge(e);
      apply_async_pins();
    } else if (timers.handle(e)) {
      apply_async_pins();
    }
    if (ctx_->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      stopped_ = true;
    }
  }

  void clk_edge(bool rising) {
    if (!rising) {
      top_->clk_i = 0;
      top_->eval();
      return;
    }
    iw::HostAccess acc{(bool)top_->obs_acc_valid_o, (bool)top_->obs_acc_write_o,
                       (uint32_t)top_->obs_acc_addr_o, (uint32_t)top_->obs_acc_wdata_o};
    iw::ErrorEvents ev{(bool)top_->obs_jtag_len_o, (bool)top_->obs_jtag_overrun_o,
                       (bool)top_->obs_spi_frame_o, (bool)top_->obs_spi_busy_o};
    iw::BusPins pins = bus;
    iw::ChipPins chip_pins = chip;
    const bool aux_valid = top_->aux_valid_o, aux_write = top_->aux_write_o;
    const uint32_t aux_index = top_->aux_addr_o, aux_wdata = top_->aux_wdata_o;
    if (!in_reset() && reset_edges_ >= 2) check_aux_strobe(acc, aux_valid, aux_write, aux_index, aux_wdata);
    if (trace_ && (acc.valid || ev.jtag_len || ev.jtag_overrun || ev.spi_frame || ev.spi_busy))
      std::printf("TRACE %llu clk access %d %d 0x%02X 0x%08X events %d%d%d%d\n",
                  (unsigned long long)sched.now(), acc.valid, acc.write, acc.addr, acc.wdata,
                  ev.jtag_len, ev.jtag_overrun, ev.spi_frame, ev.spi_busy);
    c2h_ready_before_edge = top_->mbox_c2h_ready_o;
    rst_n_before_edge = rst_n_;
    top_->clk_i = 1;
    top_->eval();
    ++cyc_;
    // The companion sees the access on this edge (it pops a stream read here).
    if (aux_valid && rst_n_) {
      aux_pins_.access(aux_write, aux_index, aux_wdata);
      ++aux_accesses_;
    }
    ++clk_rises_;
    wd.tick();
    bool reset_edge = in_reset();
    last_edge_in_reset = reset_edge;
    if (rst_n_ && release_edges_ < 2) ++release_edges_;
    if (reset_edge) {
      model.reset();
      last_acc = iw::HostAccess{false, false, 0, 0};
      ++reset_edges_;
      if (reset_edges_ > 2 && (acc.valid || ev.jtag_len || ev.jtag_overrun || ev.spi_frame || ev.spi_busy))
        chk.fail("register access or event at the register file during reset");
    } else {
      last_acc = acc;
      uint32_t rdata = model.step(acc, pins, chip_pins, ev);
      score_access(acc, rdata);
      score_events(ev);
    }
    expire();
    if (reset_edges_ >= 2) compare_outputs();
    measure_break(reset_edge);
    if (on_cycle) on_cycle();
    if (bus_gen)
      bus_gen(bus);
    else
      default_bus(bus);
    if (!bus_may_run_while_halted && top_->break_o && bus.valid) {
      chk.fail("a bus cycle was driven while break_o is high (the sequencer is stalled)");
      bus.valid = false;
    }
    if (chip_gen) chip_gen(chip);
    apply_sys_pins();
    top_->eval();
  }

  // The default sequencer: idles, random cycles and, half of the time, a cycle built
  // from an enabled watchpoint's programmed value and mask (a hit), one compared bit
  // flipped in half of those (a near miss). It stalls while break_o is high.
  void default_bus(iw::BusPins& b) {
    using namespace iw::reg;
    b.valid = !top_->break_o && rng.chance(0.6);
    b.addr = (uint32_t)rng.bits(32);
    b.data = (uint32_t)rng.bits(32);
    b.ctrl = (uint32_t)rng.bits(5);
    b.ext = (uint32_t)rng.bits(3);
    int n = (int)rng.range(0, (uint64_t)model.config().num_wp - 1);
    uint32_t cv = model.peek(wp(n, kCtrlValue));
    if (!(cv & kWpcEnable) || !rng.chance(0.5)) return;
    uint32_t am = model.peek(wp(n, kAddrMask)), dm = model.peek(wp(n, kDataMask));
    uint32_t cm = model.peek(wp(n, kCtrlMask)) & kWpcCmpMask;
    b.addr = (model.peek(wp(n, kAddrValue)) & ~am) | (b.addr & am);
    b.data = (model.peek(wp(n, kDataValue)) & ~dm) | (b.data & dm);
    uint32_t c = ((cv & kWpcCmpMask) & ~cm) | ((uint32_t)rng.bits(6) & cm);
    if (rng.chance(0.5)) {
      int bit = (int)rng.range(0, 69);
      if (bit < 32)
        b.addr ^= 1u << bit;
      else if (bit < 64)
        b.data ^= 1u << (bit - 32);
      else
        c ^= 1u << (bit - 64);
    }
    b.ctrl = c & 31;
    b.ext = (b.ext & ~(1u << n)) | (((c >> 5) & 1u) << n);
  }

  // Break latency, measured on the pins: a cycle sampled at edge N that the model's
  // watchpoint rule says hits, while nothing is halted, must show break_o at N+1.
  void measure_break(bool reset_edge) {
    bool brk = top_->break_o;
    if (reset_edge) {
      hit_edge_ = 0;
      prev_break_ = brk;
      return;
    }
    if (brk && !prev_break_ && (model.cause() & (7u | (1u << iw::reg::kCauseExtBit)))) {
      ++wp_halts_;
      if (hit_edge_ == 0) {
        chk.fail("break_o rose on a watchpoint cause with no hitting cycle sampled before");
      } else {
        int latency = (int)(cyc_ - hit_edge_);
        break_latency_worst_ = std::max(break_latency_worst_, latency);
        IW_CHECK(chk, latency == 1, "break latency %d clocks after the sampling edge", latency);
      }
      hit_edge_ = 0;
    }
    if (model.halt_due()) hit_edge_ = cyc_;
    prev_break_ = brk;
  }

  // Before an edge: aux_valid_o is the decode of the access at the register file
  // (address AUX_DATA); write and write data carry every access and are 0 between
  // accesses; aux_addr_o is the INDEX flop.
  void check_aux_strobe(const iw::HostAccess& acc, bool valid, bool write, uint32_t index,
                        uint32_t wdata) {
    iw::AuxStrobe want = model.aux_strobe(acc);
    IW_CHECK(chk, valid == want.valid, "aux_valid_o=%d before the edge, expected %d (access %d addr 0x%02X)",
             valid, want.valid, acc.valid, acc.addr);
    IW_CHECK(chk, write == want.write && wdata == want.wdata,
             "aux_write_o=%d aux_wdata_o=0x%08X before the edge, expected %d 0x%08X (access %d)", write, wdata,
             want.write, want.wdata, acc.valid);
    IW_CHECK(chk, index == want.addr, "aux_addr_o=0x%02X before the edge, model INDEX 0x%02X", index,
             want.addr);
  }

  void compare_outputs() {
    iw::ModelOutputs m = model.outputs();
    const uint32_t wp_bits = (1u << model.config().num_wp) - 1u;
    IW_CHECK(chk, (top_->trig_o & wp_bits) == m.trig, "trig_o=0x%X, model 0x%X (cycle %llu)",
             top_->trig_o & wp_bits, m.trig, (unsigned long long)cyc_);
    for (int n = 0; n < model.config().num_wp; ++n)
      if ((top_->trig_o >> n) & 1u) ++trig_pulses[n];
    IW_CHECK(chk, top_->aux_addr_o == m.aux_addr, "aux_addr_o=0x%02X, model INDEX 0x%02X", top_->aux_addr_o,
             m.aux_addr);
#ifndef IWTOP_AUX_INTERNAL
    // The two companions (on the pins and in the model) hold the same words.
    IW_CHECK(chk, aux_pins_.rdata(m.aux_addr) == model.companion().rdata(m.aux_addr),
             "companion on the pins and the model's disagree at index 0x%02X (a port access the model "
             "did not make, or the other way round)",
             m.aux_addr);
#endif
    IW_CHECK(chk, top_->break_o == m.brk, "break_o=%d, model %d", top_->break_o, m.brk);
    IW_CHECK(chk, top_->freeze_o == m.freeze, "freeze_o=%d, model %d", top_->freeze_o, m.freeze);
    IW_CHECK(chk, top_->dbgack_o == m.dbgack, "dbgack_o=%d, model %d", top_->dbgack_o, m.dbgack);
    IW_CHECK(chk, top_->intdis_o == m.intdis, "intdis_o=%d, model %d", top_->intdis_o, m.intdis);
    IW_CHECK(chk, top_->monitor_irq_o == m.monitor_irq, "monitor_irq_o=%d, model %d",
             top_->monitor_irq_o, m.monitor_irq);
    IW_CHECK(chk, top_->mbox_h2c_valid_o == m.h2c_valid, "mbox_h2c_valid_o=%d, model %d",
             top_->mbox_h2c_valid_o, m.h2c_valid);
    if (m.h2c_valid)
      IW_CHECK(chk, top_->mbox_h2c_data_o == m.h2c_data, "mbox_h2c_data_o=0x%08X, model 0x%08X",
               top_->mbox_h2c_data_o, m.h2c_data);
    IW_CHECK(chk, top_->mbox_c2h_ready_o == m.c2h_ready, "mbox_c2h_ready_o=%d, model %d",
             top_->mbox_c2h_ready_o, m.c2h_ready);
  }

  void score_access(const iw::HostAccess& acc, uint32_t rdata) {
    if (!acc.valid) return;
    uint64_t rec = record(acc.write, acc.addr, acc.wdata);
    ++accesses_;
    for (auto it = exp_acc_.begin(); it != exp_acc_.end(); ++it) {
      if (it->rec != rec) continue;
      int landing = (int)(cyc_ - it->ev_cyc);
      landing_worst_ = std::max(landing_worst_, landing);
      IW_CHECK(chk, landing >= 1 && landing <= kLandingBudget,
               "access 0x%010llX landed at edge %d after its event (budget 1..%d)",
               (unsigned long long)rec, landing, kLandingBudget);
      uint64_t rsp = (uint64_t(acc.addr & 31) << 32) | (acc.write ? 0 : rdata);
      if (!it->jtag) {
        int overlap = window_overlap(*it);
        if (it->expect_busy || overlap == kOverlap)
          chk.fail("SPI frame %d executed, though its CS_n-low period overlapped a JTAG access "
                   "window",
                   it->frame);
        if (overlap == kMaybe) ++spi_maybe_;
      }
      if (it->jtag) {
        jtag_rsp_ = rsp;
        // The overrun rule restarts at each launch taken; for an undecided one, here.
        if (it->may_drop) ovr_raised_ = false;
        hs_service();
      } else {
        spi_prev_rsp_ = (uint64_t(1) << kSpiDoneBit) | rsp;
        spi_prev_pending_ = false;
      }
      exp_acc_.erase(it);
      return;
    }
    chk.fail("unexpected register access 0x%010llX (torn, repeated or never sent)",
             (unsigned long long)rec);
  }
  void score_events(const iw::ErrorEvents& ev) {
    bool pulses[kEvKinds] = {ev.jtag_len, ev.jtag_overrun, ev.spi_frame, ev.spi_busy};
    for (int k = 0; k < kEvKinds; ++k) {
      if (!pulses[k]) continue;
      ++events_seen_[k];
      auto it = std::find_if(exp_ev_.begin(), exp_ev_.end(),
                             [k](const ExpEvent& e) { return e.kind == k; });
      if (k == kEvJtagLen || k == kEvJtagOverrun) hs_service();
      if (it != exp_ev_.end()) {
        chk.count_check();
        exp_ev_.erase(it);
        continue;
      }
      // An SPI frame that may be refused (JTAG window) or dropped (cut by a reset).
      if (k == kEvSpiBusy || k == kEvSpiFrame) {
        auto fr = std::find_if(exp_acc_.begin(), exp_acc_.end(), [k](const ExpAccess& e) {
          return !e.jtag && (k == kEvSpiBusy || e.may_frame_err);
        });
        if (fr != exp_acc_.end()) {
          if (k == kEvSpiBusy) {
            int overlap = window_overlap(*fr);
            if (overlap == kClear)
              chk.fail("SPI frame %d refused, though its CS_n-low period was clear of every JTAG "
                       "access window",
                       fr->frame);
            else
              chk.count_check();
            if (overlap == kMaybe) ++spi_maybe_;
            ++spi_refused_;
          } else {
            chk.count_check();
          }
          spi_prev_rsp_ = uint64_t(1) << (k == kEvSpiBusy ? kSpiBusyBit : kSpiErrorBit);
          spi_prev_pending_ = false;
          exp_acc_.erase(fr);
          continue;
        }
      }
      chk.fail("unexpected %s event pulse", event_name(k));
    }
  }

  // ---- JTAG access windows -----------------------------------------------------------
  void close_window() {
    if (!windows_.empty() && windows_.back().open) {
      windows_.back().open = false;
      windows_.back().close_ps = sched.now();
    }
  }
  // The specification's rule: a frame whose CS_n-low period (as synchronized) overlapped
  // the window, or whose commit falls in it, is refused. The window as the system side
  // sees it is tr_window synchronized, or a request that reached it and is not yet acked
  // (within 4 clocks of the Update-DR fall). Both sides pass synchronizers of 2 to 4
  // clocks, so an overlap or a gap within 6 clocks is left undecided.
  int window_overlap(const ExpAccess& f) const {
    const int64_t p = (int64_t)sched.period(clk_id);
    const int64_t margin = 6 * p;
    int64_t start = (int64_t)f.cs_fall_ps;
    if (resets_ > 1) start = std::max(start, (int64_t)rst_rise_ps_ + 3 * p);
    const int64_t end = (int64_t)f.cs_rise_ps + p;
    int result = kClear;
    for (const Window& w : windows_) {
      int64_t close = w.open ? INT64_MAX / 4 : (int64_t)w.close_ps;
      if (w.update_ps) close = std::max(close, (int64_t)w.update_ps + 4 * p);
      int64_t overlap = std::min(end, close) - std::max(start, (int64_t)w.open_ps);
      if (overlap > margin) return kOverlap;
      if (overlap > -margin) result = kMaybe;
    }
    return result;
  }
  void expire() {
    for (auto it = exp_acc_.begin(); it != exp_acc_.end();) {
      if (cyc_ - it->ev_cyc > (uint64_t)kLandingBudget && it->may_drop) {
        // Dropped by the TCK half still in reset: no access and no flag.
        ++jtag_undecided_drops;
        it = exp_acc_.erase(it);
      } else if (cyc_ - it->ev_cyc > (uint64_t)kLandingBudget) {
        chk.fail("access 0x%010llX not at the register file within %d clocks of its event",
                 (unsigned long long)it->rec, kLandingBudget);
        if (!it->jtag) {
          spi_prev_pending_ = false;
          spi_skip_miso_ = true;
        }
        it = exp_acc_.erase(it);
      } else {
        ++it;
      }
    }
    for (auto it = exp_ev_.begin(); it != exp_ev_.end();) {
      // With TCK stopped a held JTAG event waits (the specification allows it to be
      // late); it is still owed, and finish() fails it if it never comes.
      bool jtag_held = (it->kind == kEvJtagLen || it->kind == kEvJtagOverrun) &&
                       (it->tck_falls < kEventTckFalls || (windows_.size() && windows_.back().open) ||
                        hs_phase_ != kHsIdle);
      if (!jtag_held && cyc_ - it->ev_cyc > (uint64_t)event_window) {
        chk.fail("%s event not seen within %d clocks", event_name(it->kind), event_window);
        it = exp_ev_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // ---- JTAG scoreboard ---------------------------------------------------------------
  void on_capture(int reg, bool idle_before) {
    (void)idle_before;
    cap_rsp_ = jtag_rsp_;
    // READY reads 0 while the channel's TCK half is held in reset (the edge count is
    // the one before this edge).
    cap_in_reset_ = !tck_half_active();
    // tr_window is set on the rising edge that leaves Capture-DR of the debug chain.
    if (reg == iw::JtagDriver::kDebug) {
      close_window();
      windows_.push_back({sched.now(), 0, 0, true});
      while (windows_.size() > 64) windows_.pop_front();
    }
  }
  // Expected TDO: the capture value for the register's length, then TDI delayed by it.
  void check_tdo(const char* what, const std::vector<bool>& capture, const iw::JtagDriver::UpdateEvent& ev) {
    size_t len = capture.size();
    for (size_t k = 0; k < ev.tdo.size(); ++k) {
      bool want = k < len ? capture[k] : ev.tdi[k - len];
      if (ev.tdo[k] != want) {
        chk.fail("%s scan: TDO bit %zu is %d, expected %d (count %d)", what, k, (int)ev.tdo[k],
                 (int)want, ev.count);
        return;
      }
    }
    chk.count_check();
  }
  void on_update(const iw::JtagDriver::UpdateEvent& ev) {
    using J = iw::JtagDriver;
    if (ev.ir) {
      check_tdo("IR", lsb_bits(iw::jtag::kIrCapture, 4), ev);
      return;
    }
    switch (ev.reg) {
      case J::kSelect:
        check_tdo("select", lsb_bits(iw::jtag::kSelCapture, 4), ev);
        if (ev.count != iw::jtag::kSelLen) {
          if (tck_half_active())
            expect_event(kEvJtagLen);
          else
            ++jtag_updates_in_reset;
        }
        break;
      case J::kIdcode: check_tdo("IDCODE", lsb_bits(kIdcode, 32), ev); break;
      case J::kBypass: check_tdo("BYPASS", lsb_bits(0, 1), ev); break;
      case J::kOneBit: check_tdo("one-bit chain", lsb_bits(0, 1), ev); break;
      case J::kDebug: on_debug_update(ev); break;
      default: break;
    }
  }
  void on_debug_update(const iw::JtagDriver::UpdateEvent& ev) {
    bool must_be_ready =
        ev.idle_before && rated_ && sched.period(clk_id) == kClkPs && !cap_in_reset_;
    bool ready;
    if (ev.tdo.size() > 37)
      ready = ev.tdo[37];
    else
      ready = !cap_in_reset_;  // not seen; only checked when Run-Test/Idle came before
    if (must_be_ready && ev.tdo.size() > 37)
      IW_CHECK(chk, ready, "debug-chain capture READY=0 after a pass through Run-Test/Idle");
    if (cap_in_reset_ && ev.tdo.size() > 37)
      IW_CHECK(chk, !ready, "debug-chain capture READY=1 with the channel's TCK half in reset");
    if (ev.tdo.size() > 37 || must_be_ready) {
      uint64_t cap = ready ? (uint64_t(1) << 37) | cap_rsp_ : 0;
      check_tdo("debug-chain", lsb_bits(cap, 38), ev);
    }
    ++debug_updates_;
    last_jtag_update_cyc = cyc_;
    if (!windows_.empty() && windows_.back().open) windows_.back().update_ps = sched.now();
    // The channel's TCK half held in reset drops the request or the event.
    if (!tck_half_active()) {
      ++jtag_updates_in_reset;
      return;
    }
    if (ev.count == iw::jtag::kDebugLen) {
      if (ready) {
        ExpAccess e{lsb_value(ev.tdi, ev.tdi.size() - 38, 38), cyc_, true, -1};
        // Two rising edges since the release: the channel left reset on the last one.
        e.may_drop = tck_rst_edges_ == 2;
        if (trace_)
          std::printf("TRACE %llu debug update 0x%010llX handshake phase %d ovr %d\n",
                      (unsigned long long)sched.now(), (unsigned long long)e.rec, hs_phase_,
                      (int)ovr_raised_);
        exp_acc_.push_back(e);
        if (!e.may_drop) {
          hs_phase_ = kHsLaunched;
          ovr_raised_ = false;
        }
      } else if (!ovr_raised_) {
        // Only the first dropped Update-DR after an executed access (or a reset) raises
        // the overrun event.
        expect_event(kEvJtagOverrun);
        ovr_raised_ = true;
      }
    } else {
      expect_event(kEvJtagLen);
    }
  }
  void expect_event(int kind) { exp_ev_.push_back({kind, cyc_}); }

  // ---- SPI scoreboard ----------------------------------------------------------------
  void on_cs_fall(const iw::SpiDriver::Frame& f) {
    if (trace_) std::printf("TRACE %llu cs_fall frame %d\n", (unsigned long long)sched.now(), f.id);
    IW_CHECK(chk, !spi_prev_pending_, "SPI frame started before the previous frame's access");
    ++spi_frames_;
    // CS_n high time against t_CSH(min): rising clk_i edges since the last CS_n rise.
    if (have_rise_ && resets_at_rise_ == resets_ && !in_reset()) {
      int high = (int)(clk_rises_ - rise_clk_);
      if (csh_min_clocks_ < 0 || high < csh_min_clocks_) csh_min_clocks_ = high;
      if (high == 6) ++csh_at_min_;
      IW_CHECK(chk, high >= 6, "CS_n high for %d system clocks, below t_CSH(min) of 6", high);
    }
    frame_rsp_ = spi_prev_rsp_;
    frame_skip_miso_ = spi_skip_miso_;
    spi_skip_miso_ = false;
    frame_reset_touched_ = !rst_n_;
    frame_undecided_ = cs_fall_undecided();
    frame_miso_zero_from_ = frame_reset_touched_ ? 0 : SIZE_MAX;
  }
  void on_cs_rise(const iw::SpiDriver::Frame& f) {
    if (trace_) std::printf("TRACE %llu cs_rise frame %d bits %zu\n", (unsigned long long)sched.now(), f.id, f.mosi.size());
    have_rise_ = true;
    rise_clk_ = clk_rises_;
    resets_at_rise_ = resets_;
    if (!frame_skip_miso_) {
      // After a reset, MISO shows the cleared (all-zero) response.
      for (size_t i = 0; i < f.miso.size(); ++i) {
        bool want = i < 40 && i < frame_miso_zero_from_ && ((frame_rsp_ >> (39 - i)) & 1);
        if (f.miso[i] != want) {
          chk.fail("SPI frame %d: MISO bit %zu is %d, expected response 0x%010llX%s", f.id, i,
                   (int)f.miso[i], (unsigned long long)frame_rsp_,
                   frame_reset_touched_ ? " (zero after the reset)" : "");
          break;
        }
      }
      chk.count_check();
    }
    if (in_reset()) {
      chk.fail("SPI frame %d ended during system reset (the test does not define this)", f.id);
      return;
    }
    last_spi_rise_cyc = cyc_;
    // Valid: 40 bits with both leading bits 0, in a frame that no reset touched (a frame
    // in progress at a reset is held clear until CS_n rises and dropped).
    size_t n = f.mosi.size();
    bool any_valid = n == 40 && !f.mosi[0] && !f.mosi[1] && !frame_reset_touched_;
    bool all_valid = any_valid && !frame_undecided_;
    uint64_t rec = lsb_value(std::vector<bool>(f.mosi.rbegin(), f.mosi.rbegin() + std::min<size_t>(n, 38)));
    if (!any_valid) {
      expect_event(kEvSpiFrame);
      spi_prev_rsp_ = uint64_t(1) << kSpiErrorBit;
    } else {
      ExpAccess e{rec, cyc_, false, f.id};
      e.cs_fall_ps = f.cs_fall_ps;
      e.cs_rise_ps = f.cs_rise_ps;
      e.expect_busy = (f.tag & kTagExpectBusy) != 0;
      e.may_frame_err = !all_valid;
      exp_acc_.push_back(e);
      spi_prev_pending_ = true;
    }
    frame_reset_touched_ = false;
    frame_miso_zero_from_ = SIZE_MAX;
  }

  Vtb_top* top_ = nullptr;
  bool rated_ = true;
  bool trace_ = false;
  bool stopped_ = false;
  bool rst_n_ = true;
  bool test_mode_ = false;
  int release_edges_ = 0;
  uint64_t reset_edges_ = 0;
  uint64_t resets_ = 0;
  uint64_t cyc_ = 0;
  std::deque<ExpAccess> exp_acc_;
  std::deque<ExpEvent> exp_ev_;
  uint64_t jtag_rsp_ = 0, cap_rsp_ = 0;
  uint64_t spi_prev_rsp_ = 0, frame_rsp_ = 0;
  bool spi_prev_pending_ = false;
  bool spi_skip_miso_ = false, frame_skip_miso_ = false;
  uint64_t debug_updates_ = 0;
  uint64_t clk_jitter_ps_ = 0;
  // JTAG access windows, newest last.
  std::deque<Window> windows_;
  // Reset tracking.
  int tck_rst_edges_ = 0;
  uint64_t rst_rise_ps_ = 0;
  uint64_t dropped_jtag_ = 0, dropped_spi_ = 0, dropped_events_ = 0;
  // The SPI frame being shifted: touched by a reset, started too near a release to
  // decide, and the first MISO bit that shows the cleared response.
  bool frame_reset_touched_ = false, frame_undecided_ = false;
  size_t frame_miso_zero_from_ = SIZE_MAX;
  // JTAG: the last capture found the channel's TCK half in reset; an overrun event was
  // raised since the last executed access or reset.
  bool cap_in_reset_ = false, ovr_raised_ = false;
  // The request channel's two-phase (toggle) handshake, as far as the harness can bound
  // it from the pins: launched (req changes); served (ack changes on the access edge;
  // seen in TCK within 3 rising edges, one for the synchronizers' extra cycle); idle, the
  // channel free again. There is no return phase. A held JTAG event is not timed while
  // the handshake is under way.
  enum { kHsIdle, kHsLaunched, kHsServed };
  int hs_phase_ = kHsIdle, hs_count_ = 0;
  void hs_service() {
    hs_phase_ = kHsServed;
    hs_count_ = 0;
  }
  // CS_n high time.
  uint64_t clk_rises_ = 0, rise_clk_ = 0, resets_at_rise_ = 0;
  bool have_rise_ = false;
  int csh_min_clocks_ = -1;
  uint64_t csh_at_min_ = 0, spi_frames_ = 0, spi_refused_ = 0, spi_maybe_ = 0;
  // Break latency.
  uint64_t hit_edge_ = 0, wp_halts_ = 0;
  bool prev_break_ = false;
  int break_latency_worst_ = 0;
};

}  // namespace iwtop
