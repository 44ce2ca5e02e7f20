// The imp_bscan test scenarios over ib::Bench, for any top with imp_bscan's pins: every
// opcode and its register length, EXTEST from shifted patterns, SAMPLE of random pins,
// PRELOAD then EXTEST, HIGHZ, CLAMP, Test-Logic-Reset by TMS and by TRST_n (in the
// middle of an EXTEST shift too), and random traffic. Expected values are worked out
// at each step from the specification's tables (doc/bscan.rst: "Cells", "Pin muxes",
// "Instructions", "Resets"), on top of the lockstep model's comparison of every edge.
#pragma once

#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "ib_bench.h"
#include "ib_model.h"

namespace ib {

namespace tap = iw::tap;

template <class Top>
class Scenarios {
 public:
  explicit Scenarios(Bench<Top>& bench) : b_(bench), cfg_(bench.cfg), L_(bench.cfg.length()) {
    std::string list = b_.args.str("tests", "all");
    std::stringstream ss(list);
    std::string t;
    while (std::getline(ss, t, ',')) tests_.insert(t);
  }
  // Runs the scenarios named by +tests (all by default) and prints the figures; the
  // bench's finish() gives the verdict.
  void run() {
    std::printf("configuration: L=%d CHAIN_ORDER=%s SAFE_VALUE=%s OUT_EN_MAP=%s\n", L_,
                cfg_.chain_order_literal().c_str(), cfg_.safe_literal().c_str(),
                cfg_.out_en_map_literal().c_str());
    if (want("opcodes")) opcodes();
    if (want("extest")) extest();
    if (want("sample")) sample();
    if (want("preload")) preload_extest();
    if (want("highz")) highz();
    if (want("clamp")) clamp();
    if (want("pairs")) pairs();
    if (want("reset")) resets();
    if (want("random")) random_traffic();
    if (measured_boundary_ >= 0) std::printf("MEASURE boundary_length=%d\n", measured_boundary_);
    // The plan's update_count cover points: Update-DR of the boundary register after
    // 0, 1, L-1, L, L+1 and 2L shifts.
    if (b_.model.host() == kWatchNoExt) return;  // no boundary register to update
    std::string counts;
    for (int c : {0, 1, L_ - 1, L_, L_ + 1, 2 * L_})
      counts += std::to_string(c) + (update_counts_.count(c) ? ":seen " : ":not-seen ");
    std::printf("MEASURE update_dr_counts %s(%zu distinct counts)\n", counts.c_str(),
                update_counts_.size());
    if (want("extest"))
      IW_CHECK(b_.chk, counts.find("not-seen") == std::string::npos,
               "an update_count cover point is unmet: %s", counts.c_str());
  }

 private:
  bool want(const char* name) const { return tests_.count("all") || tests_.count(name); }

 public:
  // Expected pins from a pattern P shifted whole into the boundary register, as the
  // specification's pin-mux table has them in EXTEST or CLAMP (HIGHZ: enables 0).
  Pins from_pattern(const std::vector<bool>& P, bool highz) const {
    Pins p;
    const Inputs& in = b_.inputs();
    p.core_in = in.pad_in;
    for (int k = 0; k < cfg_.num_out; ++k) {
      int g = cfg_.out_en_map[k];
      p.pad_out |= uint64_t(P[pos(kOutput, k)]) << k;
      if (!highz) p.pad_out_en |= uint64_t(P[pos(kOutEn, g)]) << k;
    }
    for (int b = 0; b < cfg_.num_bidir; ++b) {
      p.pad_bidir_out |= uint64_t(P[pos(kBidirData, b)]) << b;
      if (!highz) p.pad_bidir_en |= uint64_t(P[pos(kBidirCtrl, b)]) << b;
    }
    p.core_bidir_in = pad_feedback(p, b_.board(), cfg_.num_bidir);
    return p;
  }
  std::vector<bool> safe_pattern() const {
    std::vector<bool> P(L_);
    for (int p = 0; p < L_; ++p) P[p] = cfg_.safe[p];
    return P;
  }
  // Pins in function, from the specification's table: core to pin, pin to core.
  Pins function_pins() const {
    Pins p;
    const Inputs& in = b_.inputs();
    p.core_in = in.pad_in;
    p.pad_out = in.core_out;
    for (int k = 0; k < cfg_.num_out; ++k)
      p.pad_out_en |= ((in.core_out_en >> cfg_.out_en_map[k]) & 1) << k;
    p.pad_bidir_out = in.core_bidir_out;
    p.pad_bidir_en = in.core_bidir_en;
    p.core_bidir_in = pad_feedback(p, b_.board(), cfg_.num_bidir);
    return p;
  }
  // What Capture-DR of the boundary register loads at position p ("Cells").
  bool capture_of(int p) const {
    const Inputs& in = b_.inputs();
    int c = cfg_.chain_order[p], n = cfg_.pin(c);
    switch (cfg_.kind(c)) {
      case kInput: return (in.pad_in >> n) & 1;
      case kOutput: return (in.core_out >> n) & 1;
      case kOutEn: return (in.core_out_en >> n) & 1;
      case kBidirData: return (b_.effective_inputs().pad_bidir_in >> n) & 1;
      default: return (in.core_bidir_en >> n) & 1;
    }
  }
  int pos(CellKind kind, int pin) const { return cfg_.position_of(cfg_.cell_index(kind, pin)); }

