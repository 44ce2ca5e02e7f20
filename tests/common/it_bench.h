// Bench pieces for imp_trace alone: clock, bus, trigger and register drivers, and a
// scoreboard stepping the reference model on every edge and comparing reg_rdata_o with
// it before each (the read of the addressed register on every clock: reads, writes and
// idle clocks, which present a random address with reg_valid_i = 0); host routines read
// a segment through the data window ("Readout"). Inside a PIN window opened by the
// includer, a second model with PIN one clock late stands for the synchronizer's other
// allowed landing. The includer defines IT_DEPTH, IT_SEG_MAX and IT_TS_W as built and
// includes its Verilated top first.
#pragma once

#include <verilated.h>

#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "it_model.h"
#include "iw_sim.h"

namespace itb {

constexpr uint32_t kCoverAll = 0xFFFFFFFFu;

template <class Top>
class Bench {
 public:
  Bench(int argc, char** argv, const std::string& name)
      : args(argc, argv),
        rng(args.num("seed", 1)),
        chk(name),
        wd(chk, args.num("max_cycles", 3000000)),
        model(it::Config{IT_DEPTH, IT_SEG_MAX, IT_TS_W}),
        idle_rng_(args.num("seed", 1) ^ 0x9E3779B97F4A7C15ull),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    top_ = new Top(ctx_.get());
    trace_ = args.has("trace");
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->test_mode_i = 0;
    apply(it::Inputs{});
    top_->eval();
    // rst_ni falls (an edge the simulator sees), clocks run in reset, then release.
    set_reset(false);
    idle(uint64_t(rng.range(3, 8)));
    set_reset(true);
    idle(6);
  }
  ~Bench() {
    top_->final();
    delete top_;
  }
  Top* dut() { return top_; }

  // ---- Stimulus ------------------------------------------------------------------
  // Called before each edge to drive the bus slot and the trigger sources; they
  // receive the inputs of the previous clock (levels persist unless changed).
  std::function<void(it::Inputs&)> bus_gen;
  std::function<void(it::Inputs&)> trig_gen;
  std::function<void()> on_edge;  // after each edge and its model compare
  it::Inputs drive;

