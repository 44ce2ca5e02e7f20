// Host arbiter unit test: random JTAG accesses and access windows against random SPI
// frames and commits, checked clock by clock against a model of the specification's
// host arbitration ("Host arbitration", "SPI commit", "Units and their interfaces").
// The commit of a frame may come several clocks after its last CS_n-low clock; frames
// may be dropped (no commit) and be followed by a new frame.
#include <algorithm>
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

// SPI side: a frame is a run of clocks with the synchronized CS_n low (kActive); then
// commit_delay - 1 clocks with it high and no commit yet (kWait); then the commit clock
// (kCommit), where a valid frame raises sp_req and a dropped one raises nothing; then
// the rest of the CS_n-high time before the next frame. The whole synchronized CS_n-high
// time is at least t_CSH (6 clocks) less one clock of synchronizer uncertainty at each
// end, and the commit always falls inside it, as the SPI port's timing gives.
class SpiSource {
 public:
  SpiSource(iw::Rng& rng, uint64_t max_frame, uint64_t max_gap, uint64_t max_delay)
      : rng_(rng), max_frame_(max_frame), max_gap_(max_gap), max_delay_(max_delay) {
    remaining_ = rng_.range(3, max_gap_);
  }
  void reset() {
    phase_ = kGap;
    remaining_ = rng_.range(3, max_gap_);
  }
  enum Phase { kGap, kActive, kWait, kCommit };
  Phase phase() const { return phase_; }
  bool valid() const { return valid_; }
  bool first_active() const { return phase_ == kActive && first_; }
  uint64_t delay() const { return delay_; }
  uint64_t wait_left() const { return remaining_; }
  void step(Stimulus& s, double p_invalid) {
    first_ = false;
    switch (phase_) {
      case kGap:
        if (remaining_ == 0) {
          phase_ = kActive;
          first_ = true;
          remaining_ = rng_.range(1, max_frame_);
          valid_ = !rng_.chance(p_invalid);
          delay_ = max_delay_ > 1 ? rng_.range(1, max_delay_) : 1;
        }
        break;
      case kActive:
        if (remaining_ == 0) {
          phase_ = delay_ > 1 ? kWait : kCommit;
          remaining_ = delay_ - 1;
        }
        break;
      case kWait:
        if (remaining_ == 0) phase_ = kCommit;
        break;
      case kCommit: {
        phase_ = kGap;
        // Clocks of CS_n high from the commit clock on: at least 4 in all, with the
        // clocks of the wait.
        uint64_t min_rest = delay_ >= 3 ? 1 : 4 - delay_;
        remaining_ = rng_.range(min_rest, std::max(min_rest, max_gap_));
        break;
      }
    }
    if (phase_ != kCommit && remaining_ > 0) --remaining_;
    s.sp_active = phase_ == kActive;
    s.sp_req = phase_ == kCommit && valid_;
    s.sp_write = rng_.bits(1);
    s.sp_addr = rng_.bits(5);
    s.sp_wdata = rng_.bits(32);
  }

 private:
  iw::Rng& rng_;
  uint64_t max_frame_;
  uint64_t max_gap_;
  uint64_t max_delay_;
  Phase phase_ = kGap;
  bool valid_ = false;
  bool first_ = false;
  uint64_t delay_ = 1;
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
  // Clocks from a frame's last CS_n-low clock to its commit clock (1: the next clock).
  const uint64_t max_delay = std::max<uint64_t>(1, args.num("max_commit_delay", 1));
  // Chance that a short JTAG window is placed in the clocks between a frame's last
  // CS_n-low clock and its commit, off again on the commit clock.
  const double p_wait_window = args.real("p_wait_window", max_delay > 2 ? 0.3 : 0.0);

  iw::Rng rng(seed);
  iw::Checker chk("host_arb");
  iw::Watchdog watchdog(chk, cycles * 2 + 100);
  auto top = std::make_unique<Viw_host_arb>(context.get(), "top");
  iw::Scheduler sched(rng);
  sched.add_clock(2000, rng.range(1, 1999));

