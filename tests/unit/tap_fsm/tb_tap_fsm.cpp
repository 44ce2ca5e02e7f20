// Unit test of iw_tap_fsm against a state-graph model of the IEEE 1149.1 TAP
// controller written from the specification ("TAP controller"): every transition,
// five TMS-high edges from each state, asynchronous TRST_n in each state, random walks.
#include <cstdio>
#include <memory>
#include <vector>

#include "Viw_tap_fsm.h"
#include "Viw_tap_fsm___024root.h"
#include "iw_sim.h"
#include "iw_tap.h"
#include "verilated.h"

namespace {

using namespace iw::tap;

const char* state_name(int s) {
  static const char* names[16] = {"Exit2-DR", "Exit1-DR",  "Shift-DR",   "Pause-DR",
                                  "Select-IR", "Update-DR", "Capture-DR", "Select-DR",
                                  "Exit2-IR", "Exit1-IR",  "Shift-IR",   "Pause-IR",
                                  "Run-Test/Idle", "Update-IR", "Capture-IR", "Test-Logic-Reset"};
  return (s >= 0 && s < 16) ? names[s] : "?";
}

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        checker_("tap_fsm"),
        watchdog_(checker_, args_.num("watchdog", 10000000)),
        sched_(rng_),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    // A failed bound assertion is counted at the end instead of aborting the run, so
    // the model's own messages about the same cycle are printed too.
    ctx_->fatalOnError(false);
    top_.reset(new Viw_tap_fsm(ctx_.get()));
    // +trst_short: TRST_n pulses may also fall wholly between two rising TCK edges.
    trst_short_ = args_.num("trst_short", 0) != 0;
    uint64_t period = args_.num("tck_ps", 20000);
    tck_ = sched_.add_clock(period, rng_.range(1, period - 1));
    top_->tck_i = 0;
    top_->trst_ni = 1;
    top_->tms_i = 1;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  int state_flop() const { return top_->rootp->iw_tap_fsm__DOT__tf_state_q & 0xF; }

  // Decode outputs against the model state; the state flop against the model.
  void check(const char* where) {
    checker_.set_time(sched_.now());
    ctx_->time(sched_.now());
    if (model_ < 0) return;
    int got = state_flop();
    IW_CHECK(checker_, got == model_, "%s: state %s (0x%X), model %s (0x%X)", where,
             state_name(got), got, state_name(model_), model_);
    struct {
      const char* name;
      int value;
      int state;
    } decodes[] = {
        {"tf_reset_o", top_->tf_reset_o, kReset},
        {"tf_capture_dr_o", top_->tf_capture_dr_o, kCaptureDr},
        {"tf_shift_dr_o", top_->tf_shift_dr_o, kShiftDr},
        {"tf_update_dr_o", top_->tf_update_dr_o, kUpdateDr},
        {"tf_capture_ir_o", top_->tf_capture_ir_o, kCaptureIr},
        {"tf_shift_ir_o", top_->tf_shift_ir_o, kShiftIr},
        {"tf_update_ir_o", top_->tf_update_ir_o, kUpdateIr},
    };
    for (auto& d : decodes)
      IW_CHECK(checker_, d.value == (model_ == d.state ? 1 : 0), "%s: %s = %d in model state %s",
               where, d.name, d.value, state_name(model_));
  }

  // Advances the scheduler to the next edge of TCK.
  iw::Scheduler::Edge next_edge() {
    iw::Scheduler::Edge edge;
    if (!sched_.next(edge)) checker_.fail("TCK stopped");
    return edge;
  }

  // Asynchronous TRST_n assertion between edges: no TCK edge is given.
  void assert_trst() {
    top_->trst_ni = 0;
    top_->eval();
    model_ = kReset;
    check("TRST_n asserted");
    IW_CHECK(checker_, top_->tf_reset_o == 1, "TRST_n asserted without an edge: tf_reset_o = %d",
             top_->tf_reset_o);
  }
  void release_trst() {
    top_->trst_ni = 1;
    top_->eval();
    check("TRST_n released");
  }

  // One TCK cycle with TCK low on entry and exit: TMS set after the falling edge,
  // sampled on the rising edge. trst_at: 0 none, 1 before the rising edge (TCK low),
  // 2 after the rising edge (TCK high).
  void cycle(int tms, int trst_at = 0) {
    watchdog_.tick();
    top_->tms_i = tms;
    top_->eval();
    check("TMS changed");
    if (trst_at == 1) assert_trst();
    iw::Scheduler::Edge e = next_edge();
    if (!e.rising) checker_.fail("edge order: expected rising");
    int from = model_;
    top_->tck_i = 1;
    top_->eval();
    if (model_ >= 0 && top_->trst_ni) {
      model_ = iw::tap::next(from, tms);
      arc_hit_[from][tms] = true;
    }
    check("rising TCK");
    if (trst_at == 2) assert_trst();
    e = next_edge();
    if (e.rising) checker_.fail("edge order: expected falling");
    top_->tck_i = 0;
    top_->eval();
    check("falling TCK");
  }

