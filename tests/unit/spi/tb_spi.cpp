// SPI slave test: iw_spi_shift and iw_spi_port driven by a mode-0 master model on a
// gated SCLK, with an arbiter stand-in and a register file stand-in, checked against the
// sections "SPI slave", "Minimum CS_n high time", "SPI commit", "Crossings", "Clocks and
// resets" and "Bad input" of the imp-watch debug bridge specification.
#include <algorithm>
#include <cinttypes>
#include <deque>
#include <memory>
#include <vector>

#include "Vtb_spi.h"
#include "iw_sim.h"
#include "iw_spi_driver.h"
#include "verilated.h"

namespace {

constexpr uint64_t kFrameMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kLow37 = (uint64_t{1} << 37) - 1;  // response address echo and data
constexpr uint64_t kLow38 = (uint64_t{1} << 38) - 1;  // frame write, address and data
constexpr int kFrameBits = 40;
constexpr int kCountMax = 41;
constexpr int kRspBusy = 39;
constexpr int kRspError = 38;
constexpr int kRspDone = 37;
constexpr uint64_t kCshMinClocks = 6;  // t_CSH(min) in system clocks
constexpr int kLandingMax = 4;         // crossing budget in system clocks
constexpr int kLandingMin = 3;         // two synchronizer flops, then the commit edge
// Edges after rst_ni rises until the frame reset is released with CS_n high: the reset
// synchronizer releases the port on its second edge, the CS_n synchronizer samples on the
// third, its output follows on the fourth, and the frame reset flop sees it on the fifth.
constexpr uint64_t kSettleEdges = 5;

// How MISO is judged in a frame: against the response latched at the CS_n fall, as 0
// (the response register is cleared by a system reset and no commit can follow while
// CS_n stays low), or not at all (the previous frame broke t_CSH(min)).
enum class MisoMode { kResponse, kZero, kNone };
enum class Probe { kNone, kFrameTear, kRspShow };

struct Frame {
  std::vector<int> bits;  // in shifting order
  bool refuse = false;    // the arbiter stand-in's answer if the frame commits
  uint32_t garbage = 0;   // read data offered when no access is granted
  Probe probe = Probe::kNone;
  uint64_t tear_old = 0;  // shift register contents before the frame
  MisoMode miso = MisoMode::kResponse;
  bool reset_touched = false;  // a system reset was asserted or settling while CS_n was low
  bool at_release = false;     // in progress when the system reset was released
  int miso_checked = 0;        // MISO bits checked against the response
};

struct Planned {
  uint64_t value;  // 40-bit frame
  Probe probe;
};

// What the frame whose CS_n rose last must do, until the edge after its frame reset.
struct Pending {
  bool active = false;
  bool optional = false;  // it may also be lost (CS_n seen low by one sample only)
  bool at_release = false;
  bool valid = false;
  bool reset_touched = false;
  uint64_t frame = 0;
  bool refuse = false;
  uint32_t garbage = 0;
  Probe probe = Probe::kNone;
  uint64_t tear_old = 0;
  uint64_t new_rsp = 0, old_rsp = 0;
  int k = 0;  // system edges since the CS_n rise
  int req_edge = 0, err_edge = 0, frst_low_edge = 0;
  uint64_t rsp_after[16] = {};
};

uint64_t bits_value(const std::vector<int>& bits) {
  uint64_t value = 0;
  for (int b : bits) value = (value << 1) | uint64_t(b);
  return value;
}

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("spi"),
        sched_(rng_),
        timers_(sched_),
        watchdog_(chk_, args_.num("frames", 2000) * 3000 + 400000) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->errorLimit(50);
    top_ = std::make_unique<Vtb_spi>(context_.get(), "top");
    frames_target_ = args_.num("frames", 2000);
    sys_period_ = args_.num("sys_period", 2000);
    sclk_period_ = args_.num("sclk_period", 40000);
    sync_jitter_ = args_.has("iw_sync_jitter");
    sys_jitter_ = args_.num("sys_jitter", 0) != 0;
    p_min_csh_ = args_.real("p_min_csh", 0.5);
    p_short_csh_ = args_.real("p_short_csh", 0.0);
    p_refuse_ = args_.real("p_refuse", 0.3);
    p_bad_ = args_.real("p_bad", 0.35);
    p_read_ = args_.real("p_read", 0.5);
    p_tear_ = args_.real("p_tear", 0.1);
    p_rsp_probe_ = args_.real("p_rsp_probe", 0.05);
    p_reset_ = args_.real("p_reset", 0.0);
    p_reset_pre_ = args_.real("p_reset_pre", 0.0);
    p_reset_commit_ = args_.real("p_reset_commit", 0.0);
    p_foreign_ = args_.real("p_foreign", 0.0);
    for (auto& word : mem_) word = static_cast<uint32_t>(rng_.bits(32));
  }
  int run();

 private:
  void settle();
  void check_miso(const char* where);
  void check_miso_stable(const char* where);
  void plan_frame();
  void cs_fall_due();
  void cs_fall();
  void cs_rise();
  void sclk_rise();
  void sclk_fall();
  void foreign_edge(bool rising);
  void sys_rise();
  void resolve_commit(bool committed);
  void reset_assert(uint64_t hold_ps);
  void reset_release();
  void arm_reset(uint64_t delay_ps, uint64_t hold_ps);
  int finish();
  bool expected_miso() const {
    if (frame_.miso == MisoMode::kZero) return false;
    return miso_index_ < kFrameBits ? (rsp_at_fall_ >> (39 - miso_index_)) & 1 : 0;
  }
  uint64_t T(uint64_t clocks) const { return clocks * sys_period_; }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Scheduler sched_;
  iw::OneShotTimers timers_;
  iw::Watchdog watchdog_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_spi> top_;
  int clk_ = -1, sclk_ = -1;
  uint64_t clk_phase_ = 0;

  uint64_t frames_target_, sys_period_, sclk_period_;
  bool sync_jitter_;
  bool sys_jitter_;
  double p_min_csh_, p_short_csh_, p_refuse_, p_bad_, p_read_, p_tear_, p_rsp_probe_;
  double p_reset_, p_reset_pre_, p_reset_commit_, p_foreign_;

  // Master.
  Frame frame_;
  std::deque<Planned> plan_;
  size_t sent_ = 0;
  bool cs_low_ = false;
  bool sclk_stopping_ = false;
  uint64_t frames_done_ = 0;
  uint64_t csh_edges_ = 0;         // system rising edges since the last CS_n rise
  bool csh_min_planned_ = false;   // this CS_n high time is t_CSH(min)
  bool fall_at_sixth_edge_ = false;
  bool sclk_on_frst_ = false;      // start SCLK when the previous frame reset asserts
  // SCLK run for another slave while CS_n is high: the frame state must stay still.
  bool foreign_active_ = false;
  int foreign_left_ = 0;  // rising edges still to come
  uint64_t foreign_frame_ = 0;
  int foreign_count_ = 0;
  uint64_t rise_ps_ = 0;
  uint64_t pre_release_ps_ = 0;    // reset-before-frame case: the planned rst_ni rise

  // SCLK-domain model, cleared by the frame reset as the design drives it; the frame
  // reset's own timing is checked on the system side.
  int count_ = 0;
  uint64_t shreg_ = 0;
  int shreg_known_ = 0;  // low bits of the frame register known since the start
  int miso_index_ = 0;
  uint64_t rsp_at_fall_ = 0, rsp_before_fall_ = 0;
  bool last_miso_ = false;

  // System side: register file stand-in and the response register model.
  uint32_t mem_[32];
  uint64_t rsp_model_ = 0, rsp_prev_ = 0;
  Pending pending_;
  uint64_t cs_hist_ = 0;    // CS_n before each system edge, newest in bit 0
  uint64_t samp_hist_ = 0;  // the CS_n synchronizer out of reset at that edge (it samples)
  int low_samples_ = 0;     // synchronizer samples of CS_n low in this frame
  uint64_t edges_since_release_ = 1000;
  bool released_once_ = false;
  bool in_reset_ = true;
  bool rst_busy_ = false;

  // Figures.
  uint64_t landing_worst_ = 0, n_land_[kLandingMax + 2] = {};
  uint64_t n_write_landings_ = 0, n_read_landings_ = 0;
  uint64_t n_len_[6] = {};  // 0, 1, 38, 39, 40, 41 bits
  uint64_t n_len_42_63_ = 0, n_len_64up_ = 0, n_lead_one_[4] = {};
  uint64_t n_granted_ = 0, n_refused_ = 0, n_dropped_ = 0, n_err_pulses_ = 0;
  uint64_t n_rsp_kind_[4] = {};  // zero, DONE, BUSY, ERROR responses shown on MISO
  uint64_t n_miso_checks_ = 0, n_miso_first_ = 0, n_oe_checks_ = 0, n_miso_zero_ = 0;
  uint64_t n_min_csh_ = 0, n_min_csh_exact_ps_ = 0, n_short_csh_ = 0, n_short_cut_ = 0;
  uint64_t n_frst_pulses_ = 0, n_frst_at_fall_ = 0;
  uint64_t n_foreign_bursts_ = 0, n_foreign_edges_ = 0;
  uint64_t n_frame_tear_ = 0, n_rsp_tear_ = 0;
  uint64_t n_resets_ = 0, n_rst_mid_frame_ = 0, n_rst_commit_ = 0, n_rst_idle_ = 0;
  uint64_t n_rst_commit_done_ = 0, n_rst_commit_lost_ = 0;
  uint64_t n_touched_ = 0, n_touched_committed_ = 0, n_touched_lost_ = 0;
  uint64_t n_touched_none_ = 0, n_at_release_dropped_ = 0, n_frst_held_ = 0;
};