  // ---- Clocks and accesses -------------------------------------------------------
  // One clock: the access (if valid) is presented before the edge; returns the read
  // data sampled on the access edge (checked against the model).
  uint32_t clock(bool valid, bool write, uint32_t addr, uint32_t wdata) {
    if (wd.expired() || stopped_) {
      stopped_ = true;
      return 0;
    }
    if (bus_gen) bus_gen(drive);
    if (trig_gen) trig_gen(drive);
    drive.reg_valid = valid;
    drive.reg_write = write;
    drive.reg_addr = addr & 0xFFu;
    drive.reg_wdata = wdata;
    apply(drive);
    top_->eval();
    uint32_t rdata = top_->reg_rdata_o;
    bool functional = rst_n_ && release_edges_ >= 2;
    // The late landing's inputs: this clock's, with PIN as driven on the clock before.
    it::Inputs late_drive = drive;
    late_drive.trig_pin = late_pin_;
    late_pin_ = drive.trig_pin;
    if (functional) {
      // reg_rdata_o is the addressed register's read whatever reg_valid_i and reg_write_i
      // ("Register port"); only the side effect needs a read.
      uint32_t want = model.read_value(addr);
      bool match = rdata == want;
      if (pin_window_) {
        // Either landing is allowed, but one landing for the whole window: a value is
        // accepted if it is the read of a landing that matched every earlier clock.
        uint32_t want_late = late_model_.read_value(addr);
        const bool nominal_before = nominal_ok_, late_before = late_ok_;
        nominal_ok_ = nominal_ok_ && rdata == want;
        late_ok_ = late_ok_ && rdata == want_late;
        match = nominal_ok_ || late_ok_;
        if (!match)
          chk.fail("cycle %llu: %s 0x%02X in a PIN window: reg_rdata_o 0x%08X, model 0x%08X "
                   "(%s), model with PIN one clock late 0x%08X (%s)",
                   (unsigned long long)cyc_,
                   !valid ? "no access at" : write ? "write of" : "read of", addr & 0xFFu,
                   rdata, want, nominal_before ? "followed so far" : "left earlier", want_late,
                   late_before ? "followed so far" : "left earlier");
      } else if (!match) {
        chk.fail("cycle %llu: %s 0x%02X: reg_rdata_o 0x%08X, model 0x%08X",
                 (unsigned long long)cyc_,
                 !valid ? "no access at" : write ? "write of" : "read of", addr & 0xFFu, rdata,
                 want);
      }
      if (!match) {
        if (++mismatches_ > 200) stopped_ = true;
      } else {
        chk.count_check();
      }
    }
    if (trace_ && valid)
      std::printf("TRACE %llu %s 0x%02X 0x%08X\n", (unsigned long long)cyc_, write ? "W" : "R",
                  addr & 0xFFu, write ? wdata : rdata);
    ++cyc_;
    ctx_->time(cyc_ * 2000);
    top_->clk_i = 1;
    top_->eval();
    if (functional)
      model.step(drive);
    else
      model.reset();
    if (pin_window_) {
      if (functional)
        late_model_.step(late_drive);
      else
        late_model_.reset();
    }
    if (rst_n_ && release_edges_ < 2) ++release_edges_;
    if (trace_)
      std::printf("TRACE %llu model %s\n", (unsigned long long)cyc_, model.debug().c_str());
    ctx_->time(cyc_ * 2000 + 1000);
    top_->clk_i = 0;
    top_->eval();
    if (ctx_->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      stopped_ = true;
    }
    wd.tick();
    if (on_edge) on_edge();
    return rdata;
  }
  uint32_t read(uint32_t addr) { return clock(true, false, addr, 0); }
  void write(uint32_t addr, uint32_t data) { clock(true, true, addr, data); }
  // Clocks with no access: reg_valid_i = 0 with a random address, write bit and data
  // (from a generator of their own, so that the stimulus of a seed is unchanged), each
  // clock's reg_rdata_o compared with the model's read of that address.
  void idle(uint64_t n) {
    for (uint64_t i = 0; i < n && alive(); ++i) {
      static const uint32_t kMap[] = {it::reg::kControl, it::reg::kConfig, it::reg::kStatus,
                                      it::reg::kPre,     it::reg::kPost,   it::reg::kTrigSel,
                                      it::reg::kQualCtrl, it::reg::kQualAddr,
                                      it::reg::kQualAddrMask, it::reg::kId, it::reg::kRdPtr,
                                      it::reg::kRdData};
      uint64_t r = idle_rng_.range(0, 99);
      uint32_t addr = r < 60   ? kMap[idle_rng_.range(0, sizeof kMap / sizeof kMap[0] - 1)]
                      : r < 85 ? it::reg::kSegBase + uint32_t(idle_rng_.range(0, 31))
                               : uint32_t(idle_rng_.bits(8));
      clock(false, idle_rng_.chance(0.5), addr, uint32_t(idle_rng_.bits(32)));
    }
  }
  // rst_ni changes between edges, asynchronously to the access.
  void set_reset(bool level) {
    rst_n_ = level;
    if (!level) {
      release_edges_ = 0;
      model.reset();
      ++resets_;
    }
    top_->rst_ni = level;
    top_->eval();
  }
  // A PIN window: under +iw_sync_jitter the PIN synchronizer's first flop may see a
  // change one edge late (iw_sync: a random extra cycle on each change), and the
  // trigger is that of the slot after the edge at which it first sees PIN high
  // ("Trigger"). From pin_window_begin(), called before the clock whose drive changes
  // PIN, to pin_window_end(), reg_rdata_o is compared with the model and with a copy
  // stepped with PIN one clock late, and must follow one of the two on every clock;
  // outside a window the compare is exact. The includer keeps PIN steady otherwise in
  // the window and makes it long enough for both landings to leave the same state,
  // which pin_window_end() checks on the two models' reads of every address.
  void pin_window_begin() {
    late_model_ = model;
    late_pin_ = drive.trig_pin;
    nominal_ok_ = true;
    late_ok_ = true;
    pin_window_ = true;
    ++pin_windows_;
  }
  void pin_window_end() {
    pin_window_ = false;
    if (!nominal_ok_ && late_ok_) ++pin_windows_late_;
    for (uint32_t addr = 0; addr < 0x100u; ++addr) {
      uint32_t want = model.read_value(addr);
      uint32_t want_late = late_model_.read_value(addr);
      if (want != want_late) {
        chk.fail("cycle %llu: model self-check: at the end of a PIN window 0x%02X reads "
                 "0x%08X, with PIN one clock late 0x%08X",
                 (unsigned long long)cyc_, addr, want, want_late);
        stopped_ = true;
        break;
      }
    }
  }
  uint64_t pin_windows() const { return pin_windows_; }
  // Windows where only the late landing matched the design.
  uint64_t pin_windows_late() const { return pin_windows_late_; }
  bool alive() const { return !stopped_ && !wd.expired(); }
  uint64_t cycle() const { return cyc_; }
  uint64_t resets() const { return resets_; }

