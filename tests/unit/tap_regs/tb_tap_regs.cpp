// Unit test of iw_tap_regs (with iw_tap_fsm in the wrapper) against C++ models written
// from the specification ("Instructions", "Data registers and their lengths", "Debug
// chain frame", "Access window", "Bad input"): a TAP state graph and an IR/DR model.
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_tap_regs.h"
#include "iw_sim.h"
#include "iw_tap.h"
#include "verilated.h"

namespace {

using namespace iw::tap;


// Decode vector order of the wrapper: reset, Capture-DR, Shift-DR, Update-DR,
// Capture-IR, Shift-IR, Update-IR.
unsigned decodes(int s) {
  return (s == kReset) << 0 | (s == kCaptureDr) << 1 | (s == kShiftDr) << 2 | (s == kUpdateDr) << 3 |
         (s == kCaptureIr) << 4 | (s == kShiftIr) << 5 | (s == kUpdateIr) << 6;
}

// Opcodes and constants of the specification.
constexpr int kOpScanN = 0x2;
constexpr int kOpIntest = 0xC;
constexpr int kOpIdcode = 0xE;
constexpr int kOpBypass = 0xF;
constexpr int kIrCapture = 0x1;
constexpr int kSelCapture = 0x8;
constexpr int kChainDebug = 2;
constexpr int kCountMax = 63;
constexpr uint32_t kIdcodeDefault = 0x2A3B4C5Du;
constexpr uint32_t kIdcodeAlt = 0x4F1C0E27u;  // the wrapper's second instance
constexpr uint64_t kRecMask = (uint64_t{1} << 38) - 1;
constexpr uint64_t kRspMask = (uint64_t{1} << 37) - 1;

enum Chain { kSel, kDbg, kOne, kId, kByp, kChainCount };
const char* kChainName[kChainCount] = {"select", "debug chain", "one-bit chain", "IDCODE", "BYPASS"};
int chain_length(Chain c) {
  static const int len[kChainCount] = {4, 38, 1, 32, 1};
  return len[c];
}

// IR and DR model of one iw_tap_regs instance. rise()/fall() take the TAP state that
// holds during the edge (the state before a rising edge).
struct RegsModel {
  uint32_t idcode = 0;
  int ir = kOpIdcode;
  int ir_sh = 0;
  int sel = 0;
  int sel_sh = 0;
  uint64_t dbg = 0;
  bool ready_cap = false;
  uint32_t id_sh = 0;
  int byp = 0;
  int one = 0;
  int count = 0;      // saturating at 63
  int raw_count = 0;  // the same, not saturating, for the cover points
  bool window = false;
  int tdo = 0;
  bool oe = false;