  JtagSource jtag(rng, max_on, max_off);
  SpiSource spi(rng, max_frame, max_gap, max_delay);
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

  // Model of this frame: the JTAG window was seen on some clock of its synchronized
  // CS_n-low period (restarted on the frame's first CS_n-low clock, so a dropped
  // frame leaves nothing for the next one); the window seen only in the clocks
  // between CS_n high and the commit; the last frame dropped after an overlap.
  bool frame_overlap = false;
  bool window_in_wait = false;
  bool after_dropped_overlap = false;
  uint64_t forced_window_left = 0;
  uint64_t n_grant = 0, n_refuse = 0, n_jtag = 0, n_both = 0, n_resets = 0;
  uint64_t n_refuse_at_commit_only = 0, n_dropped_overlap = 0, n_grant_after_dropped = 0;
  uint64_t n_delayed_commits = 0, n_delayed_refused_by_memory = 0, n_delayed_granted = 0;
  uint64_t n_wait_window_granted = 0, n_max_delay_seen = 0;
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
      // The memory of this clock includes this clock's window when CS_n is low now.
      if (spi.first_active()) frame_overlap = false;
      if (spi.phase() == SpiSource::kActive && s.js_active) frame_overlap = true;
      const bool commit_in_window = s.js_active || s.js_valid;
      const bool refused = frame_overlap || commit_in_window;
      const bool exp_grant = s.sp_req && !refused;
      const bool exp_refuse = s.sp_req && refused;
      const bool grant = top->ha_spi_grant_o;
      const bool refuse = top->ha_spi_refuse_o;
      IW_CHECK(chk, !(grant && refuse), "cycle %llu: grant and refuse together",
               (unsigned long long)cycle);
      IW_CHECK(chk, grant == exp_grant && refuse == exp_refuse,
               "cycle %llu: sp_req=%d js_active=%d overlap=%d commit delay %llu: grant=%d "
               "refuse=%d, expected grant=%d refuse=%d",
               (unsigned long long)cycle, s.sp_req, s.js_active, frame_overlap,
               (unsigned long long)spi.delay(), grant, refuse, exp_grant, exp_refuse);
      const bool exp_valid = s.js_valid || exp_grant;
      IW_CHECK(chk, top->ha_acc_valid_o == exp_valid,
               "cycle %llu: ha_acc_valid=%d, expected %d (js_valid=%d grant=%d)",
               (unsigned long long)cycle, top->ha_acc_valid_o, exp_valid, s.js_valid, exp_grant);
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
      } else if (exp_grant) {
        IW_CHECK(chk,
                 top->ha_acc_write_o == s.sp_write && top->ha_acc_addr_o == s.sp_addr &&
                     top->ha_acc_wdata_o == s.sp_wdata,
                 "cycle %llu: SPI access not passed: got w=%d a=%02x d=%08x, expected w=%d "
                 "a=%02x d=%08x",
                 (unsigned long long)cycle, top->ha_acc_write_o, top->ha_acc_addr_o,
                 top->ha_acc_wdata_o, s.sp_write, s.sp_addr, s.sp_wdata);
      }
      // Figures of the cases this test exists for, counted from the model's verdict
      // (each such clock was checked above).
      if (exp_grant) {
        ++n_grant;
        if (after_dropped_overlap) ++n_grant_after_dropped;
        if (window_in_wait) ++n_wait_window_granted;
      }
      if (exp_refuse) {
        ++n_refuse;
        if (!frame_overlap) ++n_refuse_at_commit_only;
      }
      if (s.sp_req && spi.delay() > 1) {
        ++n_delayed_commits;
        if (spi.delay() == max_delay) ++n_max_delay_seen;
        if (exp_refuse && frame_overlap && !commit_in_window) ++n_delayed_refused_by_memory;
        if (exp_grant) ++n_delayed_granted;
      }
      // Model update for this edge.
      if (spi.phase() == SpiSource::kWait && s.js_active && !frame_overlap) window_in_wait = true;
      if (spi.phase() == SpiSource::kCommit) {
        // A dropped frame that overlapped a window is remembered until the next
        // committed frame has been answered.
        if (!spi.valid() && frame_overlap) {
          after_dropped_overlap = true;
          ++n_dropped_overlap;
        }
        if (spi.valid()) after_dropped_overlap = false;
        window_in_wait = false;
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
      window_in_wait = false;
      after_dropped_overlap = false;
      forced_window_left = 0;
    }
    if (top->rst_ni) {
      jtag.step(s, p_access);
      spi.step(s, p_invalid);
      // A short window placed wholly in a frame's wait for its commit, when the JTAG
      // source has none open: not an overlap of the CS_n-low period, not at the commit.
      if (spi.phase() == SpiSource::kWait && spi.wait_left() >= 1 && forced_window_left == 0 &&
          !s.js_active && rng.chance(p_wait_window))
        forced_window_left = rng.range(1, spi.wait_left());
      if (forced_window_left > 0 && spi.phase() == SpiSource::kWait) {
        s.js_active = true;
        --forced_window_left;
      } else {
        forced_window_left = 0;
      }
    } else {
      s = Stimulus{};
    }
    apply();
  }

  std::printf("INFO host_arb: %llu cycles, %llu JTAG accesses, %llu SPI granted, %llu refused "
              "(%llu at commit only), %llu JTAG+SPI same clock, %llu resets\n",
              (unsigned long long)cycle, (unsigned long long)n_jtag,
              (unsigned long long)n_grant, (unsigned long long)n_refuse,
              (unsigned long long)n_refuse_at_commit_only, (unsigned long long)n_both,
              (unsigned long long)n_resets);
  std::printf("INFO host_arb: commit delay up to %llu clocks: %llu delayed commits (%llu at the "
              "longest delay), %llu refused by the CS_n-low overlap alone, %llu granted, %llu "
              "granted with a window only between CS_n high and the commit\n",
              (unsigned long long)max_delay, (unsigned long long)n_delayed_commits,
              (unsigned long long)n_max_delay_seen, (unsigned long long)n_delayed_refused_by_memory,
              (unsigned long long)n_delayed_granted, (unsigned long long)n_wait_window_granted);
  std::printf("INFO host_arb: %llu dropped frames that overlapped a window, %llu following "
              "frames granted\n",
              (unsigned long long)n_dropped_overlap, (unsigned long long)n_grant_after_dropped);
  std::printf("MEASURE arb_delayed_refused=%llu arb_grant_after_dropped=%llu\n",
              (unsigned long long)n_delayed_refused_by_memory,
              (unsigned long long)n_grant_after_dropped);
  // The run must have reached the cases it exists for.
  IW_CHECK(chk, n_grant > 0 && n_refuse > 0 && n_jtag > 0, "traffic did not reach both outcomes");
  IW_CHECK(chk, n_refuse_at_commit_only > 0, "no frame refused by a window at its commit only");
  IW_CHECK(chk, n_both > 0, "no JTAG access on an SPI commit clock");
  if (p_invalid > 0)
    IW_CHECK(chk, n_grant_after_dropped > 0,
             "no frame granted after a dropped frame that overlapped a window");
  if (max_delay > 1) {
    IW_CHECK(chk, n_delayed_refused_by_memory > 0,
             "no delayed commit refused by its CS_n-low overlap alone");
    IW_CHECK(chk, n_delayed_granted > 0, "no delayed commit granted");
    IW_CHECK(chk, n_max_delay_seen > 0, "the longest commit delay was not drawn");
  }
  if (p_wait_window > 0)
    IW_CHECK(chk, n_wait_window_granted > 0,
             "no grant with a window only between CS_n high and the commit");
  IW_CHECK(chk, context->errorCount() == 0, "%d assertion failures in the bound checker",
           context->errorCount());
  top->final();
  return chk.finish();
}