void Bench::settle() {
  top_->eval();
  // Arbiter stand-in: a committed valid frame is granted or refused; read data is the
  // addressed word when granted and unrelated data otherwise.
  const bool req = top_->sp_req_o;
  const bool refuse = pending_.active ? pending_.refuse : false;
  const uint32_t garbage = pending_.active ? pending_.garbage : 0x5A5A5A5Au;
  top_->ha_spi_grant_i = req && !refuse;
  top_->dr_rdata_i = (req && !refuse) ? mem_[top_->sp_addr_o & 31] : garbage;
  top_->eval();
  if (!top_->spi_frame_rst_no) {
    count_ = 0;
    miso_index_ = 0;
  }
  ++n_oe_checks_;
  IW_CHECK(chk_, top_->spi_miso_oe_o == !top_->spi_cs_ni, "spi_miso_oe_o=%d with spi_cs_ni=%d",
           top_->spi_miso_oe_o, top_->spi_cs_ni);
}

// MISO as the master samples it.
void Bench::check_miso(const char* where) {
  if (!cs_low_ || frame_.miso == MisoMode::kNone) return;
  ++n_miso_checks_;
  if (frame_.miso == MisoMode::kZero) ++n_miso_zero_;
  else ++frame_.miso_checked;
  IW_CHECK(chk_, top_->spi_miso_o == expected_miso(),
           "MISO=%d %s, expected %d (response %010" PRIx64 ", index %d, %s)", top_->spi_miso_o,
           where, expected_miso(), rsp_at_fall_, miso_index_,
           frame_.miso == MisoMode::kZero ? "after a system reset" : "from the CS_n fall");
}

// MISO may change only just after a falling SCLK edge (and at the CS_n fall).
void Bench::check_miso_stable(const char* where) {
  const bool miso = top_->spi_miso_o;
  if (cs_low_ && frame_.miso != MisoMode::kNone)
    IW_CHECK(chk_, miso == last_miso_, "MISO changed at %s, not after a falling SCLK edge", where);
  last_miso_ = miso;
}