  Chain chain() const {
    if (ir == kOpScanN) return kSel;
    if (ir == kOpIntest) return sel == kChainDebug ? kDbg : kOne;
    if (ir == kOpIdcode) return kId;
    return kByp;  // BYPASS and every unassigned opcode
  }
  int dr_bit0() const {
    switch (chain()) {
      case kSel: return sel_sh & 1;
      case kDbg: return (int)(dbg & 1);
      case kOne: return one;
      case kId: return (int)(id_sh & 1);
      default: return byp;
    }
  }
  void rise(int state, int tdi, bool ready, uint64_t rsp) {
    switch (state) {
      case kCaptureIr: ir_sh = kIrCapture; break;
      case kShiftIr: ir_sh = (ir_sh >> 1) | (tdi << 3); break;
      case kCaptureDr:
        count = raw_count = 0;
        switch (chain()) {
          case kSel: sel_sh = kSelCapture; break;
          case kDbg:
            ready_cap = ready;
            dbg = ready ? (uint64_t{1} << 37 | (rsp & kRspMask)) : 0;
            window = true;
            break;
          case kOne: one = 0; break;
          case kId: id_sh = idcode; break;
          default: byp = 0; break;
        }
        break;
      case kShiftDr:
        switch (chain()) {
          case kSel: sel_sh = (sel_sh >> 1) | (tdi << 3); break;
          case kDbg: dbg = (dbg >> 1) | ((uint64_t)tdi << 37); break;
          case kOne: one = tdi; break;
          case kId: id_sh = (id_sh >> 1) | ((uint32_t)tdi << 31); break;
          default: byp = tdi; break;
        }
        count = std::min(count + 1, kCountMax);
        ++raw_count;
        break;
      case kUpdateDr: window = false; break;
      case kReset: window = false; break;
      default: break;
    }
  }
  void fall(int state) {
    oe = state == kShiftIr || state == kShiftDr;
    if (state == kShiftIr) tdo = ir_sh & 1;
    if (state == kShiftDr) tdo = dr_bit0();
    if (state == kUpdateIr) ir = ir_sh;
    if (state == kUpdateDr && chain() == kSel && count == 4) sel = sel_sh;
    if (state == kReset) {
      ir = kOpIdcode;
      sel = 0;
    }
  }
  void trst() {
    ir = kOpIdcode;
    sel = 0;
    window = false;
    count = raw_count = 0;
  }
  bool launch(int state) const {
    return state == kUpdateDr && chain() == kDbg && count == 38 && ready_cap;
  }
  bool overrun(int state) const {
    return state == kUpdateDr && chain() == kDbg && count == 38 && !ready_cap;
  }
  bool len_err(int state) const {
    return state == kUpdateDr &&
           ((chain() == kDbg && count != 38) || (chain() == kSel && count != 4));
  }
};

// One instance's outputs as the wrapper presents them.
struct Outs {
  int tdo, oe, launch, overrun, len_err, window;
  uint64_t record;
};

struct ScanResult {
  std::vector<int> out;  // TDO as sampled on each shifting rising edge, first bit first
  int launch = 0, overrun = 0, len_err = 0;
  int alt_launch = 0;
  uint64_t record = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        checker_("tap_regs"),
        watchdog_(checker_, args_.num("watchdog", 10000000)),
        sched_(rng_),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    top_.reset(new Vtb_tap_regs(ctx_.get()));
    use_fsm_ = args_.num("use_fsm", 0) != 0;
    trst_short_ = args_.num("trst_short", 0) != 0;
    uint64_t period = args_.num("tck_ps", 20000);
    sched_.add_clock(period, rng_.range(1, period - 1));
    model_[0].idcode = kIdcodeDefault;
    model_[1].idcode = kIdcodeAlt;
    top_->tck_i = 0;
    top_->trst_ni = 1;
    top_->tms_i = 1;
    top_->tdi_i = 0;
    top_->use_fsm_i = use_fsm_;
    state_ = (int)rng_.bits(4);  // the testbench TAP model starts anywhere too
    top_->tb_dec_i = decodes(state_);
    ready_ = true;
    rsp_ = rng_.bits(37);
    top_->jc_ready_i = ready_;
    top_->js_rsp_i = rsp_;
    eval();
  }
  ~Bench() { top_->final(); }

  void eval() {
    ctx_->time(sched_.now());
    top_->eval();
  }

  Outs outs(int which) const {
    if (which == 0)
      return {top_->tdo_o,        top_->tdo_oe_o,    top_->tr_launch_o, top_->tr_overrun_o,
              top_->tr_len_err_o, top_->tr_window_o, top_->tr_record_o};
    return {top_->alt_tdo_o,        top_->alt_tdo_oe_o,    top_->alt_tr_launch_o,
            top_->alt_tr_overrun_o, top_->alt_tr_len_err_o, top_->alt_tr_window_o,
            top_->alt_tr_record_o};
  }