  // ---- Host-level routines ---------------------------------------------------------
  struct Setup {
    int seg_log2 = 0;
    bool ring = false;
    uint32_t pre = 0, post = 0, trig_sel = 0, qual_ctrl = it::reg::kQualAll, qual_addr = 0,
             qual_mask = 0;
  };
  void configure(const Setup& s) {
    write(it::reg::kConfig, uint32_t(s.seg_log2) | (s.ring ? it::reg::kCfgRing : 0));
    write(it::reg::kPre, s.pre);
    write(it::reg::kPost, s.post);
    write(it::reg::kTrigSel, s.trig_sel);
    write(it::reg::kQualAddr, s.qual_addr);
    write(it::reg::kQualAddrMask, s.qual_mask);
    write(it::reg::kQualCtrl, s.qual_ctrl);
  }
  void command(uint32_t bits) { write(it::reg::kControl, bits); }
  uint32_t status() { return read(it::reg::kStatus); }

  // Reads the whole of segment s through the window (RD_PTR = (s, 0), then per entry:
  // word 0 until READY or END, then words 1 and 2) and compares every entry with the
  // model's list; returns the entries read. Each access is also compared cycle by
  // cycle. `poll_limit` bounds the clocks spent polling one entry.
  std::vector<it::Entry> read_segment(int seg, uint64_t poll_limit = 200000) {
    std::vector<it::Entry> got;
    std::vector<it::Entry> want = model.seg_entries_log(seg);
    std::vector<it::Entry> want_ram = model.seg_entries_ram(seg);
    IW_CHECK(chk, want == want_ram,
             "model self-check: segment %d log and RAM views differ (%zu, %zu entries)", seg,
             want.size(), want_ram.size());
    uint32_t len = model.seg(seg).len();
    const it::SegInfo info = model.seg(seg);
    // The segment may be reopened (RING) or cleared (ARM) while it is read; the window
    // then shows END, which every access's compare checks; the entry compare stops.
    auto changed = [&] {
      const it::SegInfo& now = model.seg(seg);
      bool same = now.closed == info.closed && now.triggered == info.triggered &&
                  now.trig_off == info.trig_off && now.len() == info.len();
      if (!same) ++reads_cut_;
      return !same;
    };
    write(it::reg::kRdPtr, it::reg::rd_ptr(seg, 0));
    uint64_t ptr_edge = cyc_;
    for (uint32_t i = 0; i <= len && alive(); ++i) {
      uint32_t w0 = 0;
      uint64_t start = cyc_;
      for (;;) {
        w0 = read(it::reg::kRdData);
        if (changed() || !alive()) return got;
        if (w0 & (it::reg::kRdReady | it::reg::kRdEnd)) break;
        if (cyc_ - start > poll_limit) {
          chk.fail("segment %d entry %u: READY and END still 0 after %llu clocks", seg, i,
                   (unsigned long long)poll_limit);
          stopped_ = true;
          return got;
        }
        ++polls_;
      }
      uint64_t latency = cyc_ - ptr_edge;  // access edge of the READY read minus pointer edge
      if (i == len) {
        IW_CHECK(chk, (w0 & it::reg::kRdEnd) && !(w0 & it::reg::kRdReady),
                 "segment %d: after %u entries word 0 is 0x%08X, expected END", seg, len, w0);
        break;
      }
      if (!(w0 & it::reg::kRdReady)) {
        chk.fail("segment %d entry %u of %u: END before the segment's length (word 0 0x%08X)",
                 seg, i, len, w0);
        break;
      }
      if (latency < ready_latency_min_) ready_latency_min_ = latency;
      if (latency > ready_latency_max_) ready_latency_max_ = latency;
      it::Entry e;
      e.ctrl = w0 & 31u;
      e.delta = (w0 >> it::reg::kRdDeltaLsb) & model.ts_max();
      e.gap = (w0 & it::reg::kRdGap) != 0;
      e.addr = read(it::reg::kRdData);
      e.data = read(it::reg::kRdData);
      ptr_edge = cyc_;
      if (changed()) return got;
      got.push_back(e);
      ++entries_read_;
      if (i < want.size() && !(e == want[i]))
        chk.fail("segment %d entry %u: read A=%08X D=%08X C=%02X delta=%u gap=%d, expected "
                 "A=%08X D=%08X C=%02X delta=%u gap=%d (slot %llu)",
                 seg, i, e.addr, e.data, e.ctrl, e.delta, e.gap, want[i].addr, want[i].data,
                 want[i].ctrl, want[i].delta, want[i].gap, (unsigned long long)want[i].slot);
      else
        chk.count_check();
    }
    return got;
  }