void Bench::plan_frame() {
  frame_ = Frame{};
  frame_.refuse = rng_.chance(p_refuse_);
  frame_.garbage = static_cast<uint32_t>(rng_.bits(32));
  frame_.tear_old = shreg_;
  auto push40 = [this](uint64_t value) {
    for (int i = kFrameBits - 1; i >= 0; --i) frame_.bits.push_back((value >> i) & 1);
  };
  if (plan_.empty() && rng_.chance(p_rsp_probe_)) {
    // Response tear probe: two granted reads whose responses differ in every bit of the
    // address echo and data, then a frame that shows the second on MISO; a response that
    // is a mix of the two is seen at the first mixed bit.
    const uint64_t addr = rng_.bits(5), other = ~addr & 31, data = mem_[addr];
    const uint64_t write = uint64_t{1} << 37;
    plan_.push_back({write | (other << 32) | (~data & 0xFFFFFFFFu), Probe::kNone});
    plan_.push_back({addr << 32, Probe::kNone});
    plan_.push_back({other << 32, Probe::kNone});
    plan_.push_back({rng_.bits(37), Probe::kRspShow});
  }
  if (!plan_.empty()) {
    const Planned next = plan_.front();
    plan_.pop_front();
    frame_.refuse = false;
    frame_.probe = next.probe;
    push40(next.value);
    return;
  }
  if (rng_.chance(p_tear_)) {
    // Frame tear probe: every bit of write, address and data differs from the shift
    // register's old contents, so a record mixing old and new bits is seen.
    frame_.probe = Probe::kFrameTear;
    push40(~shreg_ & kLow38);
    return;
  }
  if (rng_.chance(p_bad_)) {
    int length;
    switch (rng_.range(0, 8)) {
      case 0: length = 0; break;
      case 1: length = 1; break;
      case 2: length = 38; break;
      case 3: length = 39; break;
      case 4: length = 41; break;
      case 5: length = static_cast<int>(rng_.range(42, 63)); break;
      case 6: length = static_cast<int>(rng_.range(64, 110)); break;
      case 7: length = 104; break;  // 40 more than a 6-bit counter can hold
      default: length = kFrameBits; break;
    }
    if (length == kFrameBits) {
      push40((rng_.range(1, 3) << 38) | rng_.bits(38));
    } else {
      for (int i = 0; i < length; ++i) frame_.bits.push_back(static_cast<int>(rng_.bits(1)));
    }
    return;
  }
  uint64_t value = rng_.bits(37);
  if (!rng_.chance(p_read_)) value |= uint64_t{1} << 37;
  push40(value);
}

// The CS_n fall planned at the end of the high time; t_CSH(min) is 6 system clocks, so
// with a jittered system clock the fall waits for the sixth edge if it has not come.
void Bench::cs_fall_due() {
  if (csh_min_planned_ && csh_edges_ < kCshMinClocks) {
    fall_at_sixth_edge_ = true;
    return;
  }
  cs_fall();
}

void Bench::cs_fall() {
  IW_CHECK(chk_, !foreign_active_, "testbench: foreign SCLK burst still running at a CS_n fall");
  plan_frame();
  const bool settled = !in_reset_ && top_->sys_rst_no && edges_since_release_ >= kSettleEdges;
  const bool csh_legal = csh_edges_ >= kCshMinClocks;
  frame_.reset_touched = !settled;
  if (!settled) frame_.miso = MisoMode::kZero;
  else if (!csh_legal || pending_.active) frame_.miso = MisoMode::kNone;
  if (settled && frames_done_ > 0) {
    if (csh_legal) {
      // By the spec's t_CSH budget the commit, response write and frame reset are over.
      ++n_frst_at_fall_;
      IW_CHECK(chk_, top_->spi_frame_rst_no, "frame reset not released at a CS_n fall after %" PRIu64
               " system clocks high", csh_edges_);
      IW_CHECK(chk_, !pending_.active, "previous frame not committed before a CS_n fall after %" PRIu64
               " system clocks high", csh_edges_);
      if (csh_min_planned_ && !sys_jitter_)
        IW_CHECK(chk_, csh_edges_ == kCshMinClocks,
                 "testbench: t_CSH(min) frame saw %" PRIu64 " system edges high", csh_edges_);
      if (csh_edges_ == kCshMinClocks) {
        ++n_min_csh_;
        if (sched_.now() - rise_ps_ == T(kCshMinClocks)) ++n_min_csh_exact_ps_;
      }
    } else {
      ++n_short_csh_;
    }
  }
  rsp_at_fall_ = rsp_model_;
  rsp_before_fall_ = rsp_prev_;
  low_samples_ = 0;
  cs_low_ = true;
  sent_ = 0;
  top_->spi_cs_ni = 0;
  top_->spi_mosi_i = frame_.bits.empty() ? static_cast<uint8_t>(rng_.bits(1)) : frame_.bits[0];
  settle();
  // MISO's first bit is due at the CS_n fall, before any SCLK edge.
  if (frame_.miso != MisoMode::kNone) ++n_miso_first_;
  check_miso("at the CS_n fall");
  last_miso_ = top_->spi_miso_o;

  // The master never holds CS_n low for less than 3 system clocks (the specification
  // gives no minimum; a pulse the synchronizer can't see is outside it).
  uint64_t lead = rng_.range(std::max(sclk_period_ / 2, T(3)), std::max(sclk_period_, T(4)));
  // After a short CS_n high time, the first SCLK edge is placed in the previous frame's
  // frame reset when that is still to come: the frame is cut, as the specification warns.
  sclk_on_frst_ = false;
  if (!csh_legal && settled && !frame_.bits.empty() && pending_.active) {
    if (!top_->spi_frame_rst_no) lead = 1;
    else if (!pending_.frst_low_edge) sclk_on_frst_ = true;
  }
  if (!rst_busy_ && settled && p_reset_pre_ > 0 && rng_.chance(p_reset_pre_) &&
      !frame_.bits.empty()) {
    // A reset held and released before the first SCLK edge: the frame is in progress at
    // the release, so its state is held clear until CS_n rises and it is dropped.
    const uint64_t at = rng_.range(1000, 10000), hold = rng_.range(2000, 100000);
    arm_reset(at, hold);
    lead = at + hold + T(4) + rng_.range(1, sclk_period_ / 2);
  } else if (!rst_busy_ && settled && p_reset_ > 0 && rng_.chance(p_reset_)) {
    const uint64_t span = lead + frame_.bits.size() * sclk_period_ + T(12);
    const uint64_t hold =
        rng_.chance(0.5) ? rng_.range(2000, 20000) : rng_.range(20000, 800000);
    arm_reset(rng_.range(1, span), hold);
  }
  if (frame_.bits.empty()) {
    const uint64_t low = rng_.range(std::max(sclk_period_ / 2, T(6)),
                                    std::max(4 * sclk_period_, T(12)));
    timers_.after(low, [this] { cs_rise(); });
  } else if (!sclk_on_frst_) {
    sclk_stopping_ = false;
    sched_.start(sclk_, lead);
  }
}