  // All outputs against the models, after every evaluation once the models are known.
  void check(const char* where) {
    checker_.set_time(sched_.now());
    if (!known_) return;
    IW_CHECK(checker_, top_->fsm_dec_o == decodes(state_),
             "%s: iw_tap_fsm decodes 0x%02x, model state 0x%X decodes 0x%02x", where,
             top_->fsm_dec_o, state_, decodes(state_));
    for (int w = 0; w < 2; ++w) {
      const RegsModel& m = model_[w];
      Outs o = outs(w);
      const char* inst = w ? "alt" : "default";
      if (oe_known_)
        IW_CHECK(checker_, o.oe == m.oe, "%s [%s]: tdo_oe_o %d, model %d (state 0x%X)", where, inst,
                 o.oe, m.oe, state_);
      if (oe_known_ && m.oe)
        IW_CHECK(checker_, o.tdo == m.tdo, "%s [%s]: tdo_o %d, model %d (state 0x%X, %s)", where,
                 inst, o.tdo, m.tdo, state_, state_ == kShiftIr ? "IR" : kChainName[m.chain()]);
      if (window_known_) {
        IW_CHECK(checker_, o.window == m.window, "%s [%s]: tr_window_o %d, model %d (state 0x%X)",
                 where, inst, o.window, m.window, state_);
        if (m.window)
          IW_CHECK(checker_, (o.record & kRecMask) == m.dbg,
                   "%s [%s]: tr_record_o 0x%010llx, model 0x%010llx", where, inst,
                   (unsigned long long)o.record, (unsigned long long)m.dbg);
      }
      IW_CHECK(checker_, o.launch == m.launch(state_), "%s [%s]: tr_launch_o %d, model %d (count %d)",
               where, inst, o.launch, m.launch(state_), m.count);
      IW_CHECK(checker_, o.overrun == m.overrun(state_),
               "%s [%s]: tr_overrun_o %d, model %d (count %d)", where, inst, o.overrun,
               m.overrun(state_), m.count);
      IW_CHECK(checker_, o.len_err == m.len_err(state_),
               "%s [%s]: tr_len_err_o %d, model %d (count %d, %s)", where, inst, o.len_err,
               m.len_err(state_), m.count, kChainName[m.chain()]);
    }
  }

  // TDO and its enable are falling-edge flops: nothing else moves them.
  void check_tdo_held(const Outs (&before)[2], const char* where) {
    if (!known_) return;
    for (int w = 0; w < 2; ++w) {
      Outs o = outs(w);
      IW_CHECK(checker_, o.tdo == before[w].tdo && o.oe == before[w].oe,
               "%s [%s]: tdo_o/tdo_oe_o changed from %d/%d to %d/%d without a falling TCK edge",
               where, w ? "alt" : "default", before[w].tdo, before[w].oe, o.tdo, o.oe);
    }
  }

  iw::Scheduler::Edge next_edge() {
    iw::Scheduler::Edge edge;
    if (!sched_.next(edge)) checker_.fail("TCK stopped");
    return edge;
  }

  void assert_trst() {
    top_->trst_ni = 0;
    state_ = kReset;
    top_->tb_dec_i = decodes(state_);
    eval();
    for (auto& m : model_) m.trst();
    in_trst_ = true;
    if (known_) {
      window_known_ = true;
      // The specification resets the TAP, IR, select, counter and window with TRST_n;
      // the TDO enable flop is a falling-edge flop of the state, so it is compared
      // again from the next falling edge.
      oe_known_ = false;
    }
    check("TRST_n asserted");
  }
  void release_trst() {
    top_->tms_i = 1;
    top_->trst_ni = 1;
    eval();
    in_trst_ = false;
    check("TRST_n released");
  }

  // Quasi-static channel inputs: READY and the response, changed between edges.
  void maybe_change_channel(double p) {
    if (!rng_.chance(p)) return;
    if (rng_.chance(0.5)) ready_ = !ready_;
    if (rng_.chance(0.5)) rsp_ = rng_.bits(37);
    top_->jc_ready_i = ready_;
    top_->js_rsp_i = rsp_;
  }

  // One TCK cycle, TCK low on entry and exit. Returns TDO as sampled by the rising edge.
  // trst_at: 0 none, 1 before the rising edge (TCK low), 2 after it (TCK high).
  int cycle(int tms, int tdi, int trst_at = 0) {
    watchdog_.tick();
    ++tck_cycles_;
    Outs before[2] = {outs(0), outs(1)};
    top_->tms_i = tms;
    top_->tdi_i = tdi;
    eval();
    check_tdo_held(before, "TMS/TDI changed");
    check("TMS/TDI changed");
    if (trst_at == 1) assert_trst();
    if (!next_edge().rising) checker_.fail("edge order: expected rising");
    before[0] = outs(0);
    before[1] = outs(1);
    int sampled = top_->tdo_o;
    int from = state_;
    bool ready = ready_;
    uint64_t rsp = rsp_;
    top_->tck_i = 1;
    eval();  // the registers see the decodes of the state before the edge
    if (!in_trst_) {
      for (auto& m : model_) m.rise(from, tdi, ready, rsp);
      if (from == kCaptureDr && model_[0].chain() == kDbg) capture_ready_hit_[ready] = true;
      state_ = iw::tap::next(from, tms);
      if (from == kReset && known_) window_known_ = true;
    }
    top_->tb_dec_i = decodes(state_);
    maybe_change_channel(channel_rate_ * 0.5);
    eval();
    check_tdo_held(before, "rising TCK");
    check("rising TCK");
    if (known_ && state_ == kUpdateDr) note_update();
    if (trst_at == 2) assert_trst();
    if (next_edge().rising) checker_.fail("edge order: expected falling");
    top_->tck_i = 0;
    maybe_change_channel(channel_rate_ * 0.5);
    eval();
    for (auto& m : model_) m.fall(state_);
    if (known_) oe_known_ = true;
    check("falling TCK");
    return sampled;
  }

