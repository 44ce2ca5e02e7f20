// OpenOCD as the probe: imp_watch serves OpenOCD's remote_bitbang protocol on a
// loopback port, OpenOCD runs the worked example of "JTAG Debugging Principles",
// section 2.6, and its IW_ lines are checked against the specification and the
// reference model; the TAP traffic and the halt outputs are checked at the pins.
#include <signal.h>
#include <verilated.h>

#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vimp_watch.h"
#include "iw_bitbang.h"
#include "iw_jtag_driver.h"
#include "iw_model.h"
#include "iw_sim.h"

namespace {

using namespace iw::reg;
namespace jt = iw::jtag;

// Rated figures of the specification.
constexpr uint64_t kClkPs = 2000;           // clk_i, 500 MHz
constexpr uint64_t kTckHalfMinPs = 10000;   // TCK at most 50 MHz
constexpr uint32_t kIdcode = 0x2A3B4C5Du;
constexpr int kLandingBudget = 4;           // a write reaches the register within 4 clocks
constexpr uint32_t kCtrlWorked = 0x3F;      // the worked example's write
constexpr uint32_t kCtrlReadback = 0x37;    // its read-back, SBZ at 0

using namespace iw::tap;

// The TAP as the specification defines it, followed from the pins this bench drives:
// state, IR, select register and what each scan shifted in. Independent of the RTL.
class TapTracker {
 public:
  struct Update {
    bool ir;
    uint32_t ir_value;  // IR in force (for DR scans)
    uint32_t select;    // select register in force (for DR scans)
    int count;          // rising edges in Shift-xR since the capture, saturating at 63
    uint64_t value;     // the last min(count, 64) bits shifted in, first bit at bit 0
  };

  void trst() {
    state_ = kReset;
    ir_ = jt::kIrIdcode;
    select_ = 0;
  }
  int state() const { return state_; }
  bool shifting() const { return state_ == kShiftDr || state_ == kShiftIr; }

  void rising(bool tms, bool tdi) {
    if (state_ == kCaptureDr || state_ == kCaptureIr) {
      bits_.clear();
      count_ = 0;
    }
    if (state_ == kShiftDr || state_ == kShiftIr) {
      bits_.push_back(tdi);
      if (count_ < jt::kCountMax) ++count_;
    }
    state_ = iw::tap::next(state_, tms);
  }

  // Falling TCK: Update-IR and Update-DR act, Test-Logic-Reset resets IR and select.
  // Returns true, with the update, on the falling edge in an Update state.
  bool falling(Update& update) {
    if (state_ == kReset) {
      ir_ = jt::kIrIdcode;
      select_ = 0;
      return false;
    }
    if (state_ != kUpdateIr && state_ != kUpdateDr) return false;
    update.ir = state_ == kUpdateIr;
    update.ir_value = ir_;
    update.select = select_;
    update.count = count_;
    update.value = 0;
    size_t n = bits_.size() < 64 ? bits_.size() : 64;
    for (size_t i = 0; i < n; ++i)
      if (bits_[bits_.size() - n + i]) update.value |= uint64_t{1} << i;
    if (update.ir) {
      ir_ = uint32_t(update.value & 0xF);
    } else if (ir_ == jt::kIrScanN && count_ == jt::kSelLen) {
      select_ = uint32_t(update.value & 0xF);
    }
    bits_.clear();  // a second Update without a new capture shifts nothing
    count_ = 0;
    return true;
  }

 private:
  int state_ = kReset;
  uint32_t ir_ = jt::kIrIdcode;
  uint32_t select_ = 0;
  int count_ = 0;
  std::vector<bool> bits_;
};

struct Pins {
  bool tck = false, tms = true, tdi = false, trst_n = false;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : ctx_(new VerilatedContext),
        args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("top_openocd"),
        wd_(chk_, args_.num("max_cycles", 3000000)),
        model_(iw::ModelConfig{}) {
    ctx_->commandArgs(argc, argv);
    dut_.reset(new Vimp_watch(ctx_.get()));
    next_clk_ps_ = rng_.range(1, kClkPs - 1);
    half_ps_ = args_.num("tck_half_ps", kTckHalfMinPs);
  }
  ~Bench() { dut_->final(); }

  int run();

  // ---- remote_bitbang target ------------------------------------------------------
  void jtag_write(bool tck, bool tms, bool tdi);
  void jtag_reset(bool trst, bool srst);
  bool read_tdo();