void Bench::sclk_rise() {
  // The master samples MISO just before its rising edge.
  check_miso("before a rising SCLK edge");
  const bool counting = top_->spi_frame_rst_no;
  const int mosi = top_->spi_mosi_i;
  top_->spi_sclk_i = 1;
  settle();
  check_miso_stable("a rising SCLK edge");
  // The frame register has no reset: it samples MOSI on every rising edge of a frame;
  // the frame reset clears only the counter.
  if (counting && count_ < kCountMax) ++count_;
  shreg_ = ((shreg_ << 1) | uint64_t(mosi)) & kFrameMask;
  if (shreg_known_ < kFrameBits) ++shreg_known_;
  ++sent_;
  if (sent_ >= frame_.bits.size() && !sclk_stopping_) {
    sched_.stop(sclk_);  // rests low after the next falling edge
    sclk_stopping_ = true;
  }
  IW_CHECK(chk_, top_->ss_count_o == count_, "ss_count=%d after rising SCLK %zu, expected %d",
           top_->ss_count_o, sent_, count_);
}

void Bench::sclk_fall() {
  const bool counting = top_->spi_frame_rst_no;
  top_->spi_sclk_i = 0;
  settle();
  if (counting && miso_index_ < 63) ++miso_index_;
  last_miso_ = top_->spi_miso_o;
  if (sent_ < frame_.bits.size()) {
    top_->spi_mosi_i = frame_.bits[sent_];
    settle();
    check_miso_stable("a MOSI change");
  } else {
    timers_.after(rng_.range(1000, 60000), [this] { cs_rise(); });
  }
}

void Bench::foreign_edge(bool rising) {
  top_->spi_sclk_i = rising;
  if (!rising) top_->spi_mosi_i = static_cast<uint8_t>(rng_.bits(1));
  settle();
  ++n_foreign_edges_;
  const uint64_t frame = top_->ss_frame_o;
  IW_CHECK(chk_, frame == foreign_frame_ && top_->ss_count_o == foreign_count_,
           "SCLK with CS_n high moved the frame state: frame %010" PRIx64 " count %d, was %010" PRIx64
           " count %d", frame, top_->ss_count_o, foreign_frame_, foreign_count_);
  if (rising && --foreign_left_ == 0) sched_.stop(sclk_);
  // The MISO index must not have moved either: the next frame's first bit is checked
  // against the response's bit 39 at its CS_n fall.
  if (!rising && foreign_left_ == 0) foreign_active_ = false;
}

