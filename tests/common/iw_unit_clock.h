// The clk_i loop of a unit bench with an active-low asynchronous reset: the power-on
// reset as a falling edge of rst_ni, its release between clock edges, and one reset in
// the middle of traffic, held for three falling clk_i edges.
#pragma once

#include <cstdint>
#include <functional>

#include "iw_sim.h"
#include "verilated.h"

namespace iw {

// rst_ni asserted as a falling edge (1, then 0) with clk_i low, as a reset driver does.
template <class Dut>
void assert_power_on_reset(Dut& dut) {
  dut.clk_i = 0;
  dut.rst_ni = 1;
  dut.eval();
  dut.rst_ni = 0;
  dut.eval();
}

struct UnitClockHooks {
  std::function<void()> idle;       // inputs to their idle values, while in reset
  std::function<void()> rising;     // after a rising clk_i edge out of reset
  std::function<void()> mid_reset;  // the model's reset and its checks, at the mid reset
  std::function<void()> cycle;      // after a falling clk_i edge out of reset
};

// Runs the scheduler's clk_i until `cycles` falling edges or the watchdog: rst_ni is
// released on falling edge `release_fall` and again three falling edges after
// `reset_at`, where it is asserted, always away from the rising edge.
template <class Dut>
void run_unit_clock(VerilatedContext& ctx, Dut& dut, Scheduler& sched, Checker& check,
                    Watchdog& dog, uint64_t cycles, uint64_t release_fall, uint64_t reset_at,
                    const UnitClockHooks& hooks) {
  uint64_t falls = 0;
  Scheduler::Edge edge;
  while (sched.next(edge) && dog.tick()) {
    ctx.time(sched.now());
    check.set_time(sched.now());
    if (edge.rising) {
      dut.clk_i = 1;
      dut.eval();
      if (dut.rst_ni) hooks.rising();
      continue;
    }
    dut.clk_i = 0;
    dut.eval();
    ++falls;
    if (falls == release_fall) {
      dut.rst_ni = 1;
      dut.eval();
    }
    if (falls == reset_at) {
      dut.rst_ni = 0;
      dut.eval();
      hooks.mid_reset();
    }
    if (falls == reset_at + 3) {
      dut.rst_ni = 1;
      dut.eval();
    }
    if (!dut.rst_ni) {
      hooks.idle();
      dut.eval();
      continue;
    }
    hooks.cycle();
    if (falls >= cycles) break;
  }
}

}  // namespace iw
