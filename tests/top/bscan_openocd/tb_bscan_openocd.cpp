// OpenOCD as the probe of imp_bscan: the simulation serves OpenOCD's remote_bitbang
// protocol on a loopback port, OpenOCD runs an EXTEST sequence (irscan, drscan) from
// tests/cases/bscan_openocd, and the pins are compared with the reference model
// (ib_model.h) after every pin change; the pins after each update (CLAMP's and HIGHZ's
// included) and the IB_ lines' captures are also checked against the patterns of the
// script and the specification's tables (default configuration).
#include <signal.h>
#include <verilated.h>

#include <algorithm>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vimp_bscan.h"
#include "ib_expect.h"
#include "ib_model.h"
#include "iw_bitbang.h"
#include "iw_sim.h"
#include "iw_tap.h"

namespace {

namespace tap = iw::tap;
constexpr uint64_t kTckHalfMinPs = 10000;  // TCK at most 50 MHz

uint64_t mask_of(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

// A pin snapshot at the falling edge of an Update-IR, a boundary Update-DR or an
// Update-DR in CLAMP or HIGHZ.
struct Event {
  bool ir;
  uint32_t ir_value;  // IR after the edge
  ib::Pins pins;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : ctx_(new VerilatedContext),
        args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("bscan_openocd"),
        wd_(chk_, args_.num("max_edges", 2000000)),
        cfg_(ib::Config::standard()),
        model_(cfg_) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    dut_.reset(new Vimp_bscan(ctx_.get()));
    half_ps_ = args_.num("tck_half_ps", kTckHalfMinPs);
  }
  ~Bench() { dut_->final(); }
  int run();

  // remote_bitbang target.
  void jtag_write(bool tck, bool tms, bool tdi);
  void jtag_reset(bool trst, bool srst);
  bool read_tdo();

 private:
  void eval() {
    ctx_->time(now_ps_);
    chk_.set_time(now_ps_);
    dut_->eval();
  }
  ib::Inputs effective() const {
    ib::Inputs e = in_;
    e.pad_bidir_in = ib::pad_feedback(model_.pins(in_), board_, cfg_.num_bidir);
    return e;
  }
  ib::Pins dut_pins() const {
    ib::Pins p;
    p.core_in = uint64_t(dut_->core_in_o);
    p.pad_out = uint64_t(dut_->pad_out_o);
    p.pad_out_en = uint64_t(dut_->pad_out_en_o);
    p.core_bidir_in = uint64_t(dut_->core_bidir_in_o);
    p.pad_bidir_out = uint64_t(dut_->pad_bidir_out_o);
    p.pad_bidir_en = uint64_t(dut_->pad_bidir_en_o);
    return p;
  }
  // Inputs to the DUT, evaluated, pins compared with the model.
  void settle(const char* where) {
    ib::Inputs e = effective();
    dut_->pad_in_i = e.pad_in;
    dut_->core_out_i = e.core_out;
    dut_->core_out_en_i = e.core_out_en;
    dut_->core_bidir_out_i = e.core_bidir_out;
    dut_->core_bidir_en_i = e.core_bidir_en;
    dut_->pad_bidir_in_i = e.pad_bidir_in;
    eval();
    ib::Pins want = model_.pins(e), got = dut_pins();
    if (got != want && ++pin_mismatch_ <= 10)
      chk_.fail("%s (TAP state %X, IR 0x%X): pins %s, model %s", where, model_.state(),
                model_.ir(), got.str().c_str(), want.str().c_str());
    ++pin_compares_;
  }
  void power_up();
  bool read_patterns();
  void check_output();
  ib::Pins from_pattern(uint64_t P) const {
    return ib::pins_from_pattern(cfg_, P, in_.pad_in, board_);
  }
  ib::Pins highz_of(uint64_t P) const { return ib::pins_highz(cfg_, P, in_.pad_in, board_); }
  uint64_t capture_expected() const { return ib::capture_word(cfg_, effective()); }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vimp_bscan> dut_;
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Watchdog wd_;
  ib::Config cfg_;
  ib::Tap model_;
  ib::Inputs in_;
  uint64_t board_ = 0;

  uint64_t now_ps_ = 0, half_ps_ = kTckHalfMinPs, last_change_ps_ = 0,
           tck_half_min_ps_ = UINT64_MAX;
  bool tck_ = false, tms_ = true, tdi_ = false, trst_n_ = true;
  iw::bitbang::Counts bb_;
  uint64_t tdo_mismatch_ = 0, pin_mismatch_ = 0, pin_compares_ = 0, edges_ = 0;
  std::vector<Event> events_;
  std::vector<uint64_t> patterns_;
  uint64_t sample_capture_expected_ = 0, extest1_capture_expected_ = 0;
  bool sample_captured_ = false, extest1_captured_ = false;

  iw::bitbang::Launch launch_;
  iw::bitbang::Session session_;
};

void Bench::power_up() {
  in_.pad_in = rng_.bits(64) & mask_of(cfg_.num_in);
  in_.core_out = rng_.bits(64) & mask_of(cfg_.num_out);
  in_.core_out_en = rng_.bits(64) & mask_of(cfg_.num_out_en);
  in_.core_bidir_out = rng_.bits(64) & mask_of(cfg_.num_bidir);
  in_.core_bidir_en = rng_.bits(64) & mask_of(cfg_.num_bidir);
  board_ = rng_.bits(64) & mask_of(cfg_.num_bidir);
  std::printf("inputs: pad_in %llX core_out %llX core_out_en %llX core_bidir_out %llX "
              "core_bidir_en %llX board %llX\n",
              (unsigned long long)in_.pad_in, (unsigned long long)in_.core_out,
              (unsigned long long)in_.core_out_en, (unsigned long long)in_.core_bidir_out,
              (unsigned long long)in_.core_bidir_en, (unsigned long long)board_);
  dut_->tck_i = 0;
  dut_->tms_i = 1;
  dut_->tdi_i = 0;
  dut_->trst_ni = 1;
  eval();
  dut_->trst_ni = 0;
  model_.trst();
  settle("power-up TRST_n");
  now_ps_ += 20000;
  dut_->trst_ni = 1;
  settle("power-up TRST_n released");
  last_change_ps_ = now_ps_;
}

void Bench::jtag_write(bool tck, bool tms, bool tdi) {
  uint64_t t = last_change_ps_ + half_ps_ + rng_.range(0, 999);
  if (t > now_ps_) now_ps_ = t;
  bool rise = tck && !tck_, fall = !tck && tck_;
  if (rise || fall) {
    uint64_t half = now_ps_ - last_change_ps_;
    if (half < tck_half_min_ps_) tck_half_min_ps_ = half;
    wd_.tick();
    ++edges_;
  }
  // TMS and TDI settle before a rising TCK and change after a falling one.
  if (rise) {
    tms_ = tms;
    tdi_ = tdi;
    dut_->tms_i = tms;
    dut_->tdi_i = tdi;
    eval();
    if (trst_n_) {
      int before = model_.state();
      if (before == tap::kCaptureDr && model_.boundary_selected()) {
        uint64_t cap = capture_expected();
        // The scans of the script, in order: SAMPLE, then the first EXTEST scan.
        if (!sample_captured_ && model_.ir() == ib::kIrSample) {
          sample_captured_ = true;
          sample_capture_expected_ = cap;
        } else if (sample_captured_ && !extest1_captured_ && model_.ir() == ib::kIrExtest) {
          extest1_captured_ = true;
          extest1_capture_expected_ = cap;
        }
      }
      model_.rising(tms, tdi, effective());
    }
    tck_ = true;
    dut_->tck_i = 1;
    settle("rising TCK");
  } else {
    tck_ = tck;
    dut_->tck_i = tck;
    if (fall && trst_n_) model_.falling();
    settle(fall ? "falling TCK" : "TCK unchanged");
    if (fall && trst_n_) {
      if (bool(dut_->tdo_oe_o) != model_.tdo_oe() && ++tdo_mismatch_ <= 5)
        chk_.fail("falling TCK in state %X: tdo_oe_o %d, model %d", model_.state(), dut_->tdo_oe_o,
                  model_.tdo_oe());
      if (model_.state() == tap::kUpdateIr) events_.push_back({true, model_.ir(), dut_pins()});
      bool bypass_mode = model_.ir() == ib::kIrClamp || model_.ir() == ib::kIrHighz;
      if (model_.state() == tap::kUpdateDr && (model_.boundary_selected() || bypass_mode))
        events_.push_back({false, model_.ir(), dut_pins()});
    }
    tms_ = tms;
    tdi_ = tdi;
    dut_->tms_i = tms;
    dut_->tdi_i = tdi;
    eval();
  }
  last_change_ps_ = now_ps_;
}

void Bench::jtag_reset(bool trst, bool srst) {
  if (srst) chk_.fail("OpenOCD asserted SRST; the configuration has no system reset");
  now_ps_ = std::max(now_ps_, last_change_ps_ + half_ps_);
  if (trst && trst_n_) ++bb_.trst_asserts;
  trst_n_ = !trst;
  dut_->trst_ni = trst_n_;
  if (trst) model_.trst();
  settle(trst ? "TRST_n asserted" : "TRST_n released");
  last_change_ps_ = now_ps_;
}

// OpenOCD samples TDO with TCK low, after the falling edge: the retime flop.
bool Bench::read_tdo() {
  if (model_.tdo_oe()) {
    if (bool(dut_->tdo_o) != model_.tdo() && ++tdo_mismatch_ <= 5)
      chk_.fail("TDO read in state %X (IR 0x%X): %d, model %d", model_.state(), model_.ir(),
                dut_->tdo_o, model_.tdo());
    chk_.count_check();
  }
  return dut_->tdo_o;
}

// The 13-bit drscan values of the script, in order.
bool Bench::read_patterns() {
  std::string path = args_.str("cfg_dir", "tests/cases/bscan_openocd") + "/extest.cfg";
  std::ifstream f(path);
  if (!f) {
    chk_.fail("cannot read %s", path.c_str());
    return false;
  }
  std::string line, key = "drscan ib.tap 13 ";
  while (std::getline(f, line)) {
    if (line.find('#') != std::string::npos && line.find('#') < line.find(key)) continue;
    size_t at = line.find(key);
    if (at == std::string::npos) continue;
    patterns_.push_back(std::strtoull(line.c_str() + at + key.size(), nullptr, 0));
  }
  IW_CHECK(chk_, patterns_.size() == 3, "%s: %zu drscan lines of 13 bits, expected 3", path.c_str(),
           patterns_.size());
  return patterns_.size() == 3;
}

// One IB_ line with one hexadecimal field; false (with the reason) when it is missing,
// repeated or not a number.
bool parse_field(const std::string& output, const std::string& tag, uint64_t& value,
                 std::string& why) {
  std::string found;
  if (!iw::bitbang::find_tagged_line(output, tag, false, found, why)) return false;
  std::istringstream words(found);
  std::string word, extra;
  words >> word;
  if (words >> extra) {
    why = "more than one field";
    return false;
  }
  return iw::bitbang::parse_hex(word, value, why);
}

void Bench::check_output() {
  uint64_t v = 0;
  std::string why;
  auto get = [&](const char* tag) {
    bool ok = parse_field(session_.output, tag, v, why);
    IW_CHECK(chk_, ok, "OpenOCD line %s: %s", tag, why.c_str());
    return ok;
  };
  if (get("IB_IDCODE"))
    IW_CHECK(chk_, v == cfg_.idcode, "IDCODE 0x%08llX, expected 0x%08X", (unsigned long long)v,
             cfg_.idcode);
  IW_CHECK(chk_, sample_captured_ && extest1_captured_, "the script's SAMPLE and EXTEST captures "
           "were not both seen at the pins");
  if (get("IB_SAMPLE"))
    IW_CHECK(chk_, v == sample_capture_expected_, "SAMPLE captured 0x%04llX, expected 0x%04llX",
             (unsigned long long)v, (unsigned long long)sample_capture_expected_);
  if (get("IB_EXTEST1"))
    IW_CHECK(chk_, v == extest1_capture_expected_, "first EXTEST scan captured 0x%04llX, expected 0x%04llX",
             (unsigned long long)v, (unsigned long long)extest1_capture_expected_);
  // CLAMP and HIGHZ put BYPASS on the path: one bit, capturing 0.
  if (get("IB_CLAMP"))
    IW_CHECK(chk_, v == 0, "CLAMP's one-bit scan captured %llu, expected 0 (BYPASS)",
             (unsigned long long)v);
  if (get("IB_HIGHZ"))
    IW_CHECK(chk_, v == 0, "HIGHZ's one-bit scan captured %llu, expected 0 (BYPASS)",
             (unsigned long long)v);
  if (get("IB_EXTEST2")) {
    // The second EXTEST capture sees the pins as the first scan drove them (the update
    // stage unchanged by CLAMP's and HIGHZ's Update-DR).
    ib::Inputs e = in_;
    ib::Pins driven = from_pattern(patterns_.size() == 3 ? patterns_[1] : 0);
    e.pad_bidir_in = driven.core_bidir_in;
    uint64_t want = 0;
    for (int p = 0; p < cfg_.length(); ++p) {
      int c = cfg_.chain_order[p], n = cfg_.pin(c);
      uint64_t src = cfg_.kind(c) == ib::kInput      ? e.pad_in
                     : cfg_.kind(c) == ib::kOutput   ? e.core_out
                     : cfg_.kind(c) == ib::kOutEn    ? e.core_out_en
                     : cfg_.kind(c) == ib::kBidirData ? e.pad_bidir_in
                                                      : e.core_bidir_en;
      want |= ((src >> n) & 1) << p;
    }
    IW_CHECK(chk_, v == want, "second EXTEST scan captured 0x%04llX, expected 0x%04llX",
             (unsigned long long)v, (unsigned long long)want);
  }
  if (get("IB_BYPASS"))
    IW_CHECK(chk_, v == 0, "BYPASS captured %llu, expected 0", (unsigned long long)v);

  iw::bitbang::check_exit(chk_, session_, launch_);
}

int Bench::run() {
  signal(SIGPIPE, SIG_IGN);
  power_up();
  bool have_patterns = read_patterns();

  int lsock = -1, port = 0;
  if (!iw::bitbang::listen_loopback(chk_, lsock, port)) return chk_.finish();
  std::string dir = args_.str("cfg_dir", "tests/cases/bscan_openocd");
  launch_ = {args_.str("openocd", "openocd"), dir + "/imp_bscan.cfg", dir + "/extest.cfg",
             "IB_EXEC_FAILED"};
  double timeout_s = args_.real("timeout_s", 30.0);
  session_ = iw::bitbang::run_session(chk_, launch_, lsock, port, timeout_s, wd_,
                                      [this](char letter, std::string& reply) {
                                        return iw::bitbang::serve(*this, bb_, chk_, letter, reply);
                                      });

  iw::bitbang::print_output(session_);

  iw::bitbang::check_session(chk_, session_, bb_, timeout_s, wd_.expired(), "TCK edge");
  IW_CHECK(chk_, tdo_mismatch_ == 0, "%llu TDO or tdo_oe_o mismatches", (unsigned long long)tdo_mismatch_);
  IW_CHECK(chk_, pin_mismatch_ == 0, "%llu of %llu pin compares differ from the model",
           (unsigned long long)pin_mismatch_, (unsigned long long)pin_compares_);
  IW_CHECK(chk_, tck_half_min_ps_ >= kTckHalfMinPs, "TCK half period %llu ps, shorter than 10 ns",
           (unsigned long long)tck_half_min_ps_);
  IW_CHECK(chk_, !ctx_->gotFinish(), "the simulation stopped ($finish or a failed assertion)");
  IW_CHECK(chk_, ctx_->errorCount() == 0, "%d assertion failures in the bound checkers",
           int(ctx_->errorCount()));
  check_output();

  // The pins at the script's updates: SAMPLE's Update-DR leaves them in function;
  // the first EXTEST Update-IR drives the preload; each EXTEST Update-DR its pattern;
  // CLAMP's Update-IR and Update-DR hold the first scan's pattern; HIGHZ's turn every
  // enable off; the second EXTEST Update-IR drives the first scan's pattern again;
  // BYPASS's Update-IR returns them to function.
  if (have_patterns) {
    std::vector<const Event*> extest_ir, extest_dr, sample_dr, bypass_ir, clamp_ir, clamp_dr,
        highz_ir, highz_dr;
    for (const Event& e : events_) {
      if (e.ir && e.ir_value == ib::kIrExtest) extest_ir.push_back(&e);
      if (e.ir && e.ir_value == ib::kIrClamp) clamp_ir.push_back(&e);
      if (e.ir && e.ir_value == ib::kIrHighz) highz_ir.push_back(&e);
      if (!e.ir && e.ir_value == ib::kIrClamp) clamp_dr.push_back(&e);
      if (!e.ir && e.ir_value == ib::kIrHighz) highz_dr.push_back(&e);
      if (e.ir && e.ir_value == ib::kIrBypass) bypass_ir.push_back(&e);
      if (!e.ir && e.ir_value == ib::kIrExtest) extest_dr.push_back(&e);
      if (!e.ir && e.ir_value == ib::kIrSample) sample_dr.push_back(&e);
    }
    ib::Pins function;
    function.core_in = in_.pad_in;
    function.pad_out = in_.core_out;
    for (int k = 0; k < cfg_.num_out; ++k)
      function.pad_out_en |= ((in_.core_out_en >> cfg_.out_en_map[k]) & 1) << k;
    function.pad_bidir_out = in_.core_bidir_out;
    function.pad_bidir_en = in_.core_bidir_en;
    function.core_bidir_in = ib::pad_feedback(function, board_, cfg_.num_bidir);
    IW_CHECK(chk_, sample_dr.size() == 1 && extest_ir.size() == 2 && extest_dr.size() == 2 &&
                       !bypass_ir.empty(),
             "updates seen: %zu SAMPLE Update-DR, %zu EXTEST Update-IR, %zu EXTEST Update-DR, "
             "%zu BYPASS Update-IR; expected 1, 2, 2 and at least 1",
             sample_dr.size(), extest_ir.size(), extest_dr.size(), bypass_ir.size());
    IW_CHECK(chk_, clamp_ir.size() == 1 && clamp_dr.size() == 1 && highz_ir.size() == 1 &&
                       highz_dr.size() == 1,
             "updates seen: %zu CLAMP Update-IR, %zu CLAMP Update-DR, %zu HIGHZ Update-IR, "
             "%zu HIGHZ Update-DR; expected 1 each",
             clamp_ir.size(), clamp_dr.size(), highz_ir.size(), highz_dr.size());
    if (sample_dr.size() == 1)
      IW_CHECK(chk_, sample_dr[0]->pins == function, "after the PRELOAD Update-DR: pins %s, expected %s",
               sample_dr[0]->pins.str().c_str(), function.str().c_str());
    if (!extest_ir.empty()) {
      ib::Pins want = from_pattern(patterns_[0]);
      IW_CHECK(chk_, extest_ir[0]->pins == want, "at EXTEST's Update-IR: pins %s, expected %s",
               extest_ir[0]->pins.str().c_str(), want.str().c_str());
    }
    const ib::Pins held = from_pattern(patterns_[1]), highz = highz_of(patterns_[1]);
    auto expect = [&](const std::vector<const Event*>& list, const ib::Pins& want,
                      const char* what) {
      if (!list.empty())
        IW_CHECK(chk_, list[0]->pins == want, "%s: pins %s, expected %s", what,
                 list[0]->pins.str().c_str(), want.str().c_str());
    };
    expect(clamp_ir, held, "at CLAMP's Update-IR (update stage held)");
    expect(clamp_dr, held, "after CLAMP's one-bit Update-DR (update stage held)");
    expect(highz_ir, highz, "at HIGHZ's Update-IR (every enable off)");
    expect(highz_dr, highz, "after HIGHZ's one-bit Update-DR (every enable off)");
    for (const std::vector<const Event*>* list : {&highz_ir, &highz_dr})
      if (!list->empty())
        IW_CHECK(chk_, (*list)[0]->pins.pad_out_en == 0 && (*list)[0]->pins.pad_bidir_en == 0,
                 "in HIGHZ: pad_out_en_o 0x%llX, pad_bidir_en_o 0x%llX, expected 0",
                 (unsigned long long)(*list)[0]->pins.pad_out_en,
                 (unsigned long long)(*list)[0]->pins.pad_bidir_en);
    if (extest_ir.size() >= 2)
      IW_CHECK(chk_, extest_ir[1]->pins == held,
               "at the second EXTEST Update-IR (after HIGHZ): pins %s, expected %s",
               extest_ir[1]->pins.str().c_str(), held.str().c_str());
    for (size_t i = 0; i < extest_dr.size() && i < 2; ++i) {
      ib::Pins want = from_pattern(patterns_[1 + i]);
      IW_CHECK(chk_, extest_dr[i]->pins == want, "after EXTEST scan %zu: pins %s, expected %s",
               i + 1, extest_dr[i]->pins.str().c_str(), want.str().c_str());
    }
    if (!bypass_ir.empty())
      IW_CHECK(chk_, bypass_ir.back()->pins == function, "at BYPASS's Update-IR: pins %s, expected %s",
               bypass_ir.back()->pins.str().c_str(), function.str().c_str());
  }

  std::printf("MEASURE tck_half_min_ps=%llu tck_edges=%llu\n", (unsigned long long)tck_half_min_ps_,
              (unsigned long long)edges_);
  iw::bitbang::print_counts(bb_);
  std::printf("MEASURE wall_s=%.2f\n", session_.wall_s);
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
