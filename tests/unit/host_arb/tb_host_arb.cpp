// Host arbiter unit test: random JTAG accesses and access windows against random SPI
// frames and commits, checked clock by clock against a model of the specification's
// host arbitration (doc/spec.rst, "Host arbitration" and "Units and their interfaces").
#include <memory>

#include "Viw_host_arb.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

struct Stimulus {
  bool js_valid = false;
  bool js_write = false;
  uint32_t js_addr = 0;
  uint32_t js_wdata = 0;
  bool js_active = false;
  bool sp_req = false;
  bool sp_write = false;
  uint32_t sp_addr = 0;
  uint32_t sp_wdata = 0;
  bool sp_active = false;
};

// JTAG side: the access window is the synchronized TAP window OR a request that has
// reached the system side; an access is a one-clock pulse inside the window.
class JtagSource {
 public:
  JtagSource(iw::Rng& rng, uint64_t max_on, uint64_t max_off)
      : rng_(rng), max_on_(max_on), max_off_(max_off) {
    remaining_ = rng_.range(0, max_off_);
  }
  void reset() {
    active_ = false;
    remaining_ = rng_.range(0, max_off_);
  }
  // Advances one clock and fills the JTAG half of the stimulus for that clock.
  void step(Stimulus& s, double p_access) {
    if (remaining_ == 0) {
      active_ = !active_;
      remaining_ = active_ ? rng_.range(1, max_on_) : rng_.range(1, max_off_);
    }
    --remaining_;
    s.js_active = active_;
    s.js_valid = active_ && rng_.chance(p_access);
    s.js_write = rng_.bits(1);
    s.js_addr = rng_.bits(5);
    s.js_wdata = rng_.bits(32);
  }

 private:
  iw::Rng& rng_;
  uint64_t max_on_;
  uint64_t max_off_;
  bool active_ = false;
  uint64_t remaining_ = 0;
};

// SPI side: a frame is a run of clocks with the synchronized CS_n low, then the first
// clock with it high is the commit clock, where a valid frame raises sp_req; then at
// least the synchronized CS_n high time of the specification's t_CSH minus one clock
// of synchronizer uncertainty passes before the next frame.
class SpiSource {
 public:
  SpiSource(iw::Rng& rng, uint64_t max_frame, uint64_t max_gap)
      : rng_(rng), max_frame_(max_frame), max_gap_(max_gap) {
    new_gap();
  }
  void reset() {
    phase_ = kGap;
    new_gap();
  }
  enum Phase { kGap, kActive, kCommit };
  Phase phase() const { return phase_; }
  bool committing_valid() const { return phase_ == kCommit && valid_; }
  void step(Stimulus& s, double p_invalid) {
    switch (phase_) {
      case kGap:
        if (remaining_ == 0) {
          phase_ = kActive;
          remaining_ = rng_.range(1, max_frame_);
          valid_ = !rng_.chance(p_invalid);
        }
        break;
      case kActive:
        if (remaining_ == 0) phase_ = kCommit;
        break;
      case kCommit:
        phase_ = kGap;
        new_gap();
        break;
    }
    if (phase_ != kCommit && remaining_ > 0) --remaining_;
    s.sp_active = phase_ == kActive;
    s.sp_req = phase_ == kCommit && valid_;
    s.sp_write = rng_.bits(1);
    s.sp_addr = rng_.bits(5);
    s.sp_wdata = rng_.bits(32);
  }

 private:
  void new_gap() {
    // Synchronized CS_n high lasts at least t_CSH (6 clocks) less one clock of
    // synchronizer uncertainty at each end; one clock of it is the commit clock.
    remaining_ = rng_.range(3, max_gap_);
  }
  iw::Rng& rng_;
  uint64_t max_frame_;
  uint64_t max_gap_;
  Phase phase_ = kGap;
  bool valid_ = false;
  uint64_t remaining_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  iw::Args args(argc, argv);
  const uint64_t seed = args.num("seed", 1);
  const uint64_t cycles = args.num("cycles", 200000);
  const double p_access = args.real("p_access", 0.05);
  const double p_invalid = args.real("p_invalid", 0.2);
  const double p_reset = args.real("p_reset", 0.0005);
  const uint64_t max_on = args.num("max_on", 60);
  const uint64_t max_off = args.num("max_off", 120);
  const uint64_t max_frame = args.num("max_frame", 80);
  const uint64_t max_gap = args.num("max_gap", 40);

  iw::Rng rng(seed);
  iw::Checker chk("host_arb");
  iw::Watchdog watchdog(chk, cycles * 2 + 100);
  auto top = std::make_unique<Viw_host_arb>(context.get(), "top");
  iw::Scheduler sched(rng);
  const int clk = sched.add_clock(2000, rng.range(1, 1999));

  JtagSource jtag(rng, max_on, max_off);
  SpiSource spi(rng, max_frame, max_gap);
  Stimulus s;

  auto apply = [&]() {
    top->js_acc_valid_i = s.js_valid;
    top->js_acc_write_i = s.js_write;
    top->js_acc_addr_i = s.js_addr;
    top->js_acc_wdata_i = s.js_wdata;
    top->js_active_i = s.js_active;
    top->sp_req_i = s.sp_req;
    top->sp_write_i = s.sp_write;
    top->sp_addr_i = s.sp_addr;
    top->sp_wdata_i = s.sp_wdata;
    top->sp_frame_active_i = s.sp_active;
    top->eval();
  };

  // Reset: held low for the first clocks, then at random points for a few clocks.
  top->clk_i = 0;
  top->rst_ni = 0;
  apply();
  uint64_t reset_left = rng.range(2, 5);

