// iw_halt_ctrl against the reference model (iw::HaltCtrlModel), through the unit's
// ports, at the build's NUM_WP: random fires with random actions, ext_halt_i samples,
// MON_EN, DBGRQ, DBGACK and INTDIS, and W1C clears of every cause and MON bit (also on
// the edge of their event). Before every edge the combinational outputs about that edge
// (halt start, capture, release, recorded hits, EXT capture event) are compared; after
// it every flop output (break_o, freeze_o, dbgack_o, intdis_o, monitor_irq_o, trig_o,
// the cause and MON bits, halted).
#include <memory>

#include "Viw_halt_ctrl.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "iw_unit_clock.h"
#include "verilated.h"

#ifndef IW_NUM_WP
#error "IW_NUM_WP: the NUM_WP of the build (test.mk)"
#endif

namespace {

namespace reg = iw::reg;
constexpr uint64_t kClkPeriodPs = 2000;

class Bench {
 public:
  Bench(int argc, char** argv) : args_(argc, argv), rng_(args_.num("seed", 1)), check_("halt_ctrl"), sched_(rng_) {
    ctx_.commandArgs(argc, argv);
    ctx_.randSeed(int(args_.num("seed", 1)));
    dut_ = std::make_unique<Viw_halt_ctrl>(&ctx_);
    num_wp_ = IW_NUM_WP;
    model_ = iw::HaltCtrlModel(num_wp_);
    sched_.add_clock(kClkPeriodPs, rng_.range(1, kClkPeriodPs - 1));
  }

  int run() {
    const uint64_t cycles = args_.num("cycles", 50000);
    iw::Watchdog dog(check_, cycles * 3 + 100);
    std::printf("halt_ctrl: NUM_WP=%d seed %llu\n", num_wp_, (unsigned long long)args_.num("seed", 1));
    drive_idle();
    iw::assert_power_on_reset(*dut_);
    model_.reset();
    check_flops("power-on reset");
    const uint64_t reset_at = rng_.range(cycles / 4, cycles * 3 / 4);
    iw::UnitClockHooks hooks;
    hooks.idle = [this] { drive_idle(); };
    hooks.rising = [this] {
      model_.step(in_);
      check_flops("after the edge");
    };
    hooks.mid_reset = [this] {
      model_.reset();
      check_flops("reset mid-traffic");
      ++cov_mid_reset_;
    };
    hooks.cycle = [this] {
      next_inputs();
      check_decisions();
    };
    iw::run_unit_clock(ctx_, *dut_, sched_, check_, dog, cycles, 3, reset_at, hooks);
    dut_->final();
    report();
    return check_.finish();
  }

 private:
  void drive_idle() {
    in_ = iw::HaltInputs{};
    apply();
  }
  void apply() {
    uint32_t actions = 0;
    for (int n = 0; n < num_wp_; ++n) actions |= uint32_t(in_.action[n] & 3) << (2 * n);
    dut_->wp_fire_s1_i = in_.fire;
    dut_->wp_action_i = actions;
    dut_->bs_ext_halt_s1_i = in_.ext_s1;
    dut_->dr_ctrl_q_i = ctrl_q_;
    dut_->dr_ctrl_d_i = in_.ctrl_d;
    dut_->dr_wp_cause_clr_i = in_.wp_clr;
    dut_->dr_req_cause_clr_i = in_.req_clr;
    dut_->dr_ext_cause_clr_i = in_.ext_clr;
    dut_->dr_mon_clr_i = in_.mon_clr;
  }

  void next_inputs() {
    const uint32_t wp_bits = (1u << num_wp_) - 1u;
    // Control: the flop value (MON_EN) is the last edge's next value, as in the system.
    ctrl_q_ = ctrl_d_;
    if (rng_.chance(0.03)) {
      ctrl_d_ = uint32_t(rng_.bits(6)) & ~reg::kCtrlDbgrq;
      if (rng_.chance(0.25)) ctrl_d_ |= reg::kCtrlDbgrq;
    }
    in_ = iw::HaltInputs{};
    in_.ctrl_d = ctrl_d_;
    in_.mon_en = (ctrl_q_ & reg::kCtrlMonEn) != 0;
    for (int n = 0; n < num_wp_; ++n) {
      if (rng_.chance(0.15)) in_.fire |= 1u << n;
      in_.action[n] = actions_[n];
      if (rng_.chance(0.02)) actions_[n] = int(rng_.range(0, 3));
    }
    // ext_halt_i: short pulses and, now and then, held for a while.
    if (ext_hold_ > 0) --ext_hold_;
    else if (rng_.chance(0.005)) ext_hold_ = int(rng_.range(1, rng_.chance(0.2) ? 30 : 2));
    in_.ext_s1 = ext_hold_ > 0;
    // Clears: while something is set, often all ones, else random bits.
    bool any = model_.halted() || model_.mon() != 0;
    if (any && rng_.chance(0.15)) {
      bool all = rng_.chance(0.6);
      in_.wp_clr = all ? wp_bits : uint32_t(rng_.bits(3)) & wp_bits;
      in_.mon_clr = all ? wp_bits : uint32_t(rng_.bits(3)) & wp_bits;
      in_.req_clr = all || rng_.chance(0.5);
      in_.ext_clr = all || rng_.chance(0.5);
    }
    apply();
    dut_->eval();
  }