void Bench::cs_rise() {
  cs_low_ = false;
  top_->spi_cs_ni = 1;
  settle();
  rise_ps_ = sched_.now();
  csh_edges_ = 0;
  const size_t length = frame_.bits.size();
  const uint64_t sent_value = bits_value(frame_.bits);
  if (length == 40) {
    if (sent_value >> 38) ++n_lead_one_[sent_value >> 38];
    else ++n_len_[4];
  } else if (length == 0) ++n_len_[0];
  else if (length == 1) ++n_len_[1];
  else if (length == 38) ++n_len_[2];
  else if (length == 39) ++n_len_[3];
  else if (length == 41) ++n_len_[5];
  else if (length < 64) ++n_len_42_63_;
  else ++n_len_64up_;

  // The frame state the system side reads at the CS_n rise, as the model has it.
  IW_CHECK(chk_, top_->ss_count_o == count_, "ss_count=%d at the CS_n rise, expected %d",
           top_->ss_count_o, count_);
  const int known = shreg_known_;
  const uint64_t mask = (uint64_t{1} << known) - 1;
  IW_CHECK(chk_, (top_->ss_frame_o & mask) == (shreg_ & mask),
           "ss_frame=%010" PRIx64 " at the CS_n rise, expected %010" PRIx64 " (low %d bits)",
           (uint64_t)top_->ss_frame_o, shreg_, known);
  if (!frame_.reset_touched && frame_.miso == MisoMode::kNone && length == 40 &&
      (sent_value >> 38) == 0 && count_ != kFrameBits)
    ++n_short_cut_;

  // Response tear probe: the two responses before this frame differ in every bit of the
  // address echo and data, and all 40 MISO bits were checked.
  if (frame_.probe == Probe::kRspShow && frame_.miso == MisoMode::kResponse &&
      frame_.miso_checked >= kFrameBits && ((rsp_at_fall_ ^ rsp_before_fall_) & kLow37) == kLow37 &&
      (rsp_at_fall_ >> 37) == 1 && (rsp_before_fall_ >> 37) == 1)
    ++n_rsp_tear_;
  if (frame_.miso == MisoMode::kResponse && frame_.miso_checked > 0) {
    const int kind = rsp_at_fall_ == 0 ? 0 : (rsp_at_fall_ >> kRspBusy) & 1 ? 2
                                           : (rsp_at_fall_ >> kRspError) & 1 ? 3 : 1;
    ++n_rsp_kind_[kind];
  }

  IW_CHECK(chk_, !pending_.active, "previous frame still pending at a CS_n rise");
  pending_ = Pending{};
  if (in_reset_ || low_samples_ == 0) {
    // The CS_n synchronizer, held at 1 in reset, never sampled this frame's CS_n low:
    // nothing may be committed for it.
    if (frame_.reset_touched) {
      ++n_touched_;
      ++n_touched_none_;
    }
  } else {
    pending_.active = true;
    // One sample of CS_n low may be lost to the synchronizer's extra cycle.
    pending_.optional = low_samples_ < 2;
    pending_.reset_touched = frame_.reset_touched;
    pending_.at_release = frame_.at_release;
    // A frame in progress at the system reset release is held clear until CS_n rises.
    pending_.valid = count_ == kFrameBits && (shreg_ >> 38) == 0 && !frame_.at_release;
    pending_.frame = shreg_;
    pending_.refuse = frame_.refuse;
    pending_.garbage = frame_.garbage;
    pending_.probe = frame_.probe;
    pending_.tear_old = frame_.tear_old;
    pending_.old_rsp = rsp_model_;
    if (pending_.valid && !pending_.refuse) {
      const bool write = (shreg_ >> 37) & 1;
      const uint32_t addr = (shreg_ >> 32) & 31;
      pending_.new_rsp = (uint64_t{1} << kRspDone) | (uint64_t{addr} << 32) |
                         (write ? 0 : mem_[addr]);
    } else if (pending_.valid) {
      pending_.new_rsp = uint64_t{1} << kRspBusy;
    } else {
      pending_.new_rsp = uint64_t{1} << kRspError;
    }
  }
  ++frames_done_;
  if (!rst_busy_ && !in_reset_ && p_reset_commit_ > 0 && rng_.chance(p_reset_commit_)) {
    // A reset around the commit: from the CS_n rise to past the frame reset release.
    const uint64_t hold =
        rng_.chance(0.5) ? rng_.range(2000, 20000) : rng_.range(20000, 400000);
    arm_reset(rng_.range(1, T(7)), hold);
  }

  // CS_n high time: t_CSH(min), longer, or (bad input) shorter.
  uint64_t csh;
  csh_min_planned_ = false;
  fall_at_sixth_edge_ = false;
  if (p_short_csh_ > 0 && rng_.chance(p_short_csh_)) {
    csh = rng_.range(T(3), T(5));
  } else if (rng_.chance(p_min_csh_)) {
    csh = T(kCshMinClocks);
    csh_min_planned_ = true;
  } else if (rng_.chance(0.9)) {
    csh = T(kCshMinClocks) + rng_.range(0, std::max<uint64_t>(160000, T(12)));
  } else {
    csh = T(kCshMinClocks) + rng_.range(200000, 3000000);
  }
  if (p_foreign_ > 0 && rng_.chance(p_foreign_)) {
    // After the frame reset is released (edge 6 at the latest), a burst of SCLK cycles
    // for another slave, with CS_n held high until well after it.
    const int cycles = static_cast<int>(rng_.range(1, 8));
    const uint64_t start = T(kCshMinClocks + 3) + rng_.range(0, sclk_period_);
    timers_.after(start, [this, cycles] {
      if (cs_low_ || in_reset_ || rst_busy_ || pending_.active || !top_->spi_frame_rst_no) return;
      ++n_foreign_bursts_;
      foreign_active_ = true;
      foreign_left_ = cycles;
      foreign_frame_ = top_->ss_frame_o;
      foreign_count_ = top_->ss_count_o;
      sched_.start(sclk_, 1);
    });
    csh = std::max(csh, start + (cycles + 1) * sclk_period_ + rng_.range(1000, 20000));
    csh_min_planned_ = false;
  }
  if (frames_done_ < frames_target_) timers_.after(csh, [this] { cs_fall_due(); });
}

// The response register model follows a commit (or a frame that is lost).
void Bench::resolve_commit(bool committed) {
  if (committed) {
    rsp_prev_ = rsp_model_;
    rsp_model_ = pending_.new_rsp;
    if (!pending_.valid) ++n_dropped_;
  }
  if (pending_.reset_touched) {
    ++n_touched_;
    if (committed) ++n_touched_committed_;
    else ++n_touched_lost_;
    if (committed && pending_.at_release) ++n_at_release_dropped_;
  }
  pending_.active = false;
}