  // Cover points of the Update-DR just entered.
  void note_update() {
    const RegsModel& m = model_[0];
    if (m.chain() == kDbg) {
      const int counts[6] = {0, 1, 37, 38, 39, 64};
      for (int i = 0; i < 6; ++i)
        if (m.raw_count == counts[i]) dbg_count_hit_[i] = true;
    }
    if (m.chain() == kSel && m.raw_count >= 3 && m.raw_count <= 5) sel_count_hit_[m.raw_count - 3] = true;
  }

  void go_to(int target) {
    for (int tms : iw::tap::path(state_, target)) cycle(tms, (int)rng_.bits(1));
  }

  // Shift-IR, Exit1-IR (optionally Pause-IR, Exit2-IR), Update-IR; returns the four
  // captured bits, first out first.
  int ir_scan(int opcode) {
    go_to(kSelectIr);  // so that the way to Shift-IR passes Capture-IR
    go_to(kShiftIr);
    int captured = 0;
    for (int i = 0; i < 4; ++i) captured |= cycle(i == 3, (opcode >> i) & 1) << i;
    if (rng_.chance(pause_rate_)) {
      cycle(0, (int)rng_.bits(1));  // Pause-IR
      for (int k = (int)rng_.range(0, 3); k > 0; --k) cycle(0, (int)rng_.bits(1));
      cycle(1, (int)rng_.bits(1));  // Exit2-IR
    }
    cycle(1, (int)rng_.bits(1));                         // Update-IR
    cycle(rng_.chance(0.8) ? 0 : 1, (int)rng_.bits(1));  // Run-Test/Idle or Select-DR
    IW_CHECK(checker_, captured == kIrCapture, "IR capture: shifted out 0x%X, expected 0b0001", captured);
    return captured;
  }

  // Pause-DR excursion from Exit1-DR back to Shift-DR.
  void pause_dr_back_to_shift() {
    cycle(0, (int)rng_.bits(1));  // Pause-DR
    for (int k = (int)rng_.range(0, 3); k > 0; --k) cycle(0, (int)rng_.bits(1));
    cycle(1, (int)rng_.bits(1));  // Exit2-DR
    cycle(0, (int)rng_.bits(1));  // Shift-DR
  }

  // DR scan of n bits (n = 0 goes Capture-DR to Exit1-DR), then Update-DR; the
  // Update-DR outputs are read after the edge that enters it.
  ScanResult dr_scan(const std::vector<int>& bits, int n) {
    ScanResult r;
    go_to(kCaptureDr);
    if (n == 0) {
      cycle(1, (int)rng_.bits(1));
    } else {
      cycle(0, (int)rng_.bits(1));
      for (int i = 0; i < n; ++i) {
        bool last = i == n - 1;
        bool pause = !last && rng_.chance(pause_rate_ / 8);
        r.out.push_back(cycle(last || pause, bits[i]));
        if (pause) pause_dr_back_to_shift();
      }
    }
    if (rng_.chance(pause_rate_)) {  // Exit1-DR, Pause-DR, Exit2-DR, Update-DR
      cycle(0, (int)rng_.bits(1));
      cycle(1, (int)rng_.bits(1));
    }
    cycle(1, (int)rng_.bits(1));  // to Update-DR
    r.launch = top_->tr_launch_o;
    r.overrun = top_->tr_overrun_o;
    r.len_err = top_->tr_len_err_o;
    r.alt_launch = top_->alt_tr_launch_o;
    r.record = top_->tr_record_o & kRecMask;
    cycle(rng_.chance(0.7) ? 0 : 1, (int)rng_.bits(1));  // Run-Test/Idle or Select-DR
    return r;
  }
  std::vector<int> random_bits(int n) {
    std::vector<int> b(n);
    for (auto& x : b) x = (int)rng_.bits(1);
    return b;
  }
  static std::vector<int> word_bits(uint64_t value, int n) {
    std::vector<int> b(n);
    for (int i = 0; i < n; ++i) b[i] = (int)((value >> i) & 1);
    return b;
  }
  static uint64_t bits_word(const std::vector<int>& b, int from, int n) {
    uint64_t v = 0;
    for (int i = 0; i < n && from + i < (int)b.size(); ++i) v |= (uint64_t)b[from + i] << i;
    return v;
  }