  void expect_pins(const Pins& want, const char* what) {
    Pins got = b_.dut_pins();
    IW_CHECK(b_.chk, got == want, "%s: pins %s, expected %s", what, got.str().c_str(),
             want.str().c_str());
  }
  void expect_function(const char* what) { expect_pins(function_pins(), what); }
  // A boundary scan whose captured bits are compared with the capture table.
  std::vector<bool> boundary_scan(const std::vector<bool>& P, const char* what, int pause_at = -1) {
    std::vector<bool> want(L_);
    for (int p = 0; p < L_; ++p) want[p] = capture_of(p);
    std::vector<bool> out = b_.dr(P, tap::kRunIdle, pause_at);
    note_update(int(P.size()));
    size_t n = std::min(out.size(), size_t(L_));
    bool same = out.size() == P.size();
    for (size_t p = 0; p < n; ++p) same = same && out[p] == want[p];
    IW_CHECK(b_.chk, same, "%s: captured 0x%llX (first %zu bits), expected 0x%llX", what,
             (unsigned long long)lsb_value(out, 0, n), n,
             (unsigned long long)lsb_value(want, 0, n));
    // Capture coverage per instruction: each position seen at 0 and at 1.
    std::vector<int>& seen = captured_[b_.model.ir() == kIrExtest ? 1 : 0];
    seen.resize(L_, 0);
    for (size_t p = 0; p < n; ++p) seen[p] |= out[p] ? 2 : 1;
    return out;
  }
  // Positions of the given kinds not yet captured at both 0 and 1 (0: SAMPLE/PRELOAD,
  // 1: EXTEST).
  std::string uncaptured(int mode, bool inputs_only) const {
    std::string missing;
    const std::vector<int>& seen = captured_[mode];
    for (int p = 0; p < L_; ++p) {
      CellKind k = cfg_.kind(cfg_.chain_order[p]);
      if (inputs_only && k != kInput && k != kBidirData) continue;
      if (p >= int(seen.size()) || seen[p] != 3) missing += std::to_string(p) + " ";
    }
    return missing;
  }
  std::vector<bool> random_pattern(int n) {
    std::vector<bool> P(n);
    for (auto&& bit : P) bit = b_.rng.chance(0.5);
    return P;
  }
  void note_update(int count) {
    if (b_.model.boundary_selected()) update_counts_.insert(count);
  }
  void check_length(uint32_t op) {
    int want = b_.model.length_of(op);
    int got = b_.measure_length();
    note_update(601);
    IW_CHECK(b_.chk, got == want, "opcode 0x%X: register length %d, expected %d", op, got, want);
    if (b_.model.boundary_selected()) measured_boundary_ = got;
  }

