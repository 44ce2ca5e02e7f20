// Pin-level SPI master, mode 0 (CPOL 0, CPHA 0), MSB first, on iw::Scheduler: frames
// of any length, SCLK stopped between frames, CS_n lead, lag and high times per frame
// down to the specification's 6-system-clock minimum. MOSI changes at the CS_n fall and
// on falling SCLK; MISO is sampled just before each rising SCLK edge.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "iw_sim.h"

namespace iw {

class SpiDriver {
 public:
  struct Timing {
    uint64_t gap_ps = 12000;   // CS_n high before this frame, from the previous CS_n rise
    uint64_t lead_ps = 20000;  // CS_n fall to the first rising SCLK edge
    uint64_t lag_ps = 20000;   // last falling SCLK edge (or lead, for 0 bits) to CS_n rise
  };
  struct Frame {
    int id = -1;
    std::vector<bool> mosi;  // in send order (MSB first)
    std::vector<bool> miso;  // sampled before each rising edge
    Timing timing;
    uint64_t tag = 0;  // free for the testbench
    uint64_t cs_fall_ps = 0, cs_rise_ps = 0;
    bool done = false;
  };

  std::function<void(const Frame&)> on_cs_fall;
  std::function<void(const Frame&)> on_cs_rise;

  SpiDriver(Scheduler& sched, OneShotTimers& timers, uint64_t period_ps, uint64_t jitter_ps)
      : sched_(sched), timers_(timers) {
    sclk_ = sched_.add_clock(period_ps, 0, jitter_ps, false);
  }

  int clock() const { return sclk_; }
  // Least delay from queueing a frame (with the bus idle) to its CS_n fall: a testbench
  // sets it per seed so that CS_n's phase against clk_i is random.
  void set_start_phase(uint64_t ps) { start_phase_ps_ = ps; }
  // The frame being shifted (-1 between frames) and its rising SCLK edges so far.
  int active() const { return active_; }
  size_t edges_in_frame() const { return count_; }
  bool cs_n() const { return cs_n_; }
  bool mosi() const { return mosi_; }
  bool idle() const { return queue_.empty() && active_ < 0 && !waiting_; }
  bool in_frame() const { return active_ >= 0; }
  const Frame& frame(int id) const { return frames_[id]; }

  // Queues a frame of any length; bits in send order.
  int send(const std::vector<bool>& bits, Timing timing, uint64_t tag = 0) {
    Frame f;
    f.id = (int)frames_.size();
    f.mosi = bits;
    f.timing = timing;
    f.tag = tag;
    frames_.push_back(f);
    queue_.push_back(f.id);
    kick();
    return f.id;
  }
  // A word of nbits, sent MSB first.
  int send_word(uint64_t word, int nbits, Timing timing, uint64_t tag = 0) {
    std::vector<bool> bits;
    for (int i = nbits - 1; i >= 0; --i) bits.push_back(i < 64 && ((word >> i) & 1));
    return send(bits, timing, tag);
  }
  // The MISO bits of a frame as a word, first bit as the MSB of nbits.
  static uint64_t word(const std::vector<bool>& bits) {
    uint64_t w = 0;
    for (bool b : bits) w = (w << 1) | uint64_t(b);
    return w;
  }

  void pre_edge(const Scheduler::Edge& edge, bool miso) {
    if (edge.clock != sclk_ || !edge.rising || active_ < 0) return;
    Frame& f = frames_[active_];
    f.miso.push_back(miso);
    ++count_;
  }
  // Returns true when a pin changed.
  bool post_edge(const Scheduler::Edge& edge) {
    if (edge.clock != sclk_ || active_ < 0) return false;
    Frame& f = frames_[active_];
    if (edge.rising) {
      if (count_ >= f.mosi.size()) sched_.stop(sclk_);
      return false;
    }
    if (count_ < f.mosi.size()) {
      bool changed = mosi_ != f.mosi[count_];
      mosi_ = f.mosi[count_];
      return changed;
    }
    if (!sched_.running(sclk_)) timers_.after(f.timing.lag_ps, [this] { cs_rise(); });
    return false;
  }

  // Set when a timer changed a pin; the testbench applies and clears it.
  bool pin_change_ = false;

 private:
  void kick() {
    if (active_ >= 0 || waiting_ || queue_.empty()) return;
    uint64_t now = sched_.now();
    uint64_t due = last_rise_ps_ + frames_[queue_.front()].timing.gap_ps;
    uint64_t soonest = now + (start_phase_ps_ ? start_phase_ps_ : 1);
    waiting_ = true;
    timers_.after((due > soonest ? due : soonest) - now, [this] { cs_fall(); });
  }
  void cs_fall() {
    waiting_ = false;
    active_ = queue_.front();
    queue_.pop_front();
    Frame& f = frames_[active_];
    count_ = 0;
    cs_n_ = false;
    if (!f.mosi.empty()) mosi_ = f.mosi[0];
    f.cs_fall_ps = sched_.now();
    pin_change_ = true;
    if (f.mosi.empty())
      timers_.after(f.timing.lead_ps + f.timing.lag_ps, [this] { cs_rise(); });
    else
      sched_.start(sclk_, f.timing.lead_ps);
    if (on_cs_fall) on_cs_fall(f);
  }
  void cs_rise() {
    Frame& f = frames_[active_];
    cs_n_ = true;
    f.cs_rise_ps = sched_.now();
    f.done = true;
    last_rise_ps_ = sched_.now();
    pin_change_ = true;
    int id = active_;
    active_ = -1;
    if (on_cs_rise) on_cs_rise(frames_[id]);
    kick();
  }

  Scheduler& sched_;
  OneShotTimers& timers_;
  int sclk_;
  bool cs_n_ = true, mosi_ = false;
  std::deque<int> queue_;
  std::deque<Frame> frames_;  // a deque: references stay valid while frames are queued
  int active_ = -1;
  bool waiting_ = false;
  size_t count_ = 0;
  uint64_t last_rise_ps_ = 0;
  uint64_t start_phase_ps_ = 0;
};

}  // namespace iw