 private:
  // ---- Simulated time -------------------------------------------------------------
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
      if (clk_) on_clk_rise();
      next_clk_ps_ += kClkPs / 2;
    }
    if (now_ps_ < t) now_ps_ = t;
    chk_.set_time(now_ps_);
  }
  void drive_idle_inputs() {
    dut_->spi_sclk_i = 0;
    dut_->spi_cs_ni = 1;
    dut_->spi_mosi_i = 0;
    dut_->test_mode_i = 0;
    dut_->bus_valid_i = 0;
    dut_->bus_addr_i = 0;
    dut_->bus_data_i = 0;
    dut_->bus_ctrl_i = 0;
    dut_->bus_extern_i = 0;
    dut_->mbox_h2c_ready_i = 0;
    dut_->mbox_c2h_data_i = 0;
    dut_->mbox_c2h_valid_i = 0;
  }
  void apply_jtag_pins() {
    dut_->tck_i = pins_.tck;
    dut_->tms_i = pins_.tms;
    dut_->tdi_i = pins_.tdi;
    dut_->trst_ni = pins_.trst_n;
    eval();
  }
  void power_up();
  void on_clk_rise();

  void on_update(const TapTracker::Update& update);

  // ---- OpenOCD's output ---------------------------------------------------------------
  void check_output();
  void expected_from_model();

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vimp_watch> dut_;
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Watchdog wd_;
  iw::Model model_;

  uint64_t now_ps_ = 0, next_clk_ps_ = 0;
  bool clk_ = false;
  uint64_t cycles_ = 0;
  uint64_t half_ps_ = kTckHalfMinPs;
  Pins pins_;
  TapTracker tap_;
  uint64_t last_tck_change_ps_ = 0;
  uint64_t tck_half_min_ps_ = UINT64_MAX;

  // Protocol counts.
  iw::bitbang::Counts bb_;
  uint64_t srst_asserts_ = 0, oe_mismatch_ = 0;

  // What the pins showed of the worked example, in order.
  std::vector<std::string> sequence_;
  int debug_updates_ = 0;
  bool write_launched_ = false;
  uint64_t write_launch_cycle_ = 0;  // clk_i rising edges before the Update-DR fall
  int landing_ = -1;                 // edge count at which dbgack_o was first 1
  bool pins_before_ok_ = true, pins_after_ok_ = true, monitor_ok_ = true, miso_ok_ = true;
  bool reset_done_ = false;

  // Expected from the reference model.
  uint32_t exp_ctrl_ = 0, exp_status_ = 0, exp_cause_ = 0;
  iw::ModelOutputs exp_out_ = {};

  // OpenOCD.
  iw::bitbang::Launch launch_;
  iw::bitbang::Session session_;
};

void Bench::power_up() {
  drive_idle_inputs();
  dut_->ext_halt_i = 0;
  dut_->aux_rdata_i = 0;
  // Resets at 1 first, so that the falls of rst_ni and TRST_n are edges the RTL sees.
  pins_ = Pins{};
  pins_.trst_n = true;
  dut_->rst_ni = 1;
  dut_->clk_i = 0;
  apply_jtag_pins();
  dut_->rst_ni = 0;
  pins_.trst_n = false;
  apply_jtag_pins();
  tap_.trst();
  advance_to(now_ps_ + 2 * kClkPs + rng_.range(0, kClkPs - 1));
  // A reset that starts asserted is no edge to the simulator: the flops reset through
  // the TCK and SCLK reset paths get one TCK and one SCLK pulse while rst_ni and TRST_n
  // hold them (TMS high, CS_n high).
  dut_->tck_i = 1;
  dut_->spi_sclk_i = 1;
  eval();
  advance_to(now_ps_ + kTckHalfMinPs);
  dut_->tck_i = 0;
  dut_->spi_sclk_i = 0;
  eval();
  // Both resets held with clk_i running, released off the clock edges.
  advance_to(now_ps_ + 10 * kClkPs + rng_.range(0, kClkPs - 1));
  dut_->rst_ni = 1;
  eval();
  advance_to(now_ps_ + 4 * kClkPs + rng_.range(0, kClkPs - 1));
  pins_.trst_n = true;
  apply_jtag_pins();
  advance_to(now_ps_ + 10 * kClkPs);
  reset_done_ = true;
  last_tck_change_ps_ = now_ps_;
}

