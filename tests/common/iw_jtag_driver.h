// Pin-level JTAG master on iw::Scheduler: TAP state walks, IR and DR scans of any
// length with optional Pause-DR holds, TCK stopped between transfers, TRST_n pulses.
// It tracks the TAP as the specification defines it, so that a testbench knows which
// register each scan reached, the shift count and what was shifted in and out.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "iw_sim.h"
#include "iw_tap.h"

namespace iw {

// Opcodes and chain numbers from the specification.
namespace jtag {
constexpr uint32_t kIrScanN = 0x2, kIrIntest = 0xC, kIrIdcode = 0xE, kIrBypass = 0xF;
constexpr uint32_t kIrCapture = 0x1, kSelCapture = 0x8, kChainDebug = 2;
constexpr int kIrLen = 4, kSelLen = 4, kDebugLen = 38, kIdcodeLen = 32, kCountMax = 63;
}  // namespace jtag

class JtagDriver {
 public:
  // The data register a DR scan reached at Capture-DR.
  enum Reg { kBypass, kIdcode, kSelect, kDebug, kOneBit };

  struct Scan {
    std::vector<bool> tdi;  // bits shifted in, first bit first
    std::vector<bool> tdo;  // bits sampled on TDO at the same rising edges
    int pending = 0;        // bits not yet clocked
    bool done() const { return pending == 0; }
  };
  // A DR (or IR) shift, reported when its Update state's falling edge has passed.
  struct UpdateEvent {
    bool ir;
    int reg;                 // for DR scans
    uint32_t ir_value;       // IR in force during the scan
    uint32_t select;         // select register in force during the scan
    int count;               // rising edges in Shift-xR, saturating at 63
    std::vector<bool> tdi;   // every bit shifted in since the capture
    std::vector<bool> tdo;   // every bit sampled since the capture
    bool idle_before;        // Run-Test/Idle was passed since the previous Update-DR
  };

  std::function<void(int reg, bool idle_before)> on_capture_dr;  // edge leaving Capture-DR
  std::function<void(const UpdateEvent&)> on_update;             // falling edge in Update-xR
  std::function<void()> on_trst;                                 // TRST_n asserted

  JtagDriver(Scheduler& sched, OneShotTimers& timers, Checker& checker, uint64_t period_ps,
             uint64_t jitter_ps)
      : sched_(sched), timers_(timers), chk_(checker) {
    tck_ = sched_.add_clock(period_ps, 0, jitter_ps, false);
  }

  int clock() const { return tck_; }
  // Extra delay before the first TCK edge of each burst: a testbench sets it per seed
  // so that TCK's phase against the other clocks is random and not tied to the moment
  // the burst was queued.
  void set_start_phase(uint64_t ps) { start_phase_ps_ = ps; }
  bool tms() const { return tms_; }
  bool tdi() const { return tdi_; }
  bool trst_n() const { return trst_n_; }
  int state() const { return state_; }
  int tail_state() const { return tail_; }
  uint32_t ir() const { return ir_; }
  uint32_t select() const { return sel_; }
  bool idle() const { return queue_.empty() && !special_busy_ && !sched_.running(tck_); }
  const Scan& scan(int id) const { return scans_[id]; }
  uint64_t edges() const { return edges_; }