  // Length of the selected DR by a marker: a random stream shifted through appears at
  // TDO delayed by the register length; the capture value comes out first.
  int measure_length(uint64_t* capture) {
    const int n = 150;
    std::vector<int> in = random_bits(n);
    ScanResult r = dr_scan(in, n);
    for (int len = 1; len <= 64; ++len) {
      bool match = true;
      for (int i = len; i < n && match; ++i) match = r.out[i] == in[i - len];
      if (match) {
        if (capture) *capture = bits_word(r.out, 0, len);
        return len;
      }
    }
    return -1;
  }

  void set_select(int value) {
    ir_scan(kOpScanN);
    ScanResult r = dr_scan(word_bits(value, 4), 4);
    IW_CHECK(checker_, !r.len_err && !r.launch && !r.overrun,
             "select load with count 4: len_err %d launch %d overrun %d", r.len_err, r.launch,
             r.overrun);
  }

  // Expected DR of an opcode with the current select value, from the specification.
  int expected_length(int opcode, int select) const {
    if (opcode == kOpScanN) return 4;
    if (opcode == kOpIntest) return select == kChainDebug ? 38 : 1;
    if (opcode == kOpIdcode) return 32;
    return 1;
  }

  void set_ready(bool ready, uint64_t rsp) {
    Outs before[2] = {outs(0), outs(1)};
    ready_ = ready;
    rsp_ = rsp & kRspMask;
    top_->jc_ready_i = ready_;
    top_->js_rsp_i = rsp_;
    eval();
    check_tdo_held(before, "channel inputs set");
    check("channel inputs set");
  }

  void start() {
    std::string how = args_.str("start", rng_.chance(0.5) ? "trst" : "tms");
    bool by_trst = how == "trst";
    std::printf("start: %s, decodes from %s\n", by_trst ? "TRST_n" : "five TMS-high edges",
                use_fsm_ ? "iw_tap_fsm" : "the testbench model");
    if (by_trst) {
      known_ = true;
      assert_trst();
      cycle(1, 0);
      release_trst();
    } else {
      // From a random state: five TMS-high edges reach Test-Logic-Reset, whose falling
      // edge sets the IR and select; the next rising edge in it clears the window.
      for (int i = 0; i < 5; ++i) cycle(1, (int)rng_.bits(1));
      known_ = true;
      for (auto& m : model_) m.fall(kReset);
      state_ = kReset;
      cycle(1, 0);
    }
    IW_CHECK(checker_, state_ == kReset && top_->fsm_dec_o == decodes(kReset),
             "start: not in Test-Logic-Reset");
  }

  void directed_idcode() {
    // IDCODE is selected after reset: 32 bits, LSB first, for both instances.
    go_to(kCaptureDr);
    cycle(0, 0);
    uint32_t got = 0, got_alt = 0;
    for (int i = 0; i < 32; ++i) {
      got_alt |= (uint32_t)top_->alt_tdo_o << i;
      got |= (uint32_t)cycle(i == 31, (int)rng_.bits(1)) << i;
    }
    cycle(1, 0);
    cycle(0, 0);
    IW_CHECK(checker_, got == kIdcodeDefault, "IDCODE after reset: read 0x%08x, expected 0x%08x", got,
             kIdcodeDefault);
    IW_CHECK(checker_, got_alt == kIdcodeAlt, "IDCODE after reset (IDCODE_VALUE=0x%08x): read 0x%08x",
             kIdcodeAlt, got_alt);
    if (got == kIdcodeDefault) ++idcode_reads_;
    if (got_alt == kIdcodeAlt) ++idcode_reads_;
  }