  // ---- Every opcode ----------------------------------------------------------------
  void opcodes() {
    std::vector<uint32_t> ops;
    for (uint32_t op = 0; op < 16; ++op) ops.push_back(op);
    for (int i = 15; i > 0; --i) std::swap(ops[i], ops[b_.rng.range(0, i)]);
    std::string lengths;
    for (uint32_t op : ops) {
      b_.randomize_inputs();
      b_.ir(op);
      bool test_mode = b_.model.modes().extest || b_.model.modes().clamp || b_.model.modes().highz;
      if (!test_mode) expect_function("opcode in function mode, after Update-IR");
      // The capture of the register itself.
      if (op == kIrIdcode) {
        std::vector<bool> out = b_.dr(std::vector<bool>(32, false));
        uint32_t id = uint32_t(lsb_value(out, 0, 32));
        IW_CHECK(b_.chk, id == cfg_.idcode, "IDCODE captured 0x%08X, expected 0x%08X", id,
                 cfg_.idcode);
      } else if (b_.model.boundary_selected()) {
        boundary_scan(random_pattern(L_), "boundary capture");
      } else {
        std::vector<bool> out = b_.dr({true});
        IW_CHECK(b_.chk, out.size() == 1 && !out[0], "opcode 0x%X: BYPASS captured %d, expected 0",
                 op, out.empty() ? -1 : int(out[0]));
      }
      check_length(op);
      char buf[16];
      std::snprintf(buf, sizeof buf, "%X:%d ", op, b_.model.length_of(op));
      lengths += buf;
      if (!test_mode) expect_function("opcode in function mode, after DR scans");
    }
    // A second IR scan of the same opcode keeps the mode (the lockstep model has no
    // glitch; the pins are compared on every edge).
    b_.ir(kIrExtest);
    b_.ir(kIrExtest);
    std::printf("MEASURE opcode_lengths=%s\n", lengths.c_str());
  }

  // ---- EXTEST ------------------------------------------------------------------------
  void extest() {
    b_.tms_reset();  // safe values in the update stage
    b_.randomize_inputs();
    b_.ir(kIrExtest);
    expect_pins(from_pattern(safe_pattern(), false), "EXTEST after Test-Logic-Reset: safe values");
    // Walking one and walking zero through every position, then random patterns.
    for (int walk = 0; walk < 2; ++walk)
      for (int p = 0; p < L_; ++p) {
        std::vector<bool> P(L_, walk == 1);
        P[p] = walk == 0;
        if (b_.rng.chance(0.3)) b_.randomize_inputs();
        boundary_scan(P, "EXTEST walk capture");
        expect_pins(from_pattern(P, false), walk ? "EXTEST walking zero" : "EXTEST walking one");
      }
    // The plan's update_count points: Update-DR after 0, 1, L-1, L, L+1 and 2L shifts
    // loads the shift stage as it stands: after n shifts position p holds the capture
    // of position p+n, or bit p+n-L of what was shifted in.
    for (int n : {0, 1, L_ - 1, L_, L_ + 1, 2 * L_}) {
      b_.randomize_inputs();
      std::vector<bool> C(L_);
      for (int p = 0; p < L_; ++p) C[p] = capture_of(p);
      std::vector<bool> Q = random_pattern(n);
      std::vector<bool> out = b_.dr(Q);
      note_update(n);
      std::vector<bool> S(L_);
      for (int p = 0; p < L_; ++p) S[p] = p + n < L_ ? C[p + n] : Q[p + n - L_];
      char what[64];
      std::snprintf(what, sizeof what, "EXTEST Update-DR after %d shifts", n);
      expect_pins(from_pattern(S, false), what);
      bool tdo_ok = out.size() == size_t(n);
      for (int i = 0; i < n && tdo_ok; ++i) tdo_ok = out[i] == (i < L_ ? C[i] : Q[i - L_]);
      IW_CHECK(b_.chk, tdo_ok, "EXTEST scan of %d bits: TDO is not the capture followed by the "
               "bits shifted in", n);
    }
    // The plan's pause_dr_mid_shift: Pause-DR in the middle of a boundary scan.
    {
      std::vector<bool> P = random_pattern(L_);
      boundary_scan(P, "EXTEST capture, scan paused in the middle", L_ / 2);
      expect_pins(from_pattern(P, false), "EXTEST scan paused in Pause-DR, then finished");
    }
    for (int i = 0; i < 40; ++i) {
      b_.randomize_inputs();
      std::vector<bool> P = random_pattern(L_);
      boundary_scan(P, "EXTEST capture", b_.rng.chance(0.2) ? int(b_.rng.range(1, L_ - 1)) : -1);
      expect_pins(from_pattern(P, false), "EXTEST random pattern");
    }
    // The plan's extest_capture_inputs: every input and bidirectional pin captured at
    // 0 and at 1 under EXTEST.
    std::string missing = uncaptured(1, true);
    IW_CHECK(b_.chk, missing.empty(), "EXTEST never captured both levels at positions %s",
             missing.c_str());
    // Every bidirectional pin driven at 0 and at 1 and captured back by the next scan.
    for (int b = 0; b < cfg_.num_bidir; ++b)
      for (int v = 0; v < 2; ++v) {
        std::vector<bool> P = random_pattern(L_);
        P[pos(kBidirData, b)] = v;
        P[pos(kBidirCtrl, b)] = true;
        b_.dr(P);
        std::vector<bool> out = b_.dr(P);
        IW_CHECK(b_.chk, out.size() == size_t(L_) && out[pos(kBidirData, b)] == bool(v),
                 "EXTEST drives bidirectional pin %d at %d; captured %d", b, v,
                 out.size() == size_t(L_) ? int(out[pos(kBidirData, b)]) : -1);
      }
  }