  void go_to(int target) {
    for (int tms : iw::tap::path(model_, target)) cycle(tms);
    IW_CHECK(checker_, model_ == target, "navigation to %s ended in %s", state_name(target),
             state_name(model_));
  }

  int run() {
    // Random initial state: the model starts from the flop's value, then five
    // TMS-high edges must reach Test-Logic-Reset whatever it was.
    int initial = state_flop();
    std::printf("initial state %s (0x%X)\n", state_name(initial), initial);
    model_ = initial;
    check("initial");
    for (int i = 0; i < 5; ++i) cycle(1);
    IW_CHECK(checker_, state_flop() == kReset, "five TMS-high edges from the initial state %s end in %s",
             state_name(initial), state_name(state_flop()));

    // Every transition, directed: reach the state, apply TMS, compare.
    for (int s = 0; s < 16; ++s)
      for (int tms = 0; tms < 2; ++tms) {
        go_to(s);
        cycle(tms);
        IW_CHECK(checker_, state_flop() == iw::tap::next(s, tms), "arc %s --TMS=%d--> %s, got %s",
                 state_name(s), tms, state_name(iw::tap::next(s, tms)), state_name(state_flop()));
      }

    // Five TMS-high edges from each state end in Test-Logic-Reset.
    for (int s = 0; s < 16; ++s) {
      go_to(s);
      for (int i = 0; i < 5; ++i) cycle(1);
      bool ok = state_flop() == kReset && top_->tf_reset_o;
      IW_CHECK(checker_, ok, "five TMS-high edges from %s end in %s", state_name(s),
               state_name(state_flop()));
      if (ok) tms_reset_from_[s] = true;
    }

    // TRST_n in every state, with TCK low and with TCK high, held over a few edges.
    for (int s = 0; s < 16; ++s)
      for (int phase = 1; phase <= 2; ++phase) {
        go_to(s);
        cycle((int)rng_.bits(1), phase);
        bool ok = state_flop() == kReset && top_->tf_reset_o;
        int hold = (int)rng_.range(0, 3);
        if (phase == 2 && hold == 0 && !trst_short_) hold = 1;  // span a rising edge
        for (int i = 0; i < hold; ++i) cycle((int)rng_.bits(1));
        ok = ok && state_flop() == kReset;
        IW_CHECK(checker_, ok, "TRST_n held low from %s: state %s", state_name(s),
                 state_name(state_flop()));
        top_->tms_i = 1;
        release_trst();
        if (ok) trst_from_[s] = true;
      }

    // Random TMS walk with occasional asynchronous TRST_n pulses.
    uint64_t cycles = args_.num("cycles", 20000);
    double bias = args_.real("tms_bias", 0.5);
    double trst_rate = args_.real("trst_rate", 0.002);
    double p_one = bias;
    for (uint64_t i = 0; i < cycles && !watchdog_.expired(); ++i) {
      if (rng_.chance(0.02)) p_one = rng_.chance(0.5) ? bias : rng_.range(5, 95) / 100.0;
      int trst_at = rng_.chance(trst_rate) ? (int)rng_.range(1, 2) : 0;
      int was = model_;
      cycle(rng_.chance(p_one) ? 1 : 0, trst_at);
      if (trst_at) {
        trst_from_[was] = true;
        int hold = (int)rng_.range(0, 2);
        if (trst_at == 2 && hold == 0 && !trst_short_) hold = 1;
        for (int k = 0; k < hold; ++k) cycle((int)rng_.bits(1));
        top_->tms_i = 1;
        release_trst();
      }
    }

    int arcs = 0, resets = 0, trsts = 0;
    for (int s = 0; s < 16; ++s) {
      arcs += arc_hit_[s][0] + arc_hit_[s][1];
      resets += tms_reset_from_[s];
      trsts += trst_from_[s];
    }
    std::printf("MEASURE tap_arcs_covered=%d/32\n", arcs);
    std::printf("MEASURE tap_tms_reset_from=%d/16\n", resets);
    std::printf("MEASURE tap_trst_from=%d/16\n", trsts);
    IW_CHECK(checker_, arcs == 32, "cover tap_every_arc: %d of 32 arcs", arcs);
    IW_CHECK(checker_, resets == 16, "cover tap_tms_reset_from_each: %d of 16 states", resets);
    IW_CHECK(checker_, trsts == 16, "cover TRST_n from each state: %d of 16 states", trsts);
    IW_CHECK(checker_, !ctx_->gotError(), "a bound checker assertion failed (see above)");
    return checker_.finish();
  }

 private:
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker checker_;
  iw::Watchdog watchdog_;
  iw::Scheduler sched_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Viw_tap_fsm> top_;
  int tck_ = 0;
  bool trst_short_ = false;
  int model_ = -1;
  bool arc_hit_[16][2] = {};
  bool tms_reset_from_[16] = {};
  bool trst_from_[16] = {};
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  Bench bench(argc, argv);
  return bench.run();
}