// Halt outputs against the reference model: all low before the worked example's write
// is launched, and as the model has them from the 4th clock after its Update-DR fall.
void Bench::on_clk_rise() {
  ++cycles_;
  wd_.tick();
  if (!reset_done_) return;
  bool dbgack = dut_->dbgack_o, intdis = dut_->intdis_o, brk = dut_->break_o,
       freeze = dut_->freeze_o, mon = dut_->monitor_irq_o;
  if (dut_->spi_miso_oe_o && miso_ok_) {
    miso_ok_ = false;
    chk_.fail("spi_miso_oe_o is 1 with CS_n high");
  }
  if (mon && monitor_ok_) {
    monitor_ok_ = false;
    chk_.fail("monitor_irq_o is 1; no monitor event can occur (bus idle, DISABLE set)");
  }
  if (!write_launched_) {
    if ((dbgack || intdis || brk || freeze) && pins_before_ok_) {
      pins_before_ok_ = false;
      chk_.fail("before the write: dbgack_o %d intdis_o %d break_o %d freeze_o %d, expected 0",
                dbgack, intdis, brk, freeze);
    }
    return;
  }
  uint64_t edge = cycles_ - write_launch_cycle_;
  if (landing_ < 0 && dbgack) landing_ = int(edge);
  if (edge >= uint64_t(kLandingBudget)) {
    bool match = dbgack == exp_out_.dbgack && intdis == exp_out_.intdis &&
                 brk == exp_out_.brk && freeze == exp_out_.freeze;
    if (!match && pins_after_ok_) {
      pins_after_ok_ = false;
      chk_.fail("clock %llu after the write: dbgack_o %d intdis_o %d break_o %d freeze_o %d, "
                "expected %d %d %d %d",
                (unsigned long long)edge, dbgack, intdis, brk, freeze, exp_out_.dbgack,
                exp_out_.intdis, exp_out_.brk, exp_out_.freeze);
    }
  }
}

// A write letter: the pins change one TCK half period (at least 10 ns, plus a random
// part of a clk_i period so TCK stays asynchronous to clk_i) after the previous change.
void Bench::jtag_write(bool tck, bool tms, bool tdi) {
  uint64_t t = last_tck_change_ps_ + half_ps_ + rng_.range(0, kClkPs - 1);
  if (t < now_ps_) t = now_ps_;
  advance_to(t);
  bool rise = tck && !pins_.tck, fall = !tck && pins_.tck;
  if (rise || fall) {
    uint64_t half = now_ps_ - last_tck_change_ps_;
    if (half < tck_half_min_ps_) tck_half_min_ps_ = half;
  }
  // TMS and TDI settle before a rising TCK and change after a falling one, so a letter
  // that changes both is never a race at the TAP.
  if (rise) {
    pins_.tms = tms;
    pins_.tdi = tdi;
    apply_jtag_pins();
    if (pins_.trst_n) tap_.rising(tms, tdi);
    pins_.tck = true;
    apply_jtag_pins();
  } else {
    pins_.tck = tck;
    apply_jtag_pins();
    pins_.tms = tms;
    pins_.tdi = tdi;
    apply_jtag_pins();
  }
  last_tck_change_ps_ = now_ps_;
  if (fall && pins_.trst_n) {
    TapTracker::Update update;
    if (tap_.falling(update)) on_update(update);
  }
}

void Bench::jtag_reset(bool trst, bool srst) {
  if (srst) {
    ++srst_asserts_;
    chk_.fail("OpenOCD asserted SRST; the configuration has no system reset");
  }
  advance_to(last_tck_change_ps_ + half_ps_ + rng_.range(0, kClkPs - 1));
  if (trst && pins_.trst_n) ++bb_.trst_asserts;
  pins_.trst_n = !trst;
  apply_jtag_pins();
  if (trst) tap_.trst();
  last_tck_change_ps_ = now_ps_;
}