  // ---- SAMPLE ------------------------------------------------------------------------
  void sample() {
    b_.ir(kIrSample);
    for (int i = 0; i < 60; ++i) {
      b_.randomize_inputs();
      expect_function("SAMPLE/PRELOAD: pins in function");
      boundary_scan(random_pattern(L_), "SAMPLE capture");
      expect_function("SAMPLE/PRELOAD after Update-DR: pins in function");
    }
    // The plan's sample_capture: every cell captured at 0 and at 1.
    std::string missing = uncaptured(0, false);
    IW_CHECK(b_.chk, missing.empty(), "SAMPLE/PRELOAD never captured both levels at positions %s",
             missing.c_str());
  }

  // ---- Every ordered pair of the six instructions ----------------------------------
  // PRELOAD a pattern, then load a and b back to back: after each Update-IR the pins are
  // as the pin-mux table has them for that instruction (the update stage holds).
  Pins pins_for(uint32_t op, const std::vector<bool>& P) const {
    if (b_.model.host() == kWatchNoExt) return function_pins();
    if (op == kIrExtest || op == kIrClamp) return from_pattern(P, false);
    if (op == kIrHighz) return from_pattern(P, true);
    return function_pins();
  }
  void pairs() {
    const uint32_t six[6] = {kIrExtest, kIrSample, kIrClamp, kIrHighz, kIrIdcode, kIrBypass};
    int done = 0;
    for (uint32_t a : six)
      for (uint32_t c : six) {
        std::vector<bool> P = random_pattern(L_);
        b_.ir(kIrSample);
        b_.dr(P);
        b_.randomize_inputs();
        char what[96];
        b_.ir(a);
        std::snprintf(what, sizeof what, "pair 0x%X then 0x%X: after the first Update-IR", a, c);
        expect_pins(pins_for(a, P), what);
        b_.ir(c);
        std::snprintf(what, sizeof what, "pair 0x%X then 0x%X: after the second Update-IR", a, c);
        expect_pins(pins_for(c, P), what);
        ++done;
      }
    std::printf("MEASURE instruction_pairs=%d\n", done);
  }

  // ---- PRELOAD then EXTEST ---------------------------------------------------------
  void preload_extest() {
    for (int i = 0; i < 8; ++i) {
      b_.ir(kIrSample);
      std::vector<bool> P = random_pattern(L_);
      b_.randomize_inputs();
      boundary_scan(P, "PRELOAD capture");
      expect_function("PRELOAD: pins in function");
      b_.ir(kIrExtest);
      expect_pins(from_pattern(P, false), "EXTEST after PRELOAD, at Update-IR");
      b_.randomize_inputs();
      expect_pins(from_pattern(P, false), "EXTEST after PRELOAD, core values changed");
      b_.ir(kIrBypass);
      expect_function("BYPASS after EXTEST");
    }
  }