  // Model: the current frame has overlapped the JTAG window on some clock of its
  // synchronized CS_n-low period.
  bool frame_overlap = false;
  uint64_t n_grant = 0, n_refuse = 0, n_jtag = 0, n_both = 0, n_resets = 0;
  uint64_t n_refuse_at_commit_only = 0, n_invalid_with_overlap = 0, n_after_overlap_grant = 0;
  bool last_frame_invalid_overlap = false;
  uint64_t cycle = 0;

  iw::Scheduler::Edge edge;
  while (cycle < cycles && sched.next(edge) && watchdog.tick()) {
    chk.set_time(sched.now());
    if (!edge.rising) {
      top->clk_i = 0;
      top->eval();
      continue;
    }
    ++cycle;
    // Outputs for the clock that ends at this edge, with the inputs as they stand.
    if (top->rst_ni) {
      const bool refused = frame_overlap || s.js_active;
      const bool exp_grant = s.sp_req && !refused;
      const bool exp_refuse = s.sp_req && refused;
      const bool grant = top->ha_spi_grant_o;
      const bool refuse = top->ha_spi_refuse_o;
      IW_CHECK(chk, !(grant && refuse), "cycle %llu: grant and refuse together",
               (unsigned long long)cycle);
      IW_CHECK(chk, grant == exp_grant && refuse == exp_refuse,
               "cycle %llu: sp_req=%d js_active=%d overlap=%d: grant=%d refuse=%d, expected "
               "grant=%d refuse=%d",
               (unsigned long long)cycle, s.sp_req, s.js_active, frame_overlap, grant, refuse,
               exp_grant, exp_refuse);
      const bool exp_valid = s.js_valid || grant;
      IW_CHECK(chk, top->ha_acc_valid_o == exp_valid,
               "cycle %llu: ha_acc_valid=%d, expected %d (js_valid=%d grant=%d)",
               (unsigned long long)cycle, top->ha_acc_valid_o, exp_valid, s.js_valid, grant);
      if (s.js_valid) {
        IW_CHECK(chk, grant == 0, "cycle %llu: SPI granted on a JTAG access clock",
                 (unsigned long long)cycle);
        IW_CHECK(chk,
                 top->ha_acc_write_o == s.js_write && top->ha_acc_addr_o == s.js_addr &&
                     top->ha_acc_wdata_o == s.js_wdata,
                 "cycle %llu: JTAG access not passed: got w=%d a=%02x d=%08x, expected w=%d "
                 "a=%02x d=%08x",
                 (unsigned long long)cycle, top->ha_acc_write_o, top->ha_acc_addr_o,
                 top->ha_acc_wdata_o, s.js_write, s.js_addr, s.js_wdata);
        ++n_jtag;
        if (s.sp_req) ++n_both;
      } else if (grant) {
        IW_CHECK(chk,
                 top->ha_acc_write_o == s.sp_write && top->ha_acc_addr_o == s.sp_addr &&
                     top->ha_acc_wdata_o == s.sp_wdata,
                 "cycle %llu: SPI access not passed: got w=%d a=%02x d=%08x, expected w=%d "
                 "a=%02x d=%08x",
                 (unsigned long long)cycle, top->ha_acc_write_o, top->ha_acc_addr_o,
                 top->ha_acc_wdata_o, s.sp_write, s.sp_addr, s.sp_wdata);
      }
      if (grant) {
        ++n_grant;
        if (last_frame_invalid_overlap) ++n_after_overlap_grant;
      }
      if (refuse) {
        ++n_refuse;
        if (!frame_overlap) ++n_refuse_at_commit_only;
      }
      // Model update for this edge.
      if (spi.phase() == SpiSource::kActive && s.js_active) frame_overlap = true;
      if (spi.phase() == SpiSource::kCommit) {
        last_frame_invalid_overlap = !s.sp_req && frame_overlap;
        if (last_frame_invalid_overlap) ++n_invalid_with_overlap;
        frame_overlap = false;
      }
    }
    top->clk_i = 1;
    top->eval();

    // Reset at a random point, between clock edges as an asynchronous assert would be.
    if (reset_left > 0) {
      if (--reset_left == 0) top->rst_ni = 1;
    } else if (rng.chance(p_reset)) {
      top->rst_ni = 0;
      reset_left = rng.range(1, 6);
      ++n_resets;
      // The units that drive the arbiter reset with it: no window, no frame. A frame
      // after the reset must not see an overlap recorded before it.
      jtag.reset();
      spi.reset();
      frame_overlap = false;
      last_frame_invalid_overlap = false;
    }
    if (top->rst_ni) {
      jtag.step(s, p_access);
      spi.step(s, p_invalid);
    } else {
      s = Stimulus{};
    }
    apply();
  }

  std::printf("INFO host_arb: %llu cycles, %llu JTAG accesses, %llu SPI granted, %llu refused "
              "(%llu at commit only), %llu JTAG+SPI same clock, %llu invalid frames with "
              "overlap, %llu grants after them, %llu resets\n",
              (unsigned long long)cycle, (unsigned long long)n_jtag,
              (unsigned long long)n_grant, (unsigned long long)n_refuse,
              (unsigned long long)n_refuse_at_commit_only, (unsigned long long)n_both,
              (unsigned long long)n_invalid_with_overlap,
              (unsigned long long)n_after_overlap_grant, (unsigned long long)n_resets);
  // The run must have reached the cases it exists for.
  IW_CHECK(chk, n_grant > 0 && n_refuse > 0 && n_jtag > 0, "traffic did not reach both outcomes");
  IW_CHECK(chk, n_refuse_at_commit_only > 0, "no frame refused by a window at its commit only");
  top->final();
  return chk.finish();
}