  // Prints the figures and the verdict.
  int finish() {
    idle(4);
    std::printf("MEASURE cycles=%llu stored=%llu triggers=%llu entries_read=%llu polls=%llu\n",
                (unsigned long long)cyc_, (unsigned long long)model.stored(),
                (unsigned long long)model.triggers(), (unsigned long long)entries_read_,
                (unsigned long long)polls_);
    if (reads_cut_)
      std::printf("MEASURE segment_reads_cut_by_reopen=%llu\n", (unsigned long long)reads_cut_);
    if (entries_read_)
      std::printf("MEASURE ready_latency_min=%llu ready_latency_max=%llu\n",
                  (unsigned long long)ready_latency_min_, (unsigned long long)ready_latency_max_);
    std::string covered, missed;
    for (int c = 0; c < it::kCovCount; ++c)
      (model.cover(c) ? covered : missed) += std::string(" ") + it::kCoverNames[c];
    std::printf("COVER hit:%s\n", covered.c_str());
    std::printf("COVER not hit:%s\n", missed.empty() ? " (none)" : missed.c_str());
    return chk.finish();
  }

  iw::Args args;
  iw::Rng rng;
  iw::Checker chk;
  iw::Watchdog wd;
  it::Model model;

 private:
  void apply(const it::Inputs& in) {
    top_->bus_valid_i = in.bus_valid;
    top_->bus_addr_i = in.addr;
    top_->bus_data_i = in.data;
    top_->bus_ctrl_i = in.ctrl & 31u;
    top_->trig_break_i = in.trig_break;
    top_->trig_wp_i = in.trig_wp & 7u;
    top_->trig_pin_i = in.trig_pin;
    top_->reg_valid_i = in.reg_valid;
    top_->reg_write_i = in.reg_write;
    top_->reg_addr_i = in.reg_addr & 0xFFu;
    top_->reg_wdata_i = in.reg_wdata;
  }

  iw::Rng idle_rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  Top* top_ = nullptr;
  bool trace_ = false;
  bool stopped_ = false;
  bool rst_n_ = true;
  int release_edges_ = 2;
  uint64_t cyc_ = 0, resets_ = 0, mismatches_ = 0;
  it::Model late_model_{it::Config{IT_DEPTH, IT_SEG_MAX, IT_TS_W}};
  bool late_pin_ = false;
  bool pin_window_ = false, nominal_ok_ = true, late_ok_ = true;
  uint64_t pin_windows_ = 0, pin_windows_late_ = 0;

