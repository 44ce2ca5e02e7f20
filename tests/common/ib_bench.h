// Pin-level bench for a block with imp_bscan's pins: TCK, TMS, TDI and TRST_n from the
// JTAG driver on the picosecond scheduler, the core and pad inputs from the test, a
// bidirectional pad model that feeds each driven pin back to its input buffer, and the
// reference model (ib_model.h) stepped in lockstep on every TCK edge. After every edge
// and every input change the pins are compared with the model; after every falling
// edge tdo_oe_o, and tdo_o in Shift-IR and Shift-DR (where the pad drives it).
#pragma once

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ib_model.h"
#include "iw_jtag_driver.h"
#include "iw_sim.h"
#include "iw_tap.h"

namespace ib {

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
inline uint64_t mask_of(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

constexpr uint64_t kTckPs = 20000;  // 50 MHz, the rated TCK

template <class Top>
class Bench {
 public:
  // start() powers the block up; a bench with other clocks and resets sets its hooks
  // first.
  Bench(int argc, char** argv, const std::string& name, const Config& config,
        Host host = kStandalone)
      : args(argc, argv),
        rng(args.num("seed", 1)),
        chk(name),
        sched(rng),
        timers(sched),
        jtag(sched, timers, chk, args.num("tck_ps", kTckPs), args.num("tck_ps", kTckPs) / 20),
        cfg(config),
        model(config, host),
        ctx_(new VerilatedContext),
        wd_(chk, args.num("max_edges", 4000000)) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    dut = new Top(ctx_.get());
    std::string why;
    if (!cfg.validate(why)) chk.fail("bench configuration: %s", why.c_str());
    jtag.set_start_phase(rng.range(0, 5000));
    jtag.on_trst = [this]() {
      dut->trst_ni = 0;
      model.trst();
      ++trsts;
      settle("TRST_n asserted");
    };
  }
  void start() { power_up(); }
  ~Bench() {
    dut->final();
    delete dut;
  }

  // ---- Inputs ------------------------------------------------------------------------
  Inputs random_inputs() {
    Inputs in;
    in.pad_in = rng.bits(64) & mask_of(cfg.num_in);
    in.core_out = rng.bits(64) & mask_of(cfg.num_out);
    in.core_out_en = rng.bits(64) & mask_of(cfg.num_out_en);
    in.core_bidir_out = rng.bits(64) & mask_of(cfg.num_bidir);
    in.core_bidir_en = rng.bits(64) & mask_of(cfg.num_bidir);
    return in;
  }
  // New core values, input pins and board levels of the bidirectional pins.
  void set_inputs(const Inputs& in, uint64_t board) {
    in_ = in;
    board_ = board & mask_of(cfg.num_bidir);
    settle("inputs changed");
  }
  void randomize_inputs() { set_inputs(random_inputs(), rng.bits(64)); }
  const Inputs& inputs() const { return in_; }
  uint64_t board() const { return board_; }

  // ---- JTAG --------------------------------------------------------------------------
  // Runs the scheduler until the driver's queue is done.
  bool run() {
    while (!jtag.idle()) {
      if (wd_.expired() || stopped_) return false;
      step();
    }
    return true;
  }
  // An IR scan, run at once; checks that Capture-IR loaded 0b0001.
  void ir(uint32_t opcode, int end_state = iw::tap::kRunIdle) {
    int id = jtag.ir_scan(opcode, kIrLen, end_state);
    run();
    const auto& s = jtag.scan(id);
    uint64_t cap = lsb_value(s.tdo, 0, kIrLen);
    IW_CHECK(chk, s.tdo.size() == size_t(kIrLen) && cap == kIrCapture,
             "IR scan of 0x%X: Capture-IR shifted out 0x%llX, expected 0x%X", opcode,
             (unsigned long long)cap, kIrCapture);
  }
  // A DR scan, run at once; returns the bits seen on TDO.
  std::vector<bool> dr(const std::vector<bool>& bits, int end_state = iw::tap::kRunIdle,
                       int pause_at = -1) {
    int id = jtag.dr_scan(bits, end_state, pause_at, 3 * kTckPs);
    run();
    ++dr_scans;
    return jtag.scan(id).tdo;
  }
  // Length of the register now between TDI and TDO: 300 zeros, a one, 300 zeros; the
  // one comes out after as many bits as the register is long. -1 when it never does.
  int measure_length() {
    std::vector<bool> bits(601, false);
    bits[300] = true;
    std::vector<bool> out = dr(bits);
    for (size_t i = 300; i < out.size(); ++i)
      if (out[i]) return int(i - 300);
    return -1;
  }
  void tms_reset() {
    jtag.tms_bits(std::vector<bool>(5, true));
    run();
  }
  void trst_pulse() {
    jtag.trst_pulse(rng.range(1000, 9000), rng.range(2000, 30000));
    run();
  }
  // Runs the scheduler while busy() holds (timers of the test pending, for example).
  bool run_while(const std::function<bool()>& busy) {
    while (busy()) {
      if (wd_.expired() || stopped_) return false;
      step();
    }
    return true;
  }
  // Runs the scheduler for ps (the bench's other clocks and timers; TCK as queued).
  void run_ps(uint64_t ps) {
    uint64_t end = sched.now() + ps;
    while (sched.now() < end && !wd_.expired() && !stopped_) step();
  }
  void idle(int n) {
    jtag.idle_cycles(n);
    run();
  }

  // ---- Checks ------------------------------------------------------------------------
  Pins dut_pins() const {
    Pins p;
    p.core_in = uint64_t(dut->core_in_o);
    p.pad_out = uint64_t(dut->pad_out_o);
    p.pad_out_en = uint64_t(dut->pad_out_en_o);
    p.core_bidir_in = uint64_t(dut->core_bidir_in_o);
    p.pad_bidir_out = uint64_t(dut->pad_bidir_out_o);
    p.pad_bidir_en = uint64_t(dut->pad_bidir_en_o);
    return p;
  }
  Pins model_pins() const { return model.pins(effective_inputs()); }
  // The inputs as the DUT sees them, the bidirectional pins fed back by the pad model.
  Inputs effective_inputs() const {
    Inputs in = in_;
    in.pad_bidir_in = pad_feedback(model.chain().pins(model.modes(), in_), board_, cfg.num_bidir);
    return in;
  }

  int finish() {
    IW_CHECK(chk, !wd_.expired(), "TCK edge watchdog expired");
    IW_CHECK(chk, !stopped_, "the run stopped early");
    IW_CHECK(chk, !ctx_->gotFinish(), "the simulation stopped ($finish or a failed assertion)");
    IW_CHECK(chk, ctx_->errorCount() == 0, "%d assertion failures in the bound checkers",
             int(ctx_->errorCount()));
    IW_CHECK(chk, tck_edges > 0, "no TCK edge was given");
    std::printf("MEASURE tck_edges=%llu dr_scans=%llu trst_pulses=%llu pin_compares=%llu\n",
                (unsigned long long)tck_edges, (unsigned long long)dr_scans,
                (unsigned long long)trsts, (unsigned long long)pin_compares);
    return chk.finish();
  }
  uint64_t now() const { return sched.now(); }

  iw::Args args;
  iw::Rng rng;
  iw::Checker chk;
  iw::Scheduler sched;
  iw::OneShotTimers timers;
  iw::JtagDriver jtag;
  Config cfg;
  Tap model;
  Top* dut = nullptr;
  uint64_t tck_edges = 0, dr_scans = 0, trsts = 0, pin_compares = 0;
  // Called after each rising and each falling TCK edge (after the model and the pins
  // were compared).
  std::function<void(bool rising)> on_tck;
  // Edges of the bench's other scheduler clocks; returns true when it took the edge.
  std::function<bool(const iw::Scheduler::Edge&)> on_other_edge;
  // Called in power-up with TRST_n low, before it is released.
  std::function<void()> during_reset;
  // TDO checks skipped because the model does not hold the register's contents.
  uint64_t tdo_unmodelled = 0;

 private:
  void write_inputs() {
    Inputs e = effective_inputs();
    dut->pad_in_i = e.pad_in;
    dut->core_out_i = e.core_out;
    dut->core_out_en_i = e.core_out_en;
    dut->core_bidir_out_i = e.core_bidir_out;
    dut->core_bidir_en_i = e.core_bidir_en;
    dut->pad_bidir_in_i = e.pad_bidir_in;
  }
  // Inputs (with the pad feedback of the model's pins) to the DUT, evaluated, compared.
  void settle(const char* where) {
    ctx_->time(sched.now());
    chk.set_time(sched.now());
    write_inputs();
    dut->eval();
    compare_pins(where);
  }
  void compare_pins(const char* where) {
    ++pin_compares;
    Pins want = model_pins(), got = dut_pins();
    IW_CHECK(chk, got == want, "%s (TAP state %X, IR 0x%X): pins %s, model %s", where,
             model.state(), model.ir(), got.str().c_str(), want.str().c_str());
  }
  void power_up() {
    // TRST_n falls with TCK low, TMS high, the inputs random: the asynchronous reset
    // reaches every TCK flop from the random initial state.
    in_ = random_inputs();
    board_ = rng.bits(64) & mask_of(cfg.num_bidir);
    dut->tck_i = 0;
    dut->tms_i = 1;
    dut->tdi_i = 0;
    dut->trst_ni = 1;
    write_inputs();
    dut->eval();
    dut->trst_ni = 0;
    jtag.force_trst(false);
    model.trst();
    settle("power-up TRST_n");
    if (during_reset) during_reset();
    dut->trst_ni = 1;
    jtag.force_trst(true);
    settle("power-up TRST_n released");
  }
  void step() {
    iw::Scheduler::Edge e;
    if (!sched.next(e)) {
      chk.fail("no clock is running");
      stopped_ = true;
      return;
    }
    ctx_->time(sched.now());
    chk.set_time(sched.now());
    if (e.clock == jtag.clock()) {
      wd_.tick();
      ++tck_edges;
      jtag.pre_edge(e, dut->tdo_o, dut->tdo_oe_o);
      bool trst_high = jtag.trst_n();
      if (e.rising) {
        // The driver may have set TMS and TDI when it restarted TCK: they reach the
        // pins before the edge.
        dut->tms_i = jtag.tms();
        dut->tdi_i = jtag.tdi();
        dut->eval();
        if (trst_high) model.rising(jtag.tms(), jtag.tdi(), effective_inputs());
        dut->tck_i = 1;
        settle("rising TCK");
      } else {
        if (trst_high) model.falling();
        dut->tck_i = 0;
        settle("falling TCK");
        IW_CHECK(chk, bool(dut->tdo_oe_o) == model.tdo_oe(),
                 "falling TCK in TAP state %X: tdo_oe_o %d, model %d", model.state(),
                 dut->tdo_oe_o, model.tdo_oe());
        if (model.tdo_oe() && !model.tdo_known()) ++tdo_unmodelled;
        if (model.tdo_oe() && model.tdo_known())
          IW_CHECK(chk, bool(dut->tdo_o) == model.tdo(),
                   "falling TCK in TAP state %X (IR 0x%X): tdo_o %d, model %d", model.state(),
                   model.ir(), dut->tdo_o, model.tdo());
      }
      if (on_tck) on_tck(e.rising);
      jtag.post_edge(e);
      dut->tms_i = jtag.tms();
      dut->tdi_i = jtag.tdi();
      dut->eval();
    } else if (on_other_edge && on_other_edge(e)) {
      // taken by the bench's hook
    } else if (timers.handle(e)) {
      if (jtag.pin_change_) {
        jtag.pin_change_ = false;
        dut->trst_ni = jtag.trst_n();
        settle("TRST_n changed");
      }
      dut->tms_i = jtag.tms();
      dut->tdi_i = jtag.tdi();
      dut->eval();
    }
    if (ctx_->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      stopped_ = true;
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  iw::Watchdog wd_;
  Inputs in_;
  uint64_t board_ = 0;
  bool stopped_ = false;
};

}  // namespace ib