  // ---- HIGHZ -------------------------------------------------------------------------
  void highz() {
    std::vector<bool> ones(L_, true);
    b_.ir(kIrSample);
    b_.dr(ones);
    b_.ir(kIrExtest);
    expect_pins(from_pattern(ones, false), "EXTEST with every update-stage enable 1");
    b_.ir(kIrHighz);
    expect_pins(from_pattern(ones, true), "HIGHZ: every enable 0");
    IW_CHECK(b_.chk, b_.dut_pins().pad_out_en == 0 && b_.dut_pins().pad_bidir_en == 0,
             "HIGHZ: pad_out_en_o 0x%llX pad_bidir_en_o 0x%llX, expected 0",
             (unsigned long long)b_.dut_pins().pad_out_en,
             (unsigned long long)b_.dut_pins().pad_bidir_en);
    check_length(kIrHighz);
    b_.dr(std::vector<bool>(L_, false));  // Update-DR in HIGHZ: no effect
    b_.randomize_inputs();
    expect_pins(from_pattern(ones, true), "HIGHZ after a DR scan and new core values");
    b_.ir(kIrSample);
    expect_function("SAMPLE/PRELOAD after HIGHZ");
    // HIGHZ straight from function, with random safe-value update stage.
    b_.tms_reset();
    b_.ir(kIrHighz);
    expect_pins(from_pattern(safe_pattern(), true), "HIGHZ after Test-Logic-Reset");
    b_.ir(kIrBypass);
    expect_function("BYPASS after HIGHZ");
  }

  // ---- CLAMP -------------------------------------------------------------------------
  void clamp() {
    for (int i = 0; i < 6; ++i) {
      std::vector<bool> P = random_pattern(L_);
      b_.ir(kIrSample);
      b_.dr(P);
      if (i & 1) {  // PRELOAD, EXTEST, CLAMP: the pins do not change at CLAMP's Update-IR
        b_.ir(kIrExtest);
        expect_pins(from_pattern(P, false), "EXTEST before CLAMP");
      }
      b_.ir(kIrClamp);
      expect_pins(from_pattern(P, false), "CLAMP after PRELOAD");
      check_length(kIrClamp);
      std::vector<bool> out = b_.dr({true, true});
      IW_CHECK(b_.chk, out.size() == 2 && !out[0] && out[1],
               "CLAMP: BYPASS shifted %d%d, expected capture 0 then the 1 shifted in",
               out.size() > 0 ? int(out[0]) : -1, out.size() > 1 ? int(out[1]) : -1);
      b_.dr(random_pattern(L_));
      b_.randomize_inputs();
      expect_pins(from_pattern(P, false), "CLAMP after DR scans and new core values");
      b_.ir(i & 2 ? kIrBypass : kIrSample);
      expect_function("function after CLAMP");
    }
  }

  // ---- Test-Logic-Reset --------------------------------------------------------------
  // The partial shift of an EXTEST scan: Capture-DR, n bits in Shift-DR, no exit.
  void partial_extest_shift(int n) {
    b_.jtag.goto_state(tap::kShiftDr);
    b_.jtag.shift(random_pattern(n), false);
    b_.run();
  }
  void expect_idcode_selected(const char* what) {
    std::vector<bool> out = b_.dr(std::vector<bool>(32, false));
    IW_CHECK(b_.chk, lsb_value(out, 0, 32) == cfg_.idcode, "%s: IR not IDCODE (captured 0x%08llX)",
             what, (unsigned long long)lsb_value(out, 0, 32));
  }
  void resets() {
    const uint32_t modes[3] = {kIrExtest, kIrClamp, kIrHighz};
    for (uint32_t op : modes) {
      // From Run-Test/Idle.
      b_.ir(kIrSample);
      b_.dr(random_pattern(L_));
      b_.ir(op);
      b_.randomize_inputs();
      b_.tms_reset();
      expect_function("five TMS-high edges from Run-Test/Idle");
      expect_idcode_selected("after TMS reset from Run-Test/Idle");
      // From Shift-DR of a boundary scan (EXTEST: the partial register is updated and
      // driven for three periods on the way; the lockstep model follows each edge).
      b_.ir(kIrSample);
      b_.dr(random_pattern(L_));
      b_.ir(op == kIrHighz ? kIrHighz : kIrExtest);
      partial_extest_shift(int(b_.rng.range(1, L_ - 1)));
      b_.tms_reset();
      expect_function("five TMS-high edges from Shift-DR");
      expect_idcode_selected("after TMS reset from Shift-DR");
    }
    // TRST_n in the middle of an EXTEST shift: function at once, update stage safe.
    for (int i = 0; i < 4; ++i) {
      b_.ir(kIrSample);
      b_.dr(random_pattern(L_));
      b_.ir(kIrExtest);
      partial_extest_shift(int(b_.rng.range(1, L_ - 1)));
      b_.trst_pulse();
      expect_function("TRST_n in the middle of an EXTEST shift");
      expect_idcode_selected("after TRST_n");
      b_.ir(kIrExtest);
      expect_pins(from_pattern(safe_pattern(), false), "EXTEST after TRST_n: safe values");
    }
    // TRST_n from Run-Test/Idle in CLAMP.
    b_.ir(kIrClamp);
    b_.trst_pulse();
    expect_function("TRST_n in CLAMP");
  }

