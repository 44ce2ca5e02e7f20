// imp-watch with imp_bscan_chain on its external boundary-scan port, driven from the
// JTAG pins. With EXT_BSCAN = 1 (top_watch_bscan): the imp_bscan scenarios through
// imp-watch's TAP, the port's decodes and mode lines against the specification
// ("External boundary-scan port") on every TCK edge, and debug-chain writes read back
// between EXTEST scans (the update stage holds across them). With EXT_BSCAN = 0
// (top_watch_nobscan, built with IB_NO_EXT): the four opcodes measure as BYPASS (one
// bit capturing 0), the port's outputs stay 0 and the pins stay in function.
#include <cstdio>

#include "Vtb_watch_bscan.h"
#include "ib_bench.h"
#include "ib_model.h"
#include "ib_scenarios.h"
#include "iw_model.h"

namespace {

using Top = Vtb_watch_bscan;
using Bench = ib::Bench<Top>;
namespace tap = iw::tap;

#ifdef IB_NO_EXT
constexpr bool kExt = false;
const char* const kName = "top_watch_nobscan";
#else
constexpr bool kExt = true;
const char* const kName = "top_watch_bscan";
#endif

constexpr uint64_t kClkPs = 2000;  // clk_i, 500 MHz

ib::Config watch_config() {
  ib::Config c = ib::Config::standard();
  c.idcode = ib::kWatchIdcode;  // imp-watch's TAP answers IDCODE
  return c;
}

class Test {
 public:
  Test(int argc, char** argv)
      : b_(argc, argv, kName, watch_config(), kExt ? ib::kWatchExt : ib::kWatchNoExt),
        model_(iw::ModelConfig{}) {
    Top* d = b_.dut;
    clk_ = b_.sched.add_clock(kClkPs, b_.rng.range(1, kClkPs - 1));
    b_.on_other_edge = [this](const iw::Scheduler::Edge& e) {
      if (e.clock != clk_) return false;
      b_.dut->clk_i = e.rising;
      b_.dut->eval();
      return true;
    };
    b_.on_tck = [this](bool rising) { check_port(rising); };
    // The system side idle; system reset asserted with an edge the simulator sees.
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
    d->clk_i = 0;
    d->rst_ni = 1;
    d->eval();
    d->rst_ni = 0;
    d->eval();
    // With TRST_n and rst_ni low: clk_i runs, one TCK and one SCLK pulse reach the
    // flops reset through the TCK and SCLK reset paths, then rst_ni is released.
    b_.during_reset = [this]() {
      Top* dut = b_.dut;
      b_.run_ps(4 * kClkPs);
      dut->tck_i = 1;
      dut->spi_sclk_i = 1;
      dut->eval();
      b_.run_ps(10000);
      dut->tck_i = 0;
      dut->spi_sclk_i = 0;
      dut->eval();
      b_.run_ps(10 * kClkPs);
      dut->rst_ni = 1;
      dut->eval();
      b_.run_ps(6 * kClkPs);
    };
    b_.start();
    b_.run_ps(10 * kClkPs);
  }

  int run() {
    if (kExt) {
      ib::Scenarios<Top> sc(b_);
      sc.run();
      if (b_.args.num("debug", 1)) debug_between_extest(sc);
    } else {
      four_as_bypass();
      ib::Scenarios<Top> sc(b_);
      sc.run();  // +tests=opcodes,random for this build
    }
    IW_CHECK(b_.chk, port_errors_ == 0, "%llu external-port compares differ from the specification",
             (unsigned long long)port_errors_);
    std::printf("MEASURE port_compares=%llu debug_reads=%d tdo_bits_not_modelled=%llu\n",
                (unsigned long long)port_compares_, debug_reads_,
                (unsigned long long)b_.tdo_unmodelled);
    return b_.finish();
  }

 private:
  // The port against the specification's table, from the model's TAP state and IR.
  void check_port(bool rising) {
    Top* d = b_.dut;
    const ib::Tap& m = b_.model;
    bool sel = kExt && m.boundary_selected();
    int s = m.state();
    struct {
      const char* name;
      int got, want;
    } rows[] = {
        {"bscan_select_o", d->obs_bscan_select_o, sel},
        {"bscan_reset_o", d->obs_bscan_reset_o, kExt && s == tap::kReset},
        {"bscan_capture_dr_o", d->obs_bscan_capture_dr_o, sel && s == tap::kCaptureDr},
        {"bscan_shift_dr_o", d->obs_bscan_shift_dr_o, sel && s == tap::kShiftDr},
        {"bscan_update_dr_o", d->obs_bscan_update_dr_o, sel && s == tap::kUpdateDr},
        {"bscan_tdi_o", d->obs_bscan_tdi_o, kExt && d->tdi_i},
        {"bscan_extest_o", d->obs_bscan_extest_o, kExt && m.modes().extest},
        {"bscan_clamp_o", d->obs_bscan_clamp_o, kExt && m.modes().clamp},
        {"bscan_highz_o", d->obs_bscan_highz_o, kExt && m.modes().highz},
    };
    ++port_compares_;
    for (const auto& r : rows)
      if (r.got != r.want && ++port_errors_ <= 10)
        b_.chk.fail("%s TCK, TAP state %X, IR 0x%X: %s %d, expected %d", rising ? "rising" : "falling",
                    s, m.ir(), r.name, r.got, r.want);
    b_.chk.count_check();
  }

