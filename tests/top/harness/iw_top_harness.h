// Top-level harness for imp_watch: clocks on the picosecond scheduler, JTAG and SPI
// masters, a sequencer bus and a mailbox chip, and a scoreboard that steps the C++
// reference model on every clk_i rising edge. The model is aligned on the arbitrated
// access seen at the register file's port; every access must carry the record that a
// host sent, once, within the specification's 4-clock budget; outputs, JTAG captures and
// SPI responses are compared against the model and the specification's layouts.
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

class Harness {
 public:
  Harness(int argc, char** argv, const std::string& name)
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
    jtag.on_capture_dr = [this](int reg, bool idle) { on_capture(reg, idle); };
    jtag.on_update = [this](const iw::JtagDriver::UpdateEvent& ev) { on_update(ev); };
    spi.on_cs_fall = [this](const iw::SpiDriver::Frame& f) { on_cs_fall(f); };
    spi.on_cs_rise = [this](const iw::SpiDriver::Frame& f) { on_cs_rise(f); };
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
  iw::SpiDriver::Timing spi_timing() {
    iw::SpiDriver::Timing t;
    t.gap_ps = rng.chance(0.3) ? kCshMinPs : kCshMinPs + rng.range(0, 20000);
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

  // Prints the measured figures and the verdict; returns the exit code.
  int finish() {
    run_cycles(kEventWindow + 2);
    for (const auto& e : exp_acc_)
      chk.fail("access 0x%010llX never reached the register file", (unsigned long long)e.rec);
    for (const auto& e : exp_ev_) chk.fail("%s event never happened", event_name(e.kind));
    IW_CHECK(chk, accesses_ > 0, "no register access was observed");
    std::printf("MEASURE landing_worst=%d\n", landing_worst_);
    std::printf("MEASURE accesses=%llu\n", (unsigned long long)accesses_);
    int rc = chk.finish();
    return rc;
  }

  // ---- Test hooks --------------------------------------------------------------------
  // Called after each clk_i rising edge (model stepped and compared) to drive the next
  // bus cycle and chip inputs; defaults: a random bus that stalls while break_o is 1,
  // and an idle mailbox chip.
  std::function<void(iw::BusPins&)> bus_gen;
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
  };
  struct ExpEvent {
    int kind;
    uint64_t ev_cyc;
  };

  uint64_t jitter(uint64_t period) { return period * args.num("jitter_pct", 0) / 200; }