  // TAP walk with raw TMS values.
  void tms_bits(const std::vector<bool>& tms) {
    for (bool t : tms) push_bit(t, false, -1);
    kick();
  }
  void goto_state(int target) { tms_bits(tap::path(tail_, target)); }
  // n TCK cycles in Run-Test/Idle (entered first if needed).
  void idle_cycles(int n) {
    goto_state(tap::kRunIdle);
    tms_bits(std::vector<bool>(n, false));
  }
  // Shifts bits in the current Shift-xR tail state; the last bit leaves to Exit1 when
  // exit_last. Appends to scan `id` (a new scan when id < 0); returns the scan id.
  int shift(const std::vector<bool>& bits, bool exit_last, int id = -1) {
    if (id < 0) {
      id = (int)scans_.size();
      scans_.emplace_back();
    }
    for (size_t i = 0; i < bits.size(); ++i) {
      bool last = exit_last && i + 1 == bits.size();
      push_bit(last, bits[i], id);
      scans_[id].tdi.push_back(bits[i]);
      ++scans_[id].pending;
    }
    kick();
    return id;
  }
  // Full IR scan from the tail state; ends in end_state.
  int ir_scan(uint32_t value, int len, int end_state = tap::kRunIdle) {
    std::vector<bool> bits;
    for (int i = 0; i < len; ++i) bits.push_back(i < 32 && ((value >> i) & 1));
    int id;
    if (len) {
      goto_state(tap::kShiftIr);
      id = shift(bits, true);
    } else {
      goto_state(tap::kCaptureIr);
      id = new_scan();
      tms_bits({true});  // Capture-IR straight to Exit1-IR
    }
    goto_state(tap::kUpdateIr);
    goto_state(end_state);
    return id;
  }
  // Full DR scan; pause_at >= 0 leaves to Pause-DR after that many bits and holds TCK
  // stopped there for pause_ps before shifting the rest.
  int dr_scan(const std::vector<bool>& bits, int end_state = tap::kRunIdle, int pause_at = -1,
              uint64_t pause_ps = 0) {
    goto_state(tap::kCaptureDr);
    int id = new_scan();
    size_t first = bits.size();
    if (pause_at >= 0 && (size_t)pause_at < bits.size()) first = pause_at;
    std::vector<bool> head(bits.begin(), bits.begin() + first);
    std::vector<bool> rest(bits.begin() + first, bits.end());
    if (head.empty()) {
      tms_bits({true});  // Capture-DR to Exit1-DR, nothing shifted
    } else {
      tms_bits({false});  // Capture-DR to Shift-DR
      shift(head, true, id);
    }
    if (first < bits.size()) {
      goto_state(tap::kPauseDr);
      wait_ps(pause_ps);
      goto_state(tap::kShiftDr);  // Exit2-DR to Shift-DR
      shift(rest, true, id);
    }
    goto_state(tap::kUpdateDr);
    goto_state(end_state);
    return id;
  }
  // TCK stopped for ps (after the current cycle).
  void wait_ps(uint64_t ps) {
    Item item;
    item.kind = Item::kWait;
    item.ps = ps;
    queue_.push_back(item);
    kick();
  }
  // With TCK stopped: TRST_n low after delay_ps for hold_ps, then TCK may run again.
  void trst_pulse(uint64_t delay_ps, uint64_t hold_ps) {
    Item item;
    item.kind = Item::kTrst;
    item.ps = delay_ps;
    item.ps2 = hold_ps;
    queue_.push_back(item);
    tail_ = tap::kReset;
    kick();
  }
  // TRST_n driven directly (for the start of a simulation, TCK stopped).
  void force_trst(bool level) {
    trst_n_ = level;
    if (!level) asynchronous_reset();
  }

  // Called for every TCK edge, before the pin is applied: samples TDO and advances the
  // tracked TAP on rising edges.
  void pre_edge(const Scheduler::Edge& edge, bool tdo, bool tdo_oe) {
    if (edge.clock != tck_ || !edge.rising) return;
    ++edges_;
    // tdo_oe_o is a falling-edge flop, 1 in Shift-IR and Shift-DR.
    if (!trst_since_fall_) {
      bool want = state_ == tap::kShiftDr || state_ == tap::kShiftIr;
      IW_CHECK(chk_, tdo_oe == want, "tdo_oe_o=%d in TAP state %X", tdo_oe, state_);
    }
    if (queue_.empty() || queue_.front().kind != Item::kBit) {
      chk_.fail("JTAG driver: TCK edge with no bit to drive");
      return;
    }
    Item item = queue_.front();
    queue_.pop_front();
    bool t = tms_;
    bool d = tdi_;
    switch (state_) {
      case tap::kCaptureDr:
        cur_reg_ = selected_reg();
        cur_count_ = 0;
        cur_tdi_.clear();
        cur_tdo_.clear();
        cur_ir_scan_ = false;
        if (on_capture_dr) on_capture_dr(cur_reg_, idle_since_update_);
        cur_idle_before_ = idle_since_update_;
        break;
      case tap::kCaptureIr:
        ir_shift_ = jtag::kIrCapture;
        cur_count_ = 0;
        cur_tdi_.clear();
        cur_tdo_.clear();
        cur_ir_scan_ = true;
        break;
      case tap::kShiftDr:
      case tap::kShiftIr:
        if (cur_count_ < jtag::kCountMax) ++cur_count_;
        cur_tdi_.push_back(d);
        cur_tdo_.push_back(tdo);
        if (state_ == tap::kShiftIr) ir_shift_ = (ir_shift_ >> 1) | (uint32_t(d) << 3);
        break;
      case tap::kRunIdle:
        idle_since_update_ = true;
        break;
      default:
        break;
    }
    if (item.tms != t || item.tdi != d) chk_.fail("JTAG driver: pins differ from the queued bit");
    if (item.scan >= 0) {
      if (state_ == tap::kShiftDr || state_ == tap::kShiftIr) scans_[item.scan].tdo.push_back(tdo);
      --scans_[item.scan].pending;
    }
    state_ = tap::next(state_, t);
  }