void Bench::sys_rise() {
  const bool srst_before = top_->sys_rst_no;
  const bool frst_before = top_->spi_frame_rst_no;
  cs_hist_ = (cs_hist_ << 1) | (top_->spi_cs_ni & 1);
  samp_hist_ = (samp_hist_ << 1) | uint64_t{srst_before};
  if (srst_before && !top_->spi_cs_ni) ++low_samples_;
  const bool req = top_->sp_req_o;
  const bool err = top_->sp_frame_err_o;
  const bool write = top_->sp_write_o;
  const uint32_t addr = top_->sp_addr_o;
  const uint32_t wdata = top_->sp_wdata_o;
  const bool grant = top_->ha_spi_grant_i;
  const uint32_t rdata = top_->dr_rdata_i;
  if (!cs_low_) ++csh_edges_;
  if (pending_.active) ++pending_.k;
  const int k = pending_.k;

  if (released_once_ && top_->sys_rst_no && (req || err)) {
    if (!pending_.active) {
      chk_.fail("sp_req=%d sp_frame_err=%d with no frame to commit", req, err);
    } else {
      if (req) {
        if (pending_.req_edge) chk_.fail("frame committed twice");
        pending_.req_edge = k;
        IW_CHECK(chk_, pending_.valid,
                 "invalid frame (count %d, frame %010" PRIx64 ") committed", count_,
                 pending_.frame);
        const uint64_t record =
            (uint64_t{write} << 37) | (uint64_t{addr} << 32) | uint64_t{wdata};
        const uint64_t exp_record = pending_.frame & kLow38;
        if (pending_.probe == Probe::kFrameTear) {
          // Every bit differs between the old and new contents: a mix is named as such.
          const uint64_t old = pending_.tear_old & kLow38;
          const bool mixed = record != exp_record && record != old &&
                             ((record ^ exp_record) & ~(old ^ exp_record) & kLow38) == 0;
          IW_CHECK(chk_, record == exp_record,
                   "frame tear probe: record %010" PRIx64 ", sent %010" PRIx64 ", old %010" PRIx64
                   "%s", record, exp_record, old, mixed ? " (torn: old and new bits mixed)" : "");
          if (((old ^ exp_record) & kLow38) == kLow38) ++n_frame_tear_;
        } else {
          IW_CHECK(chk_, record == exp_record,
                   "commit w=%d a=%02x d=%08x, frame %010" PRIx64, write, addr, wdata,
                   pending_.frame);
        }
        // Landing: the register file stand-in takes the access on this edge.
        if (k > 0 && k <= kLandingMax + 1) ++n_land_[k];
        if ((uint64_t)k > landing_worst_) landing_worst_ = k;
        IW_CHECK(chk_, k >= kLandingMin && k <= kLandingMax,
                 "SPI access at system edge %d after the CS_n rise", k);
        // Without the synchronizer's extra cycle no edge is missed here: edge 3 exactly.
        if (!sync_jitter_)
          IW_CHECK(chk_, k == kLandingMin, "SPI access at system edge %d without jitter", k);
        if (grant) {
          IW_CHECK(chk_, rdata == mem_[addr & 31], "testbench read data not applied");
          if (write) {
            mem_[addr & 31] = wdata;
            ++n_write_landings_;
          } else {
            ++n_read_landings_;
          }
          ++n_granted_;
        } else {
          ++n_refused_;
        }
      }
      if (err) {
        if (pending_.err_edge) chk_.fail("two frame-error pulses for one frame");
        pending_.err_edge = k;
        IW_CHECK(chk_, !pending_.valid, "frame error for a valid frame %010" PRIx64,
                 pending_.frame);
      }
    }
  }

  top_->clk_i = 1;
  settle();
  check_miso_stable("a system clock edge");

  if (top_->rst_ni) ++edges_since_release_;
  if (fall_at_sixth_edge_ && csh_edges_ >= kCshMinClocks) {
    fall_at_sixth_edge_ = false;
    timers_.after(1, [this] { cs_fall(); });
  }
  if (!top_->sys_rst_no) {
    IW_CHECK(chk_, !top_->spi_frame_rst_no, "frame reset released during system reset");
    if (released_once_) IW_CHECK(chk_, top_->sp_rsp_o == 0, "response not cleared by reset");
    return;
  }
  if (!srst_before && cs_low_) frame_.at_release = true;
  const uint64_t rsp = top_->sp_rsp_o;
  const bool frst = top_->spi_frame_rst_no;

  // Synchronized CS_n low.
  if ((cs_hist_ & 0xF) == 0 && (samp_hist_ & 0xF) == 0xF)
    IW_CHECK(chk_, top_->sp_frame_active_o, "sp_frame_active_o=0 in a frame");
  if ((cs_hist_ & 0xF) == 0xF)
    IW_CHECK(chk_, !top_->sp_frame_active_o, "sp_frame_active_o=1 with CS_n high");

  // The frame reset as the flop of this edge sees the synchronized CS_n: the sample of two
  // edges back, or with the synchronizer's extra cycle three; only real samples count as
  // CS_n seen high, not the synchronizer's reset value.
  const bool s2 = (cs_hist_ >> 2) & 1, r2 = (samp_hist_ >> 2) & 1;
  const bool s3 = (cs_hist_ >> 3) & 1, r3 = (samp_hist_ >> 3) & 1;
  const bool seen_high_may = r2 && (s2 || (sync_jitter_ && r3 && s3));
  const bool seen_high_sure = r2 && s2 && (!sync_jitter_ || !r3 || s3);
  const bool frst_rose = !frst_before && frst, frst_fell = frst_before && !frst;
  if (frst_rose)
    IW_CHECK(chk_, seen_high_may,
             "frame reset released before the synchronized CS_n was seen high");
  if (frst_fell)
    IW_CHECK(chk_, pending_.active && !pending_.frst_low_edge,
             "frame reset asserted outside a commit");
  if (!frst_before && !frst) {
    ++n_frst_held_;
    IW_CHECK(chk_, !seen_high_sure, "frame reset still held with CS_n seen high");
  }

  if (pending_.active) {
    if (k < 16) pending_.rsp_after[k] = rsp;
    if (frst_fell && pending_.frst_low_edge == 0) pending_.frst_low_edge = k;
    const int low = pending_.frst_low_edge;
    const int e = low ? low - 1 : 0;  // the commit edge is the one before the frame reset
    if (low && k >= low)
      IW_CHECK(chk_, rsp == pending_.new_rsp,
               "response %010" PRIx64 " after edge %d, expected %010" PRIx64 " since the commit", rsp,
               k, pending_.new_rsp);
    if (low && k == low) {
      if (sclk_on_frst_ && cs_low_) {
        sclk_on_frst_ = false;
        sclk_stopping_ = false;
        sched_.start(sclk_, rng_.range(1, sys_period_ / 2));
      }
      IW_CHECK(chk_, e >= kLandingMin && e <= kLandingMax && (sync_jitter_ || e == kLandingMin),
               "frame committed at system edge %d after the CS_n rise", e);
      IW_CHECK(chk_, e >= 1 && pending_.rsp_after[e] == pending_.new_rsp,
               "response after the commit edge %d = %010" PRIx64 ", expected %010" PRIx64, e,
               e >= 1 ? pending_.rsp_after[e] : 0, pending_.new_rsp);
      for (int i = 1; i < e; ++i)
        IW_CHECK(chk_, pending_.rsp_after[i] == pending_.old_rsp,
                 "response %010" PRIx64 " after edge %d, before the commit edge %d",
                 pending_.rsp_after[i], i, e);
      if (pending_.valid)
        IW_CHECK(chk_, pending_.req_edge == e, "sp_req_o at edge %d, commit edge %d",
                 pending_.req_edge, e);
      else
        IW_CHECK(chk_, pending_.req_edge == 0, "sp_req_o for an invalid frame");
    }
    if (low && k == low + 1) {
      // One clock when CS_n is still seen high (t_CSH(min) or more); otherwise it is
      // held until CS_n is seen high, as checked above.
      ++n_frst_pulses_;
      if (!pending_.valid) {
        IW_CHECK(chk_, pending_.err_edge == e || pending_.err_edge == e + 1,
                 "frame error at edge %d for the commit at edge %d", pending_.err_edge, e);
        if (pending_.err_edge) ++n_err_pulses_;
      }
      resolve_commit(true);
    } else if (!low && k >= kLandingMax + 2) {
      if (pending_.optional && !pending_.req_edge && !pending_.err_edge) {
        // Lost: CS_n rose before the synchronizer could have seen it low.
        for (int i = 1; i <= k && i < 16; ++i)
          IW_CHECK(chk_, pending_.rsp_after[i] == pending_.old_rsp,
                   "response changed after edge %d for a lost frame", i);
        resolve_commit(false);
      } else {
        chk_.fail("frame not committed within %d system edges of the CS_n rise", kLandingMax);
        resolve_commit(false);
      }
    }
  } else if (released_once_) {
    IW_CHECK(chk_, rsp == rsp_model_,
             "response %010" PRIx64 " changed outside a commit, expected %010" PRIx64, rsp,
             rsp_model_);
  }
}