  void directed_opcodes() {
    std::vector<int> ops(16);
    for (int i = 0; i < 16; ++i) ops[i] = i;
    for (int i = 15; i > 0; --i) std::swap(ops[i], ops[rng_.range(0, i)]);
    for (int op : ops) {
      ir_scan(op);
      uint64_t cap = 0;
      int select = model_[0].sel;
      int len = measure_length(&cap);
      int want = expected_length(op, select);
      IW_CHECK(checker_, len == want, "opcode 0x%X (select %d): measured length %d, expected %d", op,
               select, len, want);
      uint64_t want_cap = op == kOpScanN ? kSelCapture : op == kOpIdcode ? kIdcodeDefault : 0;
      if (len == want && want != 38)
        IW_CHECK(checker_, cap == want_cap, "opcode 0x%X: captured 0x%llx, expected 0x%llx", op,
                 (unsigned long long)cap, (unsigned long long)want_cap);
      if (len == want) opcode_hit_[op] = true;
      // BYPASS and every unassigned opcode: a one-bit delay from TDI to TDO, capture 0.
      if (op != kOpScanN && op != kOpIntest && op != kOpIdcode && len == 1 && cap == 0) ++bypass_delay_1_;
    }
  }

  void directed_intest() {
    set_ready(true, rng_.bits(37));
    set_select(kChainDebug);
    ir_scan(kOpIntest);
    uint64_t cap = 0;
    int len = measure_length(&cap);
    IW_CHECK(checker_, len == 38, "INTEST with select 2: length %d, expected 38", len);
    uint64_t want = uint64_t{1} << 37 | rsp_;
    IW_CHECK(checker_, cap == want, "INTEST select 2 capture 0x%010llx, expected 0x%010llx",
             (unsigned long long)cap, (unsigned long long)want);
    const int others[] = {0, 1, 3, 15, (int)rng_.range(4, 14)};
    for (int v : others) {
      set_select(v);
      ir_scan(kOpIntest);
      len = measure_length(&cap);
      IW_CHECK(checker_, len == 1 && cap == 0, "INTEST with select %d: length %d capture %llu, expected 1 and 0",
               v, len, (unsigned long long)cap);
    }
  }

  int intest_length() {
    ir_scan(kOpIntest);
    return measure_length(nullptr);
  }

  void directed_select_counts() {
    set_select(kChainDebug);
    for (int n : {3, 5}) {
      ir_scan(kOpScanN);
      ScanResult r = dr_scan(random_bits(n), n);
      IW_CHECK(checker_, r.len_err && !r.launch && !r.overrun,
               "select Update-DR after count %d: len_err %d launch %d overrun %d, expected len_err only",
               n, r.len_err, r.launch, r.overrun);
      int len = intest_length();
      IW_CHECK(checker_, len == 38, "select after a count-%d Update-DR: INTEST length %d, expected 38 (unchanged)",
               n, len);
    }
    ir_scan(kOpScanN);
    ScanResult r = dr_scan(word_bits(9, 4), 4);
    IW_CHECK(checker_, !r.len_err, "select Update-DR after count 4 raised len_err");
    int len = intest_length();
    IW_CHECK(checker_, len == 1, "select loaded with 9: INTEST length %d, expected 1", len);
  }

  void directed_debug_counts() {
    set_select(kChainDebug);
    ir_scan(kOpIntest);
    for (int ready = 1; ready >= 0; --ready) {
      for (int n : {0, 1, 37, 38, 39, 64}) {
        set_ready(ready, rng_.bits(37));
        std::vector<int> bits = random_bits(n);
        ScanResult r = dr_scan(bits, n);
        if (n == 38) {
          uint64_t frame = bits_word(bits, 0, 38);
          IW_CHECK(checker_, r.launch == ready && r.overrun == !ready && !r.len_err,
                   "debug chain count 38, READY %d: launch %d overrun %d len_err %d", ready, r.launch,
                   r.overrun, r.len_err);
          IW_CHECK(checker_, r.record == frame, "count 38: tr_record_o 0x%010llx, shifted frame 0x%010llx",
                   (unsigned long long)r.record, (unsigned long long)frame);
        } else {
          IW_CHECK(checker_, !r.launch && !r.overrun && r.len_err,
                   "debug chain count %d, READY %d: launch %d overrun %d len_err %d, expected len_err only",
                   n, ready, r.launch, r.overrun, r.len_err);
        }
      }
    }
    // The worked example: write bit 1, address 0, data 0x3F.
    set_ready(true, rng_.bits(37));
    const uint64_t example = uint64_t{1} << 37 | 0x3F;
    ScanResult r = dr_scan(word_bits(example, 38), 38);
    IW_CHECK(checker_, r.launch && !r.overrun && !r.len_err && r.record == example,
             "worked example 1, 00000, 0x0000003F: launch %d record 0x%010llx", r.launch,
             (unsigned long long)r.record);
    if (r.launch && r.record == example) worked_example_ = true;
  }