  void check_decisions() {
    iw::HaltEdge e = model_.decide(in_);
    bool ok = dut_->hc_halt_rise_o == e.halt_start && dut_->hc_capture_o == e.capture &&
              dut_->hc_release_o == e.release && dut_->hc_hit_o == e.hit && dut_->hc_ext_hit_o == e.ext_hit;
    IW_CHECK(check_, ok,
             "before the edge: halt_start %d capture %d release %d hit 0x%X ext_hit %d; expected %d %d %d 0x%X %d "
             "(fire 0x%X ext %d mon_en %d halted %d)",
             dut_->hc_halt_rise_o, dut_->hc_capture_o, dut_->hc_release_o, dut_->hc_hit_o, dut_->hc_ext_hit_o,
             e.halt_start, e.capture, e.release, e.hit, e.ext_hit, in_.fire, in_.ext_s1, in_.mon_en,
             model_.halted());
    // Figures for the plan's cover points, from the model's view of this edge.
    for (int n = 0; n < num_wp_; ++n)
      if ((e.fired >> n) & 1u) ++cov_action_[in_.action[n] & 3][in_.mon_en ? 1 : 0];
    if (in_.ext_s1 && model_.halted()) ++cov_ext_while_halted_;
    if (in_.ext_s1 && in_.ext_clr) ++cov_ext_clear_loses_;
    if (in_.ext_s1 && !model_.halted()) ++cov_ext_halt_;
    if (model_.halted() && in_.fire) ++cov_fire_while_halted_;
    if (e.halt_start) ++cov_halt_starts_;
  }

  void check_flops(const char* when) {
    const uint32_t wp_bits = (1u << num_wp_) - 1u;
    bool ok = dut_->break_o == model_.brk() && dut_->freeze_o == model_.freeze() &&
              dut_->dbgack_o == model_.dbgack() && dut_->intdis_o == model_.intdis() &&
              dut_->monitor_irq_o == model_.monitor_irq() && (dut_->trig_o & wp_bits) == model_.trig() &&
              (dut_->hc_wp_cause_o & wp_bits) == model_.wp_cause() && dut_->hc_req_cause_o == model_.req() &&
              dut_->hc_ext_cause_o == model_.ext() && (dut_->hc_mon_event_o & wp_bits) == model_.mon() &&
              dut_->hc_halted_o == model_.halted();
    IW_CHECK(check_, ok,
             "%s: break %d freeze %d dbgack %d intdis %d irq %d trig 0x%X wp 0x%X req %d ext %d mon 0x%X halted %d; "
             "model %d %d %d %d %d 0x%X 0x%X %d %d 0x%X %d",
             when, dut_->break_o, dut_->freeze_o, dut_->dbgack_o, dut_->intdis_o, dut_->monitor_irq_o, dut_->trig_o,
             dut_->hc_wp_cause_o, dut_->hc_req_cause_o, dut_->hc_ext_cause_o, dut_->hc_mon_event_o,
             dut_->hc_halted_o, model_.brk(), model_.freeze(), model_.dbgack(), model_.intdis(),
             model_.monitor_irq(), model_.trig(), model_.wp_cause(), model_.req(), model_.ext(), model_.mon(),
             model_.halted());
    if (model_.trig()) ++cov_trig_;
  }

  void report() {
    std::printf("INFO halt_ctrl fires by action 00/01/10/11 with MON_EN 0: %llu/%llu/%llu/%llu, with MON_EN 1: "
                "%llu/%llu/%llu/%llu\n",
                (unsigned long long)cov_action_[0][0], (unsigned long long)cov_action_[1][0],
                (unsigned long long)cov_action_[2][0], (unsigned long long)cov_action_[3][0],
                (unsigned long long)cov_action_[0][1], (unsigned long long)cov_action_[1][1],
                (unsigned long long)cov_action_[2][1], (unsigned long long)cov_action_[3][1]);
    std::printf("INFO halt_ctrl: %llu halt starts, %llu ext_halt_i halts, %llu while halted, %llu EXT clears "
                "against the pin, %llu fires while halted, %llu trig_o clocks\n",
                (unsigned long long)cov_halt_starts_, (unsigned long long)cov_ext_halt_,
                (unsigned long long)cov_ext_while_halted_, (unsigned long long)cov_ext_clear_loses_,
                (unsigned long long)cov_fire_while_halted_, (unsigned long long)cov_trig_);
    for (int a = 0; a < 4; ++a)
      for (int m = 0; m < 2; ++m)
        IW_CHECK(check_, cov_action_[a][m] > 0, "cover point not reached: a fire with ACTION %d and MON_EN %d", a, m);
    IW_CHECK(check_, cov_ext_halt_ && cov_ext_while_halted_ && cov_ext_clear_loses_ && cov_fire_while_halted_ &&
                         cov_trig_ && cov_mid_reset_,
             "cover point not reached: ext halt %llu, ext while halted %llu, EXT clear against the pin %llu, fire "
             "while halted %llu, trig %llu, reset %llu",
             (unsigned long long)cov_ext_halt_, (unsigned long long)cov_ext_while_halted_,
             (unsigned long long)cov_ext_clear_loses_, (unsigned long long)cov_fire_while_halted_,
             (unsigned long long)cov_trig_, (unsigned long long)cov_mid_reset_);
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker check_;
  iw::Scheduler sched_;
  VerilatedContext ctx_;
  std::unique_ptr<Viw_halt_ctrl> dut_;
  int num_wp_ = 2;
  iw::HaltCtrlModel model_;
  iw::HaltInputs in_;
  uint32_t ctrl_q_ = 0, ctrl_d_ = 0;
  int actions_[3] = {0, 1, 2};
  int ext_hold_ = 0;
  uint64_t cov_action_[4][2] = {}, cov_ext_while_halted_ = 0, cov_ext_clear_loses_ = 0, cov_ext_halt_ = 0;
  uint64_t cov_fire_while_halted_ = 0, cov_halt_starts_ = 0, cov_trig_ = 0, cov_mid_reset_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