void Bench::arm_reset(uint64_t delay_ps, uint64_t hold_ps) {
  rst_busy_ = true;
  timers_.after(delay_ps, [this, hold_ps] { reset_assert(hold_ps); });
}

void Bench::reset_assert(uint64_t hold_ps) {
  top_->rst_ni = 0;
  settle();
  in_reset_ = true;
  ++n_resets_;
  // Asynchronous assertion: the port, its response and the frame reset at once.
  IW_CHECK(chk_, !top_->sys_rst_no && !top_->spi_frame_rst_no && top_->sp_rsp_o == 0,
           "rst_ni low: sys_rst_no=%d frame reset=%d response %010" PRIx64, top_->sys_rst_no,
           top_->spi_frame_rst_no, (uint64_t)top_->sp_rsp_o);
  if (pending_.active) {
    // Around the commit: it has happened once already, or it never will.
    ++n_rst_commit_;
    pending_.reset_touched = true;
    const bool done = pending_.req_edge || pending_.err_edge;
    if (done) ++n_rst_commit_done_;
    else ++n_rst_commit_lost_;
    resolve_commit(done);
  } else if (cs_low_) {
    ++n_rst_mid_frame_;
  } else {
    ++n_rst_idle_;
  }
  if (cs_low_) {
    frame_.reset_touched = true;
    frame_.miso = MisoMode::kZero;
  }
  last_miso_ = top_->spi_miso_o;  // the response clears here, asynchronously
  check_miso("at a system reset");
  rsp_model_ = 0;
  rsp_prev_ = 0;
  low_samples_ = 0;
  samp_hist_ = 0;  // the synchronizer's samples so far are cleared with it
  timers_.after(hold_ps, [this] { reset_release(); });
}

void Bench::reset_release() {
  top_->rst_ni = 1;
  settle();
  check_miso_stable("the rst_ni release");
  in_reset_ = false;
  rst_busy_ = false;
  released_once_ = true;
  edges_since_release_ = 0;
}

int Bench::run() {
  clk_phase_ = rng_.range(1, sys_period_ - 1);
  clk_ = sched_.add_clock(sys_period_, clk_phase_, args_.num("sys_jitter", 0));
  sclk_ = sched_.add_clock(sclk_period_, 0, args_.num("sclk_jitter", 0), false);

  top_->clk_i = 0;
  top_->spi_sclk_i = 0;
  top_->spi_cs_ni = 1;
  top_->spi_mosi_i = 0;
  top_->rst_ni = 1;
  settle();
  top_->rst_ni = 0;  // a falling edge, so that the asynchronous resets act
  settle();
  // A reset that starts at 0 never falls, and the simulator applies an asynchronous
  // reset only on an event: the port's flops take it at their first clock edges, and
  // then one SCLK pulse with CS_n high (another slave's traffic) lets the held frame
  // reset clear the SCLK flops, as the level would.
  timers_.after(T(2) + 1, [this] {
    top_->spi_sclk_i = 1;
    settle();
    top_->spi_sclk_i = 0;
    settle();
  });
  rst_busy_ = true;
  const uint64_t release = T(3) + rng_.range(20000, 100000);
  timers_.after(release, [this] { reset_release(); });
  timers_.after(release + rng_.range(std::max<uint64_t>(20000, T(8)), 200000 + T(8)),
                [this] { cs_fall(); });

  iw::Scheduler::Edge edge;
  while (sched_.next(edge)) {
    chk_.set_time(sched_.now());
    context_->time(sched_.now());  // assertion messages carry the same picoseconds
    if (edge.clock == clk_) {
      if (edge.rising) {
        if (!watchdog_.tick()) break;
        sys_rise();
      } else {
        top_->clk_i = 0;
        settle();
        check_miso_stable("a system clock edge");
      }
    } else if (edge.clock == sclk_) {
      if (foreign_active_) foreign_edge(edge.rising);
      else if (edge.rising) sclk_rise();
      else sclk_fall();
    } else {
      timers_.handle(edge);
    }
    if (frames_done_ >= frames_target_ && !pending_.active && !cs_low_ && !in_reset_ &&
        !rst_busy_)
      break;
  }
  return finish();
}