  // ---- Debug chain between EXTEST scans ----------------------------------------------
  static uint64_t record(bool write, uint32_t addr, uint32_t data) {
    return (uint64_t(write) << 37) | (uint64_t(addr & 31) << 32) | uint64_t(data);
  }
  // SCAN_N, select 2, INTEST.
  void select_debug_chain() {
    b_.ir(ib::kIrScanN);
    std::vector<bool> out = b_.dr(ib::lsb_bits(ib::kChainDebug, ib::kSelLen));
    IW_CHECK(b_.chk, ib::lsb_value(out, 0, 4) == ib::kSelCapture, "select register captured 0x%llX, "
             "expected 0x%X", (unsigned long long)ib::lsb_value(out, 0, 4), ib::kSelCapture);
    b_.ir(ib::kIrIntest);
    IW_CHECK(b_.chk, b_.model.debug_chain_selected(), "the model did not follow SCAN_N, select 2");
  }
  // A write of the watchpoint 0 address value register and its read-back; the value
  // expected comes from the imp-watch reference model.
  void debug_write_read(uint32_t data) {
    using namespace iw::reg;
    const uint32_t addr = wp(0, kAddrValue);
    iw::BusPins bus{};
    iw::ChipPins chip{};
    iw::ErrorEvents none{};
    model_.step({true, true, addr, data}, bus, chip, none);
    uint32_t want = model_.step({true, false, addr, 0}, bus, chip, none);
    b_.dr(ib::lsb_bits(record(true, addr, data), ib::kDebugLen));
    b_.dr(ib::lsb_bits(record(false, addr, 0), ib::kDebugLen));
    std::vector<bool> out = b_.dr(ib::lsb_bits(record(false, kIdent, 0), ib::kDebugLen));
    ++debug_reads_;
    bool ready = out.size() == size_t(ib::kDebugLen) && out[37];
    uint32_t echo = uint32_t(ib::lsb_value(out, 32, 5)), got = uint32_t(ib::lsb_value(out, 0, 32));
    IW_CHECK(b_.chk, ready && echo == addr && got == want,
             "debug chain read of 0x%02X: READY %d, address echo 0x%02X, data 0x%08X; expected "
             "READY 1, 0x%02X, 0x%08X",
             addr, int(ready), echo, got, addr, want);
  }
  void debug_between_extest(ib::Scenarios<Top>& sc) {
    model_.reset();
    b_.tms_reset();
    const int L = b_.cfg.length();
    for (int round = 0; round < 6; ++round) {
      std::vector<bool> P = sc.random_pattern(L), Q = sc.random_pattern(L);
      b_.randomize_inputs();
      b_.ir(ib::kIrSample);
      sc.boundary_scan(P, "PRELOAD through imp-watch");
      b_.ir(ib::kIrExtest);
      sc.expect_pins(sc.from_pattern(P, false), "EXTEST through imp-watch after PRELOAD");
      sc.boundary_scan(Q, "EXTEST through imp-watch");
      sc.expect_pins(sc.from_pattern(Q, false), "EXTEST scan through imp-watch");
      // The debug chain in between: the pins return to function while SCAN_N and
      // INTEST are in the IR; the update stage holds.
      select_debug_chain();
      sc.expect_function("debug chain selected: pins in function");
      debug_write_read(uint32_t(b_.rng.bits(32)));
      sc.expect_function("after debug-chain scans: pins in function");
      b_.ir(ib::kIrExtest);
      sc.expect_pins(sc.from_pattern(Q, false), "EXTEST again after the debug chain: update stage held");
      std::vector<bool> R = sc.random_pattern(L);
      sc.boundary_scan(R, "EXTEST after the debug chain");
      sc.expect_pins(sc.from_pattern(R, false), "EXTEST scan after the debug chain");
    }
    b_.tms_reset();
    sc.expect_function("Test-Logic-Reset after the debug-chain rounds");
  }

  // ---- EXT_BSCAN = 0 -----------------------------------------------------------------
  void four_as_bypass() {
    const uint32_t ops[4] = {ib::kIrExtest, ib::kIrSample, ib::kIrClamp, ib::kIrHighz};
    ib::Scenarios<Top> sc(b_);
    for (int round = 0; round < 3; ++round)
      for (uint32_t op : ops) {
        b_.randomize_inputs();
        b_.ir(op);
        sc.expect_function("EXT_BSCAN = 0: pins in function after Update-IR");
        std::vector<bool> out = b_.dr({true, true, false});
        IW_CHECK(b_.chk, out.size() == 3 && !out[0] && out[1] && out[2],
                 "EXT_BSCAN = 0, opcode 0x%X: shifted out %d%d%d, expected capture 0, then 1 1", op,
                 out.size() > 0 ? int(out[0]) : -1, out.size() > 1 ? int(out[1]) : -1,
                 out.size() > 2 ? int(out[2]) : -1);
        int len = b_.measure_length();
        IW_CHECK(b_.chk, len == 1, "EXT_BSCAN = 0, opcode 0x%X: register length %d, expected 1",
                 op, len);
        sc.expect_function("EXT_BSCAN = 0: pins in function after DR scans");
      }
  }

  Bench b_;
  iw::Model model_;
  int clk_ = -1;
  uint64_t port_compares_ = 0, port_errors_ = 0;
  int debug_reads_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Test test(argc, argv);
  return test.run();
}