// The worked example as the pins carried it: IR SCAN_N, select 2, IR INTEST, the
// 38-bit write frame, then the read frames.
void Bench::on_update(const TapTracker::Update& u) {
  char text[96];
  if (u.ir) {
    std::snprintf(text, sizeof text, "IR %d bits 0x%llX", u.count, (unsigned long long)u.value);
    // IDCODE and BYPASS loads (OpenOCD's chain examination among them) are not part
    // of the example; a load of SCAN_N or INTEST is, with its length.
    uint32_t opcode = uint32_t(u.value & 0xF);
    if (opcode != jt::kIrScanN && opcode != jt::kIrIntest) return;
    if (u.count != jt::kIrLen) sequence_.push_back(text);
    else sequence_.push_back(opcode == jt::kIrScanN ? "IR SCAN_N" : "IR INTEST");
    return;
  }
  if (u.ir_value == jt::kIrScanN) {
    std::snprintf(text, sizeof text, "SELECT %d bits 0x%llX", u.count,
                  (unsigned long long)u.value);
    sequence_.push_back(text);
    return;
  }
  if (u.ir_value != jt::kIrIntest || u.select != jt::kChainDebug) return;
  ++debug_updates_;
  uint64_t rec = u.value & ((uint64_t{1} << 38) - 1);
  std::snprintf(text, sizeof text, "DEBUG %d bits %d,%02X,0x%08X", u.count, int(rec >> 37),
                unsigned(rec >> 32) & 31, unsigned(rec & 0xFFFFFFFFu));
  sequence_.push_back(text);
  if (u.count == jt::kDebugLen && (rec >> 37) && !write_launched_) {
    write_launched_ = true;
    write_launch_cycle_ = cycles_;
  }
}

// The specification: tdo_oe_o is 1 in Shift-IR and Shift-DR (a falling-edge flop); OpenOCD
// samples with TCK low, after the falling edge.
bool Bench::read_tdo() {
  if (bool(dut_->tdo_oe_o) != tap_.shifting()) {
    if (++oe_mismatch_ <= 5)
      chk_.fail("TDO read in TAP state 0x%X with tdo_oe_o %d", tap_.state(), dut_->tdo_oe_o);
  }
  return dut_->tdo_o;
}

// The worked example on the reference model: the write, then the reads the script
// makes, each on its own edge with the bus and the mailbox chip idle.
void Bench::expected_from_model() {
  iw::BusPins bus{};
  iw::ChipPins chip{};
  iw::ErrorEvents none{};
  model_.reset();
  model_.step({true, true, kCtrl, kCtrlWorked}, bus, chip, none);
  for (int i = 0; i < 4; ++i) model_.step({false, false, 0, 0}, bus, chip, none);
  exp_out_ = model_.outputs();
  exp_ctrl_ = model_.step({true, false, kCtrl, 0}, bus, chip, none);
  exp_status_ = model_.step({true, false, kStatus, 0}, bus, chip, none);
  exp_cause_ = model_.peek(kCause);
  // The specification states the read-back figure itself.
  IW_CHECK(chk_, exp_ctrl_ == kCtrlReadback,
           "reference model reads control 0x%08X after 0x3F; the specification says 0x37",
           exp_ctrl_);
  std::printf("model: control 0x%08X status 0x%08X cause 0x%08X dbgack %d intdis %d break %d "
              "freeze %d\n",
              exp_ctrl_, exp_status_, exp_cause_, exp_out_.dbgack, exp_out_.intdis,
              exp_out_.brk, exp_out_.freeze);
}

// One IW_ line: its tag, then hexadecimal fields (OpenOCD prints drscan fields in hex).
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
  auto get = [&](const char* tag, size_t n) {
    bool ok = parse_fields(session_.output, tag, n, f, why);
    IW_CHECK(chk_, ok, "OpenOCD line %s: %s", tag, why.c_str());
    return ok;
  };
  // A debug-chain capture: drscan prints data[31:0], then address echo[4:0], then READY.
  auto capture = [&](const char* tag, uint32_t data, uint32_t addr, const char* what) {
    if (!get(tag, 3)) return;
    IW_CHECK(chk_, f[2] == 1, "%s: READY %llu, expected 1", what, (unsigned long long)f[2]);
    IW_CHECK(chk_, f[1] == addr, "%s: address echo 0x%02llX, expected 0x%02X", what,
             (unsigned long long)f[1], addr);
    IW_CHECK(chk_, f[0] == data, "%s: data 0x%08llX, expected 0x%08X", what,
             (unsigned long long)f[0], data);
  };

  if (get("IW_IDCODE", 1))
    IW_CHECK(chk_, f[0] == kIdcode, "IDCODE 0x%08llX, expected 0x%08X", (unsigned long long)f[0],
             kIdcode);
  if (get("IW_SELECT", 1))
    IW_CHECK(chk_, f[0] == jt::kSelCapture, "select capture 0x%llX, expected 0x%X",
             (unsigned long long)f[0], jt::kSelCapture);
  // Before any access: READY with address and data 0.
  capture("IW_WRITE_CTRL", 0, 0, "capture of the worked example's write");
  // After a write: READY, the write's address, data 0.
  capture("IW_READ_CTRL", 0, kCtrl, "capture of the read of control");
  // The read of control, carried by the next scan's capture.
  capture("IW_READ_STATUS", exp_ctrl_, kCtrl, "control read back");
  if (get("IW_READ_STATUS", 3))
    IW_CHECK(chk_, (f[0] & kCtrlSbz) == 0, "control read back 0x%08llX has SBZ (bit 3) set",
             (unsigned long long)f[0]);
  capture("IW_LAST", exp_status_, kStatus, "status read back");

  // OpenOCD's own account: no error, a clean exit.
  iw::bitbang::check_exit(chk_, session_, launch_);
}