  // Called for every TCK edge after the pin was applied and evaluated; returns true when
  // the driver's pins changed.
  bool post_edge(const Scheduler::Edge& edge) {
    if (edge.clock != tck_) return false;
    if (edge.rising) {
      if (queue_.empty() || queue_.front().kind != Item::kBit) sched_.stop(tck_);
      return false;
    }
    trst_since_fall_ = false;
    // Falling-edge actions of the tracked TAP.
    if (state_ == tap::kUpdateIr) {
      ir_ = ir_shift_;
      report_update(true);
    } else if (state_ == tap::kUpdateDr) {
      if (ir_ == jtag::kIrScanN && cur_count_ == jtag::kSelLen) sel_ = sel_from(cur_tdi_);
      report_update(false);
      idle_since_update_ = false;
    } else if (state_ == tap::kReset) {
      ir_ = jtag::kIrIdcode;
      sel_ = 0;
    }
    if (sched_.running(tck_)) return drive_head();
    return service();
  }

 private:
  struct Item {
    enum Kind { kBit, kWait, kTrst } kind = kBit;
    bool tms = false, tdi = false;
    int scan = -1;
    uint64_t ps = 0, ps2 = 0;
  };

  int new_scan() {
    scans_.emplace_back();
    return (int)scans_.size() - 1;
  }
  void push_bit(bool tms, bool tdi, int scan) {
    Item item;
    item.tms = tms;
    item.tdi = tdi;
    item.scan = scan;
    queue_.push_back(item);
    tail_ = tap::next(tail_, tms);
  }
  static uint32_t sel_from(const std::vector<bool>& tdi) {
    uint32_t v = 0;
    for (size_t i = tdi.size() - jtag::kSelLen; i < tdi.size(); ++i)
      v |= uint32_t(tdi[i]) << (i - (tdi.size() - jtag::kSelLen));
    return v;
  }
  int selected_reg() const {
    switch (ir_) {
      case jtag::kIrScanN: return kSelect;
      case jtag::kIrIntest: return sel_ == jtag::kChainDebug ? kDebug : kOneBit;
      case jtag::kIrIdcode: return kIdcode;
      default: return kBypass;
    }
  }
  void report_update(bool ir) {
    if (on_update) {
      UpdateEvent ev{ir,       cur_reg_, ir_,      sel_, cur_count_, cur_tdi_,
                     cur_tdo_, cur_idle_before_};
      on_update(ev);
    }
  }
  bool drive_head() {
    if (queue_.empty() || queue_.front().kind != Item::kBit) return false;
    bool changed = tms_ != queue_.front().tms || tdi_ != queue_.front().tdi;
    tms_ = queue_.front().tms;
    tdi_ = queue_.front().tdi;
    return changed;
  }
  // TCK stopped: start the next item.
  bool service() {
    if (special_busy_ || queue_.empty() || sched_.running(tck_)) return false;
    Item& head = queue_.front();
    if (head.kind == Item::kBit) {
      bool changed = drive_head();
      sched_.start(tck_, sched_.period(tck_) / 2 + start_phase_ps_);
      return changed;
    }
    special_busy_ = true;
    if (head.kind == Item::kWait) {
      timers_.after(head.ps, [this] { finish_special(); });
    } else {
      uint64_t hold = head.ps2;
      timers_.after(head.ps, [this, hold] {
        trst_n_ = false;
        asynchronous_reset();
        if (on_trst) on_trst();
        timers_.after(hold, [this] {
          trst_n_ = true;
          finish_special();
        });
      });
    }
    return false;
  }
  void finish_special() {
    queue_.pop_front();
    special_busy_ = false;
    pin_change_ = true;
    service();
  }
  void asynchronous_reset() {
    state_ = tap::kReset;
    ir_ = jtag::kIrIdcode;
    sel_ = 0;
    cur_count_ = 0;
    trst_since_fall_ = true;
    idle_since_update_ = true;
  }
  void kick() {
    if (!sched_.running(tck_)) service();
  }

 public:
  // Set when a timer changed a pin (TRST_n); the testbench applies and clears it.
  bool pin_change_ = false;

 private:
  Scheduler& sched_;
  OneShotTimers& timers_;
  Checker& chk_;
  int tck_;
  bool tms_ = true, tdi_ = false, trst_n_ = true;
  std::deque<Item> queue_;
  bool special_busy_ = false;
  int tail_ = tap::kReset;
  int state_ = tap::kReset;
  uint32_t ir_ = jtag::kIrIdcode, ir_shift_ = 0, sel_ = 0;
  int cur_reg_ = kBypass, cur_count_ = 0;
  bool cur_ir_scan_ = false, cur_idle_before_ = true, idle_since_update_ = true;
  std::vector<bool> cur_tdi_, cur_tdo_;
  std::vector<Scan> scans_;
  bool trst_since_fall_ = true;
  uint64_t edges_ = 0;
  uint64_t start_phase_ps_ = 0;
};

}  // namespace iw