int Bench::finish() {
  std::printf("INFO spi: system clock %" PRIu64 " ps (phase %" PRIu64 " ps), SCLK %" PRIu64
              " ps, synchronizer jitter %s\n",
              sys_period_, clk_phase_, sclk_period_, sync_jitter_ ? "on" : "off");
  std::printf("INFO spi: frames %" PRIu64 "; of 0/1/38/39/40/41 bits %" PRIu64 "/%" PRIu64
              "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 ", 42-63 bits %" PRIu64
              ", 64-110 bits %" PRIu64 "; 40 bits with leading 01/10/11 %" PRIu64 "/%" PRIu64
              "/%" PRIu64 "\n",
              frames_done_, n_len_[0], n_len_[1], n_len_[2], n_len_[3], n_len_[4], n_len_[5],
              n_len_42_63_, n_len_64up_, n_lead_one_[1], n_lead_one_[2], n_lead_one_[3]);
  std::printf("INFO spi: accesses granted %" PRIu64 " (writes %" PRIu64 ", reads %" PRIu64
              "), refused %" PRIu64 "; dropped %" PRIu64 " (frame-error pulses %" PRIu64
              "); frame resets %" PRIu64 "\n",
              n_granted_, n_write_landings_, n_read_landings_, n_refused_, n_dropped_,
              n_err_pulses_, n_frst_pulses_);
  std::printf("INFO spi: landing at system edge 3/4/5 after the CS_n rise %" PRIu64 "/%" PRIu64
              "/%" PRIu64 ", worst %" PRIu64 " (budget %d)\n",
              n_land_[3], n_land_[4], n_land_[5], landing_worst_, kLandingMax);
  std::printf("INFO spi: MISO bits checked %" PRIu64 " (at the CS_n fall %" PRIu64
              ", zero after a reset %" PRIu64 "); responses shown zero/DONE/BUSY/ERROR %" PRIu64
              "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "; MISO_OE checks %" PRIu64 "\n",
              n_miso_checks_, n_miso_first_, n_miso_zero_, n_rsp_kind_[0], n_rsp_kind_[1],
              n_rsp_kind_[2], n_rsp_kind_[3], n_oe_checks_);
  std::printf("INFO spi: CS_n high exactly 6 system clocks %" PRIu64 " (6 periods to the ps %" PRIu64
              "), frame reset released at the CS_n fall %" PRIu64 "; CS_n high under 6 clocks %" PRIu64
              " (next frame cut %" PRIu64 ")\n",
              n_min_csh_, n_min_csh_exact_ps_, n_frst_at_fall_, n_short_csh_, n_short_cut_);
  std::printf("INFO spi: SCLK bursts with CS_n high %" PRIu64 " (%" PRIu64 " edges, frame state held)\n",
              n_foreign_bursts_, n_foreign_edges_);
  std::printf("INFO spi: tear probes checked: frame records %" PRIu64 ", responses on MISO %" PRIu64
              "\n",
              n_frame_tear_, n_rsp_tear_);
  std::printf("INFO spi: resets %" PRIu64 " (mid-frame %" PRIu64 ", around a commit %" PRIu64
              " [after it %" PRIu64 ", before it %" PRIu64 "], idle %" PRIu64
              "); frames touched %" PRIu64 ": committed once %" PRIu64 " (in progress at the release, "
              "dropped %" PRIu64 "), not committed %" PRIu64 ", never seen %" PRIu64
              "; edges with the frame reset held %" PRIu64 "\n",
              n_resets_, n_rst_mid_frame_, n_rst_commit_, n_rst_commit_done_, n_rst_commit_lost_,
              n_rst_idle_, n_touched_, n_touched_committed_, n_at_release_dropped_,
              n_touched_lost_, n_touched_none_, n_frst_held_);
  std::printf("MEASURE spi_landing_worst=%" PRIu64 "\n", landing_worst_);

  // What the run's arguments ask for must have happened.
  IW_CHECK(chk_, frames_done_ >= frames_target_, "only %" PRIu64 " frames sent", frames_done_);
  IW_CHECK(chk_, n_write_landings_ > 0 && n_read_landings_ > 0, "no landing measured");
  IW_CHECK(chk_, n_granted_ > 0 && (p_refuse_ == 0 || (n_refused_ > 0 && n_rsp_kind_[2] > 0)),
           "grant, refusal or BUSY response not seen");
  IW_CHECK(chk_, n_rsp_kind_[1] > 0, "no DONE response checked on MISO");
  if (sync_jitter_)
    IW_CHECK(chk_, n_land_[3] > 0 && n_land_[4] > 0,
             "synchronizer jitter on, but commits not seen at both edge 3 and 4");
  if (p_bad_ > 0.1)
    IW_CHECK(chk_, n_len_[0] && n_len_[1] && n_len_[2] && n_len_[3] && n_len_[5] &&
                       n_len_42_63_ && n_len_64up_ && n_lead_one_[1] && n_lead_one_[2] &&
                       n_lead_one_[3] && n_err_pulses_ && n_rsp_kind_[3],
             "not every frame length, leading-bit case or ERROR response reached");
  if (p_min_csh_ > 0) IW_CHECK(chk_, n_min_csh_ >= 20, "t_CSH minimum reached %" PRIu64 " times",
                               n_min_csh_);
  if (p_short_csh_ > 0) IW_CHECK(chk_, n_short_csh_ > 0 && n_short_cut_ > 0,
                                 "short CS_n high time or a cut frame not reached");
  if (p_foreign_ > 0) IW_CHECK(chk_, n_foreign_bursts_ > 0, "no SCLK burst with CS_n high");
  if (p_tear_ > 0) IW_CHECK(chk_, n_frame_tear_ > 0, "no frame tear probe checked");
  if (p_rsp_probe_ > 0) IW_CHECK(chk_, n_rsp_tear_ > 0, "no response tear probe checked");
  if (p_reset_ > 0) IW_CHECK(chk_, n_rst_mid_frame_ > 0, "no reset mid-frame");
  if (p_reset_pre_ > 0) IW_CHECK(chk_, n_at_release_dropped_ > 0,
                                 "no frame in progress at a reset release");
  if (p_reset_commit_ > 0)
    IW_CHECK(chk_, n_rst_commit_done_ > 0 && n_rst_commit_lost_ > 0,
             "resets around the commit did not fall both before and after it");
  top_->final();
  IW_CHECK(chk_, context_->errorCount() == 0, "%d assertion failures in the bound checkers",
           context_->errorCount());
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