int Bench::run() {
  signal(SIGPIPE, SIG_IGN);
  expected_from_model();
  power_up();

  int lsock = -1, port = 0;
  if (!iw::bitbang::listen_loopback(chk_, lsock, port)) return chk_.finish();

  std::string dir = args_.str("cfg_dir", "tests/cases/openocd");
  launch_ = {args_.str("openocd", "openocd"), dir + "/imp_watch.cfg", dir + "/worked_example.cfg",
             "IW_EXEC_FAILED"};
  double timeout_s = args_.real("timeout_s", 20.0);
  session_ = iw::bitbang::run_session(chk_, launch_, lsock, port, timeout_s, wd_,
                                      [this](char letter, std::string& reply) {
                                        return iw::bitbang::serve(*this, bb_, chk_, letter, reply);
                                      });

  // Let any landing complete before the final pin checks.
  advance_to(now_ps_ + 20 * kClkPs);

  iw::bitbang::print_output(session_);
  std::printf("TAP sequence:");
  for (const auto& s : sequence_) std::printf(" [%s]", s.c_str());
  std::printf("\n");

  iw::bitbang::check_session(chk_, session_, bb_, timeout_s, wd_.expired(), "cycle");
  IW_CHECK(chk_, oe_mismatch_ == 0, "%llu TDO reads with tdo_oe_o not as the TAP state",
           (unsigned long long)oe_mismatch_);
  IW_CHECK(chk_, tck_half_min_ps_ >= kTckHalfMinPs,
           "TCK half period %llu ps, shorter than 10 ns", (unsigned long long)tck_half_min_ps_);
  check_output();

  // The worked example at the pins, in this order.
  const std::vector<std::string> expected = {
      "IR SCAN_N", "SELECT 4 bits 0x2", "IR INTEST", "DEBUG 38 bits 1,00,0x0000003F",
      "DEBUG 38 bits 0,00,0x00000000", "DEBUG 38 bits 0,01,0x00000000",
      "DEBUG 38 bits 0,00,0x00000000"};
  IW_CHECK(chk_, sequence_ == expected,
           "the TAP traffic is not IR SCAN_N, select 2, IR INTEST, the frame 1, 00000, "
           "0x0000003F and the three reads (%zu steps seen)",
           sequence_.size());
  IW_CHECK(chk_, write_launched_, "the worked example's write never reached Update-DR");
  IW_CHECK(chk_, landing_ >= 1 && landing_ <= kLandingBudget,
           "dbgack_o rose %d clocks after the write's Update-DR fall, budget %d", landing_,
           kLandingBudget);
  chk_.count_check();  // pins before the write
  chk_.count_check();  // pins after the write
  chk_.count_check();  // monitor_irq_o
  chk_.count_check();  // spi_miso_oe_o
  IW_CHECK(chk_, bool(dut_->dbgack_o) == exp_out_.dbgack && bool(dut_->intdis_o) == exp_out_.intdis,
           "at the end: dbgack_o %d intdis_o %d, expected %d %d (DBGACK, INTDIS of 0x3F)",
           dut_->dbgack_o, dut_->intdis_o, exp_out_.dbgack, exp_out_.intdis);

  std::printf("MEASURE dbgack_landing=%d\n", landing_);
  std::printf("MEASURE tck_half_min_ps=%llu\n", (unsigned long long)tck_half_min_ps_);
  std::printf("MEASURE cycles=%llu\n", (unsigned long long)cycles_);
  iw::bitbang::print_counts(bb_);
  std::printf("MEASURE wall_s=%.2f\n", session_.wall_s);
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
