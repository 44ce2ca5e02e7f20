// OpenOCD as the probe of imp-watch (EXT_BSCAN = 1) with imp_bscan_chain on its external
// port: OpenOCD runs EXTEST and debug-chain scans in one remote_bitbang session
// (tests/cases/watch_bscan_openocd); pins against ib_model.h at every TCK edge and after
// each update, the port against the specification's table, boundary captures against the
// model and debug-chain captures against imp-watch's reference model (iw_model.h).
#include <signal.h>
#include <verilated.h>

#include <algorithm>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_watch_bscan.h"
#include "ib_expect.h"
#include "ib_model.h"
#include "iw_bitbang.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "iw_tap.h"

namespace {

namespace tap = iw::tap;
using Top = Vtb_watch_bscan;
constexpr uint64_t kTckHalfMinPs = 10000;  // TCK at most 50 MHz
constexpr uint64_t kClkPs = 2000;          // clk_i, 500 MHz

uint64_t mask_of(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

// A pin snapshot at the falling edge of an Update-IR or of an Update-DR of the boundary
// register, of the debug chain or of BYPASS in CLAMP or HIGHZ.
struct Event {
  enum Kind { kUpdateIr, kBoundaryDr, kDebugDr, kBypassDr } kind;
  uint32_t ir_value;  // IR after the edge
  ib::Pins pins;
};

// One drscan of the script: the echo tag and its fields (width, value), LSB field first.
struct Scan {
  std::string tag;
  std::vector<std::pair<int, uint64_t>> fields;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : ctx_(new VerilatedContext),
        args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("watch_bscan_openocd"),
        wd_(chk_, args_.num("max_edges", 4000000)),
        cfg_(watch_config()),
        model_(cfg_, ib::kWatchExt),
        iw_model_(iw::ModelConfig{2, 32, 32, true}) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    dut_.reset(new Top(ctx_.get()));
    half_ps_ = args_.num("tck_half_ps", kTckHalfMinPs);
    next_clk_ps_ = rng_.range(1, kClkPs - 1);
  }
  ~Bench() { dut_->final(); }
  int run();

  // remote_bitbang target.
  void jtag_write(bool tck, bool tms, bool tdi);
  void jtag_reset(bool trst, bool srst);
  bool read_tdo();

 private:
  static ib::Config watch_config() {
    ib::Config c = ib::Config::standard();
    c.idcode = ib::kWatchIdcode;  // imp-watch's TAP answers IDCODE
    return c;
  }
  void eval() {
    ctx_->time(now_ps_);
    dut_->eval();
  }
  // Runs clk_i up to time t (every clk_i edge at or before t), then sets now to t.
  void advance_to(uint64_t t) {
    while (next_clk_ps_ <= t && !wd_.expired()) {
      now_ps_ = next_clk_ps_;
      clk_ = !clk_;
      dut_->clk_i = clk_;
      eval();
      next_clk_ps_ += kClkPs / 2;
    }
    if (now_ps_ < t) now_ps_ = t;
    chk_.set_time(now_ps_);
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
  void check_port(bool rising);
  void power_up();
  bool read_script();
  void check_output();
  ib::Pins from_pattern(uint64_t P) const {
    return ib::pins_from_pattern(cfg_, P, in_.pad_in, board_);
  }
  ib::Pins highz_of(uint64_t P) const { return ib::pins_highz(cfg_, P, in_.pad_in, board_); }
  ib::Pins function_pins() const;
  uint64_t capture_of(const ib::Inputs& e) const { return ib::capture_word(cfg_, e); }
  void check_events();

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Top> dut_;
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Watchdog wd_;
  ib::Config cfg_;
  ib::Tap model_;
  iw::Model iw_model_;
  ib::Inputs in_;
  uint64_t board_ = 0;

  uint64_t now_ps_ = 0, next_clk_ps_ = 0, half_ps_ = kTckHalfMinPs, last_change_ps_ = 0,
           tck_half_min_ps_ = UINT64_MAX;
  bool clk_ = false, tck_ = false, trst_n_ = true;
  iw::bitbang::Counts bb_;
  uint64_t tdo_mismatch_ = 0, tdo_unmodelled_ = 0, pin_mismatch_ = 0, pin_compares_ = 0,
           port_errors_ = 0, port_compares_ = 0, edges_ = 0;
  std::vector<Event> events_;
  std::vector<Scan> boundary_scans_, debug_scans_;
  std::vector<uint64_t> boundary_captures_;  // model's capture at each boundary Capture-DR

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
  // The system side idle.
  Top* d = dut_.get();
  d->test_mode_i = 0;
  d->spi_sclk_i = 0;
  d->spi_cs_ni = 1;
  d->spi_mosi_i = 0;
  d->bus_valid_i = 0;
  d->bus_addr_i = 0;
  d->bus_data_i = 0;
  d->bus_ctrl_i = 0;
  d->bus_extern_i = 0;
  d->mbox_h2c_ready_i = 0;
  d->mbox_c2h_data_i = 0;
  d->mbox_c2h_valid_i = 0;
  d->tck_i = 0;
  d->tms_i = 1;
  d->tdi_i = 0;
  // Resets at 1 first, so that the falls of rst_ni and TRST_n are edges the RTL sees.
  d->clk_i = 0;
  d->rst_ni = 1;
  d->trst_ni = 1;
  eval();
  d->rst_ni = 0;
  d->trst_ni = 0;
  model_.trst();
  iw_model_.reset();
  settle("power-up TRST_n and rst_ni");
  advance_to(now_ps_ + 2 * kClkPs + rng_.range(0, kClkPs - 1));
  // A reset that starts asserted is no edge to the simulator: the flops reset through
  // the TCK and SCLK reset paths get one TCK and one SCLK pulse while rst_ni and TRST_n
  // hold them (TMS high, CS_n high).
  d->tck_i = 1;
  d->spi_sclk_i = 1;
  settle("power-up TCK pulse under reset");
  advance_to(now_ps_ + kTckHalfMinPs);
  d->tck_i = 0;
  d->spi_sclk_i = 0;
  settle("power-up TCK pulse under reset");
  // Both resets held with clk_i running, released off the clock edges.
  advance_to(now_ps_ + 10 * kClkPs + rng_.range(0, kClkPs - 1));
  d->rst_ni = 1;
  eval();
  advance_to(now_ps_ + 4 * kClkPs + rng_.range(0, kClkPs - 1));
  d->trst_ni = 1;
  settle("power-up TRST_n released");
  advance_to(now_ps_ + 10 * kClkPs);
  last_change_ps_ = now_ps_;
}

// The external port against the specification's table, from the model's TAP state and IR.
void Bench::check_port(bool rising) {
  Top* d = dut_.get();
  bool sel = model_.boundary_selected();
  int s = model_.state();
  struct {
    const char* name;
    int got, want;
  } rows[] = {
      {"bscan_select_o", d->obs_bscan_select_o, sel},
      {"bscan_reset_o", d->obs_bscan_reset_o, s == tap::kReset},
      {"bscan_capture_dr_o", d->obs_bscan_capture_dr_o, sel && s == tap::kCaptureDr},
      {"bscan_shift_dr_o", d->obs_bscan_shift_dr_o, sel && s == tap::kShiftDr},
      {"bscan_update_dr_o", d->obs_bscan_update_dr_o, sel && s == tap::kUpdateDr},
      {"bscan_tdi_o", d->obs_bscan_tdi_o, d->tdi_i},
      {"bscan_extest_o", d->obs_bscan_extest_o, model_.modes().extest},
      {"bscan_clamp_o", d->obs_bscan_clamp_o, model_.modes().clamp},
      {"bscan_highz_o", d->obs_bscan_highz_o, model_.modes().highz},
  };
  ++port_compares_;
  for (const auto& r : rows)
    if (r.got != r.want && ++port_errors_ <= 10)
      chk_.fail("%s TCK, TAP state %X, IR 0x%X: %s %d, expected %d", rising ? "rising" : "falling",
                s, model_.ir(), r.name, r.got, r.want);
  chk_.count_check();
}

// The pins in function (no mode line), from the pin-mux table.
ib::Pins Bench::function_pins() const {
  ib::Pins f;
  f.core_in = in_.pad_in;
  f.pad_out = in_.core_out;
  for (int k = 0; k < cfg_.num_out; ++k)
    f.pad_out_en |= ((in_.core_out_en >> cfg_.out_en_map[k]) & 1) << k;
  f.pad_bidir_out = in_.core_bidir_out;
  f.pad_bidir_en = in_.core_bidir_en;
  f.core_bidir_in = ib::pad_feedback(f, board_, cfg_.num_bidir);
  return f;
}

// TMS and TDI settle before a rising TCK and change after a falling one; each change
// comes at least half a TCK period (and part of a clk_i period, so TCK stays
// asynchronous to clk_i) after the previous one, clk_i running in between.
void Bench::jtag_write(bool tck, bool tms, bool tdi) {
  advance_to(last_change_ps_ + half_ps_ + rng_.range(0, kClkPs - 1));
  bool rise = tck && !tck_, fall = !tck && tck_;
  if (rise || fall) {
    uint64_t half = now_ps_ - last_change_ps_;
    if (half < tck_half_min_ps_) tck_half_min_ps_ = half;
    wd_.tick();
    ++edges_;
  }
  if (rise) {
    dut_->tms_i = tms;
    dut_->tdi_i = tdi;
    eval();
    if (trst_n_) {
      if (model_.state() == tap::kCaptureDr && model_.boundary_selected())
        boundary_captures_.push_back(capture_of(effective()));
      model_.rising(tms, tdi, effective());
    }
    tck_ = true;
    dut_->tck_i = 1;
    settle("rising TCK");
    if (trst_n_) check_port(true);
  } else {
    tck_ = tck;
    dut_->tck_i = tck;
    if (fall && trst_n_) model_.falling();
    settle(fall ? "falling TCK" : "TCK unchanged");
    if (fall && trst_n_) {
      check_port(false);
      if (bool(dut_->tdo_oe_o) != model_.tdo_oe() && ++tdo_mismatch_ <= 5)
        chk_.fail("falling TCK in state %X: tdo_oe_o %d, model %d", model_.state(), dut_->tdo_oe_o,
                  model_.tdo_oe());
      if (model_.state() == tap::kUpdateIr)
        events_.push_back({Event::kUpdateIr, model_.ir(), dut_pins()});
      if (model_.state() == tap::kUpdateDr && model_.boundary_selected())
        events_.push_back({Event::kBoundaryDr, model_.ir(), dut_pins()});
      if (model_.state() == tap::kUpdateDr && model_.debug_chain_selected())
        events_.push_back({Event::kDebugDr, model_.ir(), dut_pins()});
      if (model_.state() == tap::kUpdateDr &&
          (model_.ir() == ib::kIrClamp || model_.ir() == ib::kIrHighz))
        events_.push_back({Event::kBypassDr, model_.ir(), dut_pins()});
    }
    dut_->tms_i = tms;
    dut_->tdi_i = tdi;
    eval();
  }
  last_change_ps_ = now_ps_;
}

void Bench::jtag_reset(bool trst, bool srst) {
  if (srst) chk_.fail("OpenOCD asserted SRST; the configuration has no system reset");
  advance_to(std::max(now_ps_, last_change_ps_ + half_ps_));
  if (trst && trst_n_) ++bb_.trst_asserts;
  trst_n_ = !trst;
  dut_->trst_ni = trst_n_;
  if (trst) model_.trst();
  settle(trst ? "TRST_n asserted" : "TRST_n released");
  last_change_ps_ = now_ps_;
}

// OpenOCD samples TDO with TCK low, after the falling edge: the retime flop. The debug
// chain's bits are not in the boundary-scan model; its captures are checked from
// OpenOCD's lines instead.
bool Bench::read_tdo() {
  if (model_.tdo_oe()) {
    if (!model_.tdo_known()) {
      ++tdo_unmodelled_;
    } else {
      if (bool(dut_->tdo_o) != model_.tdo() && ++tdo_mismatch_ <= 5)
        chk_.fail("TDO read in state %X (IR 0x%X): %d, model %d", model_.state(), model_.ir(),
                  dut_->tdo_o, model_.tdo());
      chk_.count_check();
    }
  }
  return dut_->tdo_o;
}

// The drscan lines of the script, in order: the 13-bit boundary scans and the 38-bit
// debug-chain frames (32 data, 5 address, 1 write).
bool Bench::read_script() {
  std::string path = args_.str("cfg_dir", "tests/cases/watch_bscan_openocd") + "/extest_debug.cfg";
  std::ifstream f(path);
  if (!f) {
    chk_.fail("cannot read %s", path.c_str());
    return false;
  }
  std::string line, key = "[drscan iw.tap ";
  int line_no = 0;
  bool ok = true;
  while (std::getline(f, line)) {
    ++line_no;
    size_t at = line.find(key), hash = line.find('#');
    if (at == std::string::npos || (hash != std::string::npos && hash < at)) continue;
    Scan s;
    size_t quote = line.find('"');
    if (quote != std::string::npos && quote < at) {
      std::istringstream tag(line.substr(quote + 1, at - quote - 1));
      tag >> s.tag;
    }
    size_t end = line.find(']', at);
    std::istringstream words(line.substr(at + key.size(), end == std::string::npos
                                                              ? std::string::npos
                                                              : end - at - key.size()));
    std::string width, value;
    while (words >> width) {
      if (!(words >> value)) {
        chk_.fail("%s line %d: a drscan width without a value", path.c_str(), line_no);
        ok = false;
        break;
      }
      s.fields.push_back({int(std::strtol(width.c_str(), nullptr, 0)),
                          std::strtoull(value.c_str(), nullptr, 0)});
    }
    bool boundary = s.fields.size() == 1 && s.fields[0].first == cfg_.length();
    bool frame = s.fields.size() == 3 && s.fields[0].first == 32 && s.fields[1].first == 5 &&
                 s.fields[2].first == 1;
    if (s.tag.empty()) {
      chk_.fail("%s line %d: a drscan without an echo tag", path.c_str(), line_no);
      ok = false;
    }
    if (boundary) boundary_scans_.push_back(s);
    if (frame) debug_scans_.push_back(s);
  }
  IW_CHECK(chk_, boundary_scans_.size() == 3, "%s: %zu boundary drscans of %d bits, expected 3",
           path.c_str(), boundary_scans_.size(), cfg_.length());
  IW_CHECK(chk_, debug_scans_.size() >= 2, "%s: %zu debug-chain drscans, expected at least 2",
           path.c_str(), debug_scans_.size());
  return ok && boundary_scans_.size() == 3 && debug_scans_.size() >= 2;
}

// One tagged line: its hexadecimal fields (OpenOCD prints drscan fields in hex).
bool parse_fields(const std::string& output, const std::string& tag, size_t n_fields,
                  std::vector<uint64_t>& fields, std::string& why) {
  std::string found;
  if (!iw::bitbang::find_tagged_line(output, tag, true, found, why)) return false;
  std::istringstream words(found);
  std::string word;
  fields.clear();
  while (words >> word) {
    uint64_t value = 0;
    if (!iw::bitbang::parse_hex(word, value, why)) return false;
    fields.push_back(value);
  }
  if (fields.size() != n_fields) {
    why = std::to_string(fields.size()) + " fields, expected " + std::to_string(n_fields);
    return false;
  }
  return true;
}

void Bench::check_output() {
  std::vector<uint64_t> f;
  std::string why;
  auto get = [&](const std::string& tag, size_t n) {
    bool ok = parse_fields(session_.output, tag, n, f, why);
    IW_CHECK(chk_, ok, "OpenOCD line %s: %s", tag.c_str(), why.c_str());
    return ok;
  };
  if (get("IW_IDCODE", 1))
    IW_CHECK(chk_, f[0] == ib::kWatchIdcode, "IDCODE 0x%08llX, expected 0x%08X",
             (unsigned long long)f[0], ib::kWatchIdcode);
  if (get("IW_SELECT", 1))
    IW_CHECK(chk_, f[0] == ib::kSelCapture, "select register captured 0x%llX, expected 0x%X",
             (unsigned long long)f[0], ib::kSelCapture);
  if (get("IW_BYPASS", 1))
    IW_CHECK(chk_, f[0] == 0, "BYPASS captured %llu, expected 0", (unsigned long long)f[0]);
  // CLAMP and HIGHZ put BYPASS on the path: one bit, capturing 0.
  if (get("IW_CLAMP", 1))
    IW_CHECK(chk_, f[0] == 0, "CLAMP's one-bit scan captured %llu, expected 0 (BYPASS)",
             (unsigned long long)f[0]);
  if (get("IW_HIGHZ", 1))
    IW_CHECK(chk_, f[0] == 0, "HIGHZ's one-bit scan captured %llu, expected 0 (BYPASS)",
             (unsigned long long)f[0]);

  // Boundary captures: the model's at each Capture-DR, in the script's order.
  IW_CHECK(chk_, boundary_captures_.size() == boundary_scans_.size(),
           "%zu boundary Capture-DR states seen, the script has %zu boundary scans",
           boundary_captures_.size(), boundary_scans_.size());
  for (size_t i = 0; i < boundary_scans_.size() && i < boundary_captures_.size(); ++i)
    if (get(boundary_scans_[i].tag, 1))
      IW_CHECK(chk_, f[0] == boundary_captures_[i], "%s captured 0x%04llX, model 0x%04llX",
               boundary_scans_[i].tag.c_str(), (unsigned long long)f[0],
               (unsigned long long)boundary_captures_[i]);
  // The last EXTEST scan's capture from the pin-mux table alone: the pins as the
  // update stage drives them, the first EXTEST scan's pattern held across the debug chain.
  if (boundary_scans_.size() == 3 && get(boundary_scans_[2].tag, 1)) {
    ib::Inputs e = in_;
    e.pad_bidir_in = from_pattern(boundary_scans_[1].fields[0].second).core_bidir_in;
    uint64_t want = capture_of(e);
    IW_CHECK(chk_, f[0] == want, "%s captured 0x%04llX, expected from the held pattern 0x%04llX",
             boundary_scans_[2].tag.c_str(), (unsigned long long)f[0], (unsigned long long)want);
  }

  // Debug-chain captures from the specification ("Debug chain frame"): READY 1, and
  // before any access address and data 0; after a write the write's address and data 0;
  // after a read its address and the register's value, from the reference model.
  iw::BusPins bus{};
  iw::ChipPins chip{};
  iw::ErrorEvents none{};
  uint32_t want_addr = 0, want_data = 0;
  for (const Scan& s : debug_scans_) {
    if (get(s.tag, 3)) {
      IW_CHECK(chk_, f[2] == 1, "%s: READY %llu, expected 1", s.tag.c_str(),
               (unsigned long long)f[2]);
      IW_CHECK(chk_, f[1] == want_addr, "%s: address echo 0x%02llX, expected 0x%02X", s.tag.c_str(),
               (unsigned long long)f[1], want_addr);
      IW_CHECK(chk_, f[0] == want_data, "%s: data 0x%08llX, expected 0x%08X", s.tag.c_str(),
               (unsigned long long)f[0], want_data);
    }
    bool write = s.fields[2].second & 1;
    uint32_t addr = uint32_t(s.fields[1].second & 31), data = uint32_t(s.fields[0].second);
    uint32_t read = iw_model_.step({true, write, addr, data}, bus, chip, none);
    want_addr = addr;
    want_data = write ? 0 : read;
  }

  iw::bitbang::check_exit(chk_, session_, launch_);
}

// The pins at the script's updates: SAMPLE's Update-DR leaves them in function; the
// first EXTEST Update-IR drives the preload; the EXTEST Update-DRs their patterns;
// CLAMP's Update-IR and Update-DR hold the first scan's pattern; HIGHZ's turn every
// enable off; SCAN_N (the instruction after HIGHZ), INTEST and the debug chain's
// Update-DRs leave them in function; the second EXTEST Update-IR drives the pattern the
// update stage held; BYPASS returns them to function.
void Bench::check_events() {
  std::vector<const Event*> extest_ir, extest_dr, sample_dr, scan_n_ir, intest_ir, debug_dr,
      bypass_ir, clamp_ir, clamp_dr, highz_ir, highz_dr;
  for (const Event& e : events_) {
    bool ir = e.kind == Event::kUpdateIr;
    if (ir && e.ir_value == ib::kIrClamp) clamp_ir.push_back(&e);
    if (ir && e.ir_value == ib::kIrHighz) highz_ir.push_back(&e);
    if (e.kind == Event::kBypassDr && e.ir_value == ib::kIrClamp) clamp_dr.push_back(&e);
    if (e.kind == Event::kBypassDr && e.ir_value == ib::kIrHighz) highz_dr.push_back(&e);
    if (ir && e.ir_value == ib::kIrExtest) extest_ir.push_back(&e);
    if (ir && e.ir_value == ib::kIrScanN) scan_n_ir.push_back(&e);
    if (ir && e.ir_value == ib::kIrIntest) intest_ir.push_back(&e);
    if (ir && e.ir_value == ib::kIrBypass) bypass_ir.push_back(&e);
    if (e.kind == Event::kBoundaryDr && e.ir_value == ib::kIrExtest) extest_dr.push_back(&e);
    if (e.kind == Event::kBoundaryDr && e.ir_value == ib::kIrSample) sample_dr.push_back(&e);
    if (e.kind == Event::kDebugDr) debug_dr.push_back(&e);
  }
  IW_CHECK(chk_, sample_dr.size() == 1 && extest_ir.size() == 2 && extest_dr.size() == 2 &&
                     scan_n_ir.size() == 1 && intest_ir.size() == 1 &&
                     debug_dr.size() == debug_scans_.size() && !bypass_ir.empty(),
           "updates seen: %zu SAMPLE Update-DR, %zu EXTEST Update-IR, %zu EXTEST Update-DR, %zu "
           "SCAN_N and %zu INTEST Update-IR, %zu debug-chain Update-DR, %zu BYPASS Update-IR; "
           "expected 1, 2, 2, 1, 1, %zu and at least 1",
           sample_dr.size(), extest_ir.size(), extest_dr.size(), scan_n_ir.size(),
           intest_ir.size(), debug_dr.size(), bypass_ir.size(), debug_scans_.size());
  IW_CHECK(chk_, clamp_ir.size() == 1 && clamp_dr.size() == 1 && highz_ir.size() == 1 &&
                     highz_dr.size() == 1,
           "updates seen: %zu CLAMP Update-IR, %zu CLAMP Update-DR, %zu HIGHZ Update-IR, %zu "
           "HIGHZ Update-DR; expected 1 each",
           clamp_ir.size(), clamp_dr.size(), highz_ir.size(), highz_dr.size());
  const ib::Pins function = function_pins();
  auto expect = [&](const std::vector<const Event*>& list, size_t i, const ib::Pins& want,
                    const char* what) {
    if (i < list.size())
      IW_CHECK(chk_, list[i]->pins == want, "%s: pins %s, expected %s", what,
               list[i]->pins.str().c_str(), want.str().c_str());
  };
  uint64_t P0 = boundary_scans_[0].fields[0].second, P1 = boundary_scans_[1].fields[0].second,
           P2 = boundary_scans_[2].fields[0].second;
  for (const Event* e : extest_ir)
    std::printf("EXTEST Update-IR: pins %s\n", e->pins.str().c_str());
  for (const Event* e : extest_dr)
    std::printf("EXTEST Update-DR: pins %s\n", e->pins.str().c_str());
  expect(sample_dr, 0, function, "after the PRELOAD Update-DR");
  expect(extest_ir, 0, from_pattern(P0), "at the first EXTEST Update-IR");
  expect(extest_dr, 0, from_pattern(P1), "after the first EXTEST scan");
  expect(clamp_ir, 0, from_pattern(P1), "at CLAMP's Update-IR (update stage held)");
  expect(clamp_dr, 0, from_pattern(P1), "after CLAMP's one-bit Update-DR (update stage held)");
  expect(highz_ir, 0, highz_of(P1), "at HIGHZ's Update-IR (every enable off)");
  expect(highz_dr, 0, highz_of(P1), "after HIGHZ's one-bit Update-DR (every enable off)");
  for (const std::vector<const Event*>* list : {&highz_ir, &highz_dr})
    if (!list->empty())
      IW_CHECK(chk_, (*list)[0]->pins.pad_out_en == 0 && (*list)[0]->pins.pad_bidir_en == 0,
               "in HIGHZ: pad_out_en_o 0x%llX, pad_bidir_en_o 0x%llX, expected 0",
               (unsigned long long)(*list)[0]->pins.pad_out_en,
               (unsigned long long)(*list)[0]->pins.pad_bidir_en);
  expect(scan_n_ir, 0, function, "at SCAN_N's Update-IR (after HIGHZ)");
  expect(intest_ir, 0, function, "at INTEST's Update-IR");
  for (size_t i = 0; i < debug_dr.size(); ++i)
    expect(debug_dr, i, function, "after a debug-chain Update-DR");
  expect(extest_ir, 1, from_pattern(P1), "at the second EXTEST Update-IR (update stage held)");
  expect(extest_dr, 1, from_pattern(P2), "after the second EXTEST scan");
  if (!bypass_ir.empty())
    expect(bypass_ir, bypass_ir.size() - 1, function, "at BYPASS's Update-IR");
}

int Bench::run() {
  signal(SIGPIPE, SIG_IGN);
  power_up();
  bool have_script = read_script();

  int lsock = -1, port = 0;
  if (!iw::bitbang::listen_loopback(chk_, lsock, port)) return chk_.finish();
  std::string dir = args_.str("cfg_dir", "tests/cases/watch_bscan_openocd");
  launch_ = {args_.str("openocd", "openocd"), dir + "/imp_watch_bscan.cfg",
             dir + "/extest_debug.cfg", "IW_EXEC_FAILED"};
  double timeout_s = args_.real("timeout_s", 60.0);
  session_ = iw::bitbang::run_session(chk_, launch_, lsock, port, timeout_s, wd_,
                                      [this](char letter, std::string& reply) {
                                        return iw::bitbang::serve(*this, bb_, chk_, letter, reply);
                                      });

  iw::bitbang::print_output(session_);

  iw::bitbang::check_session(chk_, session_, bb_, timeout_s, wd_.expired(), "TCK edge");
  IW_CHECK(chk_, tdo_mismatch_ == 0, "%llu TDO or tdo_oe_o mismatches",
           (unsigned long long)tdo_mismatch_);
  IW_CHECK(chk_, pin_mismatch_ == 0, "%llu of %llu pin compares differ from the model",
           (unsigned long long)pin_mismatch_, (unsigned long long)pin_compares_);
  IW_CHECK(chk_, port_errors_ == 0, "%llu of %llu external-port compares differ from the "
           "specification", (unsigned long long)port_errors_, (unsigned long long)port_compares_);
  IW_CHECK(chk_, tck_half_min_ps_ >= kTckHalfMinPs, "TCK half period %llu ps, shorter than 10 ns",
           (unsigned long long)tck_half_min_ps_);
  IW_CHECK(chk_, !ctx_->gotFinish(), "the simulation stopped ($finish or a failed assertion)");
  IW_CHECK(chk_, ctx_->errorCount() == 0, "%d assertion failures in the bound checkers",
           int(ctx_->errorCount()));
  if (have_script) {
    check_output();
    check_events();
  }

  std::printf("MEASURE tck_half_min_ps=%llu tck_edges=%llu port_compares=%llu "
              "tdo_bits_not_modelled=%llu\n",
              (unsigned long long)tck_half_min_ps_, (unsigned long long)edges_,
              (unsigned long long)port_compares_, (unsigned long long)tdo_unmodelled_);
  iw::bitbang::print_counts(bb_);
  std::printf("MEASURE wall_s=%.2f\n", session_.wall_s);
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