  void directed_capture() {
    set_select(kChainDebug);
    ir_scan(kOpIntest);
    for (int ready : {1, 0, 1}) {
      uint64_t rsp = rng_.bits(37);
      set_ready(ready, rsp);
      ScanResult r = dr_scan(random_bits(38), 38);
      uint64_t cap = bits_word(r.out, 0, 38);
      uint64_t want = ready ? (uint64_t{1} << 37 | rsp) : 0;
      IW_CHECK(checker_, cap == want, "debug chain capture with READY %d: 0x%010llx, expected 0x%010llx",
               ready, (unsigned long long)cap, (unsigned long long)want);
    }
  }

  // TRST_n during a shift of each register, then the reset values are read back.
  void directed_trst_mid_shift() {
    for (int kind = 0; kind <= kChainCount; ++kind) {  // kChainCount stands for the IR
      switch (kind) {
        case kSel: ir_scan(kOpScanN); break;
        case kDbg: set_select(kChainDebug); ir_scan(kOpIntest); break;
        case kOne: set_select((int)rng_.range(3, 15)); ir_scan(kOpIntest); break;
        case kId: ir_scan(kOpIdcode); break;
        case kByp: ir_scan(rng_.chance(0.5) ? kOpBypass : 0x5); break;
        default: break;
      }
      bool ir = kind == kChainCount;
      go_to(ir ? kSelectIr : kSelectDr);
      go_to(ir ? kShiftIr : kShiftDr);
      int len = ir ? 4 : chain_length((Chain)kind);
      for (int k = (int)rng_.range(1, len + 3); k > 0; --k) cycle(0, (int)rng_.bits(1));
      bool in_shift = state_ == (ir ? kShiftIr : kShiftDr);
      trst_pulse((int)rng_.bits(1));
      bool ok = in_shift && !top_->tr_launch_o && !top_->tr_window_o;
      // IR = IDCODE and select = 0 afterwards: read IDCODE, then INTEST is one bit.
      ScanResult r = dr_scan(random_bits(32), 32);
      uint32_t id = (uint32_t)bits_word(r.out, 0, 32);
      IW_CHECK(checker_, id == kIdcodeDefault, "after TRST_n in %s: DR read 0x%08x, expected IDCODE",
               ir ? "Shift-IR" : kChainName[kind], id);
      int l = intest_length();
      IW_CHECK(checker_, l == 1, "after TRST_n in %s: INTEST length %d, expected 1 (select 0)",
               ir ? "Shift-IR" : kChainName[kind], l);
      if (ok && id == kIdcodeDefault && l == 1) trst_hit_[kind] = true;
    }
  }

  // TRST_n asserted between edges (phase 1: TCK low, 2: TCK high), held, released.
  void trst_pulse(int phase_high) {
    int hold = (int)rng_.range(0, 3);
    if (phase_high && hold == 0 && !trst_short_) hold = 1;  // span a rising edge
    cycle(rng_.chance(0.5), (int)rng_.bits(1), phase_high ? 2 : 1);
    IW_CHECK(checker_, !top_->tr_launch_o && !top_->tr_overrun_o && !top_->tr_len_err_o &&
                           !top_->tr_window_o && top_->fsm_dec_o == decodes(kReset),
             "TRST_n: not reset at once");
    for (int i = 0; i < hold; ++i) cycle((int)rng_.bits(1), (int)rng_.bits(1));
    release_trst();
  }