  // ---- Random traffic ----------------------------------------------------------------
  void schedule_traffic(int n) {
    for (int i = 0; i < n; ++i) {
      ++traffic_pending_;
      b_.timers.after(b_.rng.range(1000, 40 * kTckPs), [this] {
        --traffic_pending_;
        b_.randomize_inputs();
      });
    }
  }
  void random_traffic() {
    int ops = int(b_.args.num("ops", 300));
    const uint32_t main_ops[6] = {kIrExtest, kIrSample, kIrClamp,
                                  kIrHighz,  kIrIdcode, kIrBypass};
    for (int i = 0; i < ops && b_.chk.errors() == 0; ++i) {
      int what = int(b_.rng.range(0, 99));
      if (b_.rng.chance(0.4)) schedule_traffic(int(b_.rng.range(1, 4)));
      if (what < 30) {
        uint32_t op = b_.rng.chance(0.8) ? main_ops[b_.rng.range(0, 5)] : uint32_t(b_.rng.range(0, 15));
        if (b_.rng.chance(0.1)) {
          // An IR scan of another length, or one held in Pause-IR.
          int len = int(b_.rng.range(1, 9));
          b_.jtag.ir_scan(uint32_t(b_.rng.bits(9)), len);
        } else if (b_.rng.chance(0.1)) {
          b_.jtag.goto_state(tap::kShiftIr);
          b_.jtag.shift(lsb_bits(op, 2), true);
          b_.jtag.goto_state(tap::kPauseIr);
          b_.jtag.wait_ps(b_.rng.range(1, 5) * kTckPs);
          b_.jtag.goto_state(tap::kShiftIr);
          b_.jtag.shift(lsb_bits(op >> 2, 2), true);
          b_.jtag.goto_state(tap::kUpdateIr);
          b_.jtag.goto_state(tap::kRunIdle);
        } else {
          b_.jtag.ir_scan(op, kIrLen);
        }
        b_.run();
      } else if (what < 80) {
        const int lens[7] = {0, 1, L_ - 1, L_, L_ + 1, 2 * L_, int(b_.rng.range(0, 3 * L_))};
        int n = lens[b_.rng.range(0, 6)];
        int pause = b_.rng.chance(0.15) && n > 1 ? int(b_.rng.range(1, n - 1)) : -1;
        b_.dr(random_pattern(n), b_.rng.chance(0.8) ? tap::kRunIdle : tap::kPauseDr, pause);
        note_update(n);
      } else if (what < 88) {
        b_.randomize_inputs();
      } else if (what < 92) {
        b_.idle(int(b_.rng.range(1, 6)));
      } else if (what < 95) {
        b_.tms_reset();
      } else if (what < 97) {
        b_.trst_pulse();
      } else {
        partial_extest_shift(int(b_.rng.range(1, L_ + 2)));
        if (b_.rng.chance(0.5)) b_.trst_pulse();
        else b_.tms_reset();
      }
    }
    b_.run();
    // The traffic still pending lands before the next scenario computes its
    // expectations.
    b_.run_while([this] { return traffic_pending_ > 0; });
  }

  Bench<Top>& b_;
  const Config cfg_;
  const int L_;
  std::set<std::string> tests_;
  std::set<int> update_counts_;
  std::vector<int> captured_[2];
  int traffic_pending_ = 0;
  int measured_boundary_ = -1;
};

}  // namespace ib