  void power_up() {
    // Pins at 1 first, so that the falls of rst_ni and TRST_n are edges the RTL sees.
    top_->clk_i = 0;
    top_->rst_ni = 1;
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
  void reset_pulse_release_after(uint64_t ps) {
    timers.after(ps, [this] { set_rst(true); });
  }
  void set_rst(bool level) {
    rst_n_ = level;
    if (!level) {
      release_edges_ = 0;
      exp_acc_.clear();
      exp_ev_.clear();
      jtag_rsp_ = 0;
      spi_prev_rsp_ = 0;
      spi_prev_pending_ = false;
      if (spi.in_frame()) spi_reset_in_frame_ = true;
      ++resets_;
    }
    apply_async_pins();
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
      jtag.pre_edge(e, top_->tdo_o, top_->tdo_oe_o);
      top_->tck_i = e.rising;
      top_->eval();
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
    top_->clk_i = 1;
    top_->eval();
    ++cyc_;
    wd.tick();
    bool reset_edge = in_reset();
    if (rst_n_ && release_edges_ < 2) ++release_edges_;
    if (reset_edge) {
      model.reset();
      ++reset_edges_;
      if (reset_edges_ > 2 && (acc.valid || ev.jtag_len || ev.jtag_overrun || ev.spi_frame || ev.spi_busy))
        chk.fail("register access or event at the register file during reset");
    } else {
      uint32_t rdata = model.step(acc, pins, chip_pins, ev);
      score_access(acc, rdata);
      score_events(ev);
    }
    expire();
    if (reset_edges_ >= 2) compare_outputs();
    if (on_cycle) on_cycle();
    if (bus_gen) {
      bus_gen(bus);
    } else {
      bus.valid = !top_->break_o && rng.chance(0.5);
      bus.addr = (uint32_t)rng.bits(32);
      bus.data = (uint32_t)rng.bits(32);
      bus.ctrl = (uint32_t)rng.bits(5);
      bus.ext = (uint32_t)rng.bits(3);
    }
    if (chip_gen) chip_gen(chip);
    apply_sys_pins();
    top_->eval();
  }

  void compare_outputs() {
    iw::ModelOutputs m = model.outputs();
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
      if (it->jtag) {
        jtag_rsp_ = rsp;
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
      if (it == exp_ev_.end()) {
        chk.fail("unexpected %s event pulse", event_name(k));
        continue;
      }
      chk.count_check();
      exp_ev_.erase(it);
    }
  }
  void expire() {
    for (auto it = exp_acc_.begin(); it != exp_acc_.end();) {
      if (cyc_ - it->ev_cyc > (uint64_t)kLandingBudget) {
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
      if (cyc_ - it->ev_cyc > (uint64_t)event_window) {
        chk.fail("%s event not seen within %d clocks", event_name(it->kind), event_window);
        it = exp_ev_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // ---- JTAG scoreboard ---------------------------------------------------------------
  void on_capture(int reg, bool idle_before) {
    (void)reg;
    (void)idle_before;
    cap_rsp_ = jtag_rsp_;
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
        if (ev.count != iw::jtag::kSelLen) expect_event(kEvJtagLen);
        break;
      case J::kIdcode: check_tdo("IDCODE", lsb_bits(kIdcode, 32), ev); break;
      case J::kBypass: check_tdo("BYPASS", lsb_bits(0, 1), ev); break;
      case J::kOneBit: check_tdo("one-bit chain", lsb_bits(0, 1), ev); break;
      case J::kDebug: on_debug_update(ev); break;
      default: break;
    }
  }
  void on_debug_update(const iw::JtagDriver::UpdateEvent& ev) {
    bool must_be_ready = ev.idle_before && rated_ && sched.period(clk_id) == kClkPs;
    bool ready;
    if (ev.tdo.size() > 37)
      ready = ev.tdo[37];
    else
      ready = true;  // not seen; only checked when Run-Test/Idle came before
    if (must_be_ready && ev.tdo.size() > 37)
      IW_CHECK(chk, ready, "debug-chain capture READY=0 after a pass through Run-Test/Idle");
    if (ev.tdo.size() > 37 || must_be_ready) {
      uint64_t cap = ready ? (uint64_t(1) << 37) | cap_rsp_ : 0;
      check_tdo("debug-chain", lsb_bits(cap, 38), ev);
    }
    ++debug_updates_;
    last_jtag_update_cyc = cyc_;
    if (ev.count == iw::jtag::kDebugLen) {
      if (ready)
        exp_acc_.push_back({lsb_value(ev.tdi, ev.tdi.size() - 38, 38), cyc_, true, -1});
      else
        expect_event(kEvJtagOverrun);
    } else {
      expect_event(kEvJtagLen);
    }
  }
  void expect_event(int kind) { exp_ev_.push_back({kind, cyc_}); }

  // ---- SPI scoreboard ----------------------------------------------------------------
  void on_cs_fall(const iw::SpiDriver::Frame& f) {
    if (trace_) std::printf("TRACE %llu cs_fall frame %d\n", (unsigned long long)sched.now(), f.id);
    IW_CHECK(chk, !spi_prev_pending_, "SPI frame started before the previous frame's access");
    frame_rsp_ = spi_prev_rsp_;
    frame_skip_miso_ = spi_skip_miso_;
    spi_skip_miso_ = false;
    spi_reset_in_frame_ = in_reset();
  }
  void on_cs_rise(const iw::SpiDriver::Frame& f) {
    if (trace_) std::printf("TRACE %llu cs_rise frame %d bits %zu\n", (unsigned long long)sched.now(), f.id, f.mosi.size());
    if (!spi_reset_in_frame_ && !frame_skip_miso_) {
      for (size_t i = 0; i < f.miso.size(); ++i) {
        bool want = i < 40 && ((frame_rsp_ >> (39 - i)) & 1);
        if (f.miso[i] != want) {
          chk.fail("SPI frame %d: MISO bit %zu is %d, expected response 0x%010llX", f.id, i,
                   (int)f.miso[i], (unsigned long long)frame_rsp_);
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
    bool valid = f.mosi.size() == 40 && !f.mosi[0] && !f.mosi[1] && !spi_reset_in_frame_;
    uint64_t word = iw::SpiDriver::word(f.mosi);
    if (!valid) {
      expect_event(kEvSpiFrame);
      spi_prev_rsp_ = uint64_t(1) << kSpiErrorBit;
    } else if (f.tag & kTagExpectBusy) {
      expect_event(kEvSpiBusy);
      spi_prev_rsp_ = uint64_t(1) << kSpiBusyBit;
    } else {
      exp_acc_.push_back({word & ((uint64_t(1) << 38) - 1), cyc_, false, f.id});
      spi_prev_pending_ = true;
    }
    spi_reset_in_frame_ = false;
  }

  Vtb_top* top_ = nullptr;
  bool rated_ = true;
  bool trace_ = false;
  bool stopped_ = false;
  bool rst_n_ = true;
  int release_edges_ = 0;
  uint64_t reset_edges_ = 0;
  uint64_t resets_ = 0;
  uint64_t cyc_ = 0;
  std::deque<ExpAccess> exp_acc_;
  std::deque<ExpEvent> exp_ev_;
  uint64_t jtag_rsp_ = 0, cap_rsp_ = 0;
  uint64_t spi_prev_rsp_ = 0, frame_rsp_ = 0;
  bool spi_prev_pending_ = false;
  bool spi_reset_in_frame_ = false;
  bool spi_skip_miso_ = false, frame_skip_miso_ = false;
  uint64_t debug_updates_ = 0;
};

}  // namespace iwtop