 public:
  uint64_t entries_read_ = 0, polls_ = 0, reads_cut_ = 0;
  uint64_t ready_latency_min_ = ~uint64_t(0), ready_latency_max_ = 0;
};

// Random bus traffic with idle gaps: bursts of valid slots (every clock, or thinned),
// short gaps, and now and then a gap longer than the timestamp's MAX. D carries a
// running sequence number of valid slots in its low half when `seq_data` is set.
class BusTraffic {
 public:
  BusTraffic(iw::Rng& rng, uint32_t ts_max) : rng_(rng), ts_max_(ts_max) {}
  double p_long_gap = 0.01;
  double density = 0.7;
  bool seq_data = false;
  bool every_clock = false;
  uint32_t addr_base = 0, addr_rand_mask = 0xFFFFFFFFu;
  bool hold_idle = false;  // no valid slot while set
  uint64_t sent = 0;
  void operator()(it::Inputs& in) {
    in.bus_valid = false;
    in.addr = uint32_t(rng_.bits(32));
    in.data = uint32_t(rng_.bits(32));
    in.ctrl = uint32_t(rng_.bits(5));
    if (hold_idle) return;
    if (!every_clock) {
      if (gap_ > 0) {
        --gap_;
        return;
      }
      if (burst_ == 0) {
        // A new burst after a gap: short, or now and then longer than MAX.
        burst_ = rng_.range(1, 40);
        if (rng_.chance(p_long_gap))
          gap_ = rng_.range(ts_max_ - 1, ts_max_ + 2 + 3 * ts_max_ / 2);
        else
          gap_ = rng_.chance(0.5) ? rng_.range(0, 6) : 0;
        density_now_ = rng_.chance(0.4) ? 1.0 : density;
      }
      --burst_;
      if (!rng_.chance(density_now_)) return;
    }
    in.bus_valid = true;
    in.addr = (addr_base & ~addr_rand_mask) | (in.addr & addr_rand_mask);
    if (seq_data) in.data = (in.data & 0xFFFF0000u) | uint32_t(sent & 0xFFFFu);
    ++sent;
  }

 private:
  iw::Rng& rng_;
  uint32_t ts_max_;
  uint64_t gap_ = 0, burst_ = 0;
  double density_now_ = 1.0;
};

// Random trigger sources: BREAK as a level held for a while, WP0..WP2 as one-clock
// pulses, PIN as a level changed between edges. `rate` is the chance per clock that a
// source changes.
class TrigTraffic {
 public:
  explicit TrigTraffic(iw::Rng& rng) : rng_(rng) {}
  double rate = 0.002;
  bool enabled = true;
  bool pin_random = true;  // PIN changed at random; else only by toggle_pin()
  bool hold = false;       // every source keeps its level, no WP pulse
  void toggle_pin() { pin_toggle_ = true; }
  void operator()(it::Inputs& in) {
    in.trig_wp = 0;
    if (pin_toggle_) {
      in.trig_pin = !in.trig_pin;
      pin_toggle_ = false;
    }
    if (hold) return;
    if (!enabled) {
      in.trig_break = false;
      in.trig_pin = false;
      return;
    }
    if (break_hold_ > 0) {
      if (--break_hold_ == 0) in.trig_break = false;
    } else if (rng_.chance(rate)) {
      in.trig_break = true;
      break_hold_ = rng_.range(1, 60);
    }
    for (int w = 0; w < 3; ++w)
      if (rng_.chance(rate)) in.trig_wp |= 1u << w;
    if (pin_random && rng_.chance(rate)) in.trig_pin = !in.trig_pin;
  }

 private:
  iw::Rng& rng_;
  uint64_t break_hold_ = 0;
  bool pin_toggle_ = false;
};

}  // namespace itb