  void random_phase(uint64_t cycles) {
    while (tck_cycles_ < cycles && !watchdog_.expired()) {
      int action = (int)rng_.range(0, 99);
      if (action < 15) {
        static const int ops[] = {kOpScanN, kOpIntest, kOpIntest, kOpIdcode, kOpBypass};
        ir_scan(rng_.chance(0.8) ? ops[rng_.range(0, 4)] : (int)rng_.bits(4));
      } else if (action < 22) {
        set_select(rng_.chance(0.6) ? kChainDebug : (int)rng_.bits(4));
      } else if (action < 80) {
        static const int lens[] = {0, 1, 3, 4, 5, 32, 37, 38, 38, 38, 39, 64};
        int n = rng_.chance(0.8) ? lens[rng_.range(0, 11)] : (int)rng_.range(0, 70);
        dr_scan(random_bits(n), n);
      } else if (action < 88) {
        set_ready(rng_.chance(0.7), rng_.bits(37));
      } else if (action < 98) {
        for (int k = (int)rng_.range(1, 40); k > 0; --k) cycle((int)rng_.bits(1), (int)rng_.bits(1));
      } else {
        trst_pulse((int)rng_.bits(1));
      }
    }
  }

  int run() {
    start();
    directed_idcode();
    directed_opcodes();
    directed_intest();
    directed_select_counts();
    directed_debug_counts();
    directed_capture();
    directed_trst_mid_shift();
    channel_rate_ = args_.real("channel_rate", 0.05);
    pause_rate_ = args_.real("pause_rate", 0.2);
    random_phase(args_.num("cycles", 20000));

    int opcodes = 0, dbg = 0, sel = 0, cap = 0, trst = 0;
    for (bool h : opcode_hit_) opcodes += h;
    for (bool h : dbg_count_hit_) dbg += h;
    for (bool h : sel_count_hit_) sel += h;
    for (bool h : capture_ready_hit_) cap += h;
    for (bool h : trst_hit_) trst += h;
    std::printf("MEASURE tr_idcode_reads=%d/2\n", idcode_reads_);
    std::printf("MEASURE tr_opcodes=%d/16\n", opcodes);
    std::printf("MEASURE tr_bypass_one_bit=%d/13\n", bypass_delay_1_);
    std::printf("MEASURE tr_dbg_counts=%d/6\n", dbg);
    std::printf("MEASURE tr_sel_counts=%d/3\n", sel);
    std::printf("MEASURE tr_capture_ready=%d/2\n", cap);
    std::printf("MEASURE tr_trst_mid_shift=%d/6\n", trst);
    IW_CHECK(checker_, idcode_reads_ == 2, "cover: IDCODE read after reset for both IDCODE_VALUEs");
    IW_CHECK(checker_, opcodes == 16, "cover opcode_all_16: %d of 16", opcodes);
    IW_CHECK(checker_, bypass_delay_1_ == 13, "BYPASS one-bit delay: %d of 13 opcodes", bypass_delay_1_);
    IW_CHECK(checker_, dbg == 6, "cover dbg_count_{0,1,37,38,39,64}: %d of 6", dbg);
    IW_CHECK(checker_, sel == 3, "cover sel_count_{3,4,5}: %d of 3", sel);
    IW_CHECK(checker_, cap == 2, "cover capture_ready_{0,1}: %d of 2", cap);
    IW_CHECK(checker_, trst == 6, "cover trst_mid_shift: %d of 6 registers", trst);
    IW_CHECK(checker_, worked_example_, "cover: worked example frame launched");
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
  std::unique_ptr<Vtb_tap_regs> top_;
  bool use_fsm_ = false;
  bool trst_short_ = false;
  int state_ = kReset;
  RegsModel model_[2];
  bool known_ = false;
  bool oe_known_ = false;
  bool window_known_ = false;
  bool in_trst_ = false;
  bool ready_ = true;
  uint64_t rsp_ = 0;
  double channel_rate_ = 0.0;
  double pause_rate_ = 0.0;
  uint64_t tck_cycles_ = 0;
  int idcode_reads_ = 0;
  int bypass_delay_1_ = 0;
  bool opcode_hit_[16] = {};
  bool dbg_count_hit_[6] = {};
  bool sel_count_hit_[3] = {};
  bool capture_ready_hit_[2] = {};
  bool trst_hit_[kChainCount + 1] = {};
  bool worked_example_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  Bench bench(argc, argv);
  return bench.run();
}
