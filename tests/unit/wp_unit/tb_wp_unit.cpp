// iw_wp_unit against the reference model: register write and readback through the
// select index, and the combinational hit of random compare vectors (biased masks,
// values near the registers) against the watchpoint rule.
#include <memory>

#include "Viw_wp_unit.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

constexpr int kAddrW = 32;
constexpr int kDataW = 32;
constexpr uint64_t kClkPeriodPs = 2000;

uint32_t width_mask(int width) { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u); }

enum MaskKind { kMaskZero, kMaskOnes, kMaskSparse, kMaskDense, kMaskRandom, kMaskKinds };
const char* const kMaskNames[kMaskKinds] = {"zero", "ones", "sparse", "dense", "random"};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        check_("wp_unit"),
        sched_(rng_),
        model_(iw::ModelConfig{1, kAddrW, kDataW}) {
    ctx_.commandArgs(argc, argv);
    ctx_.randSeed(int(args_.num("seed", 1)));
    dut_ = std::make_unique<Viw_wp_unit>(&ctx_);
    clk_ = sched_.add_clock(kClkPeriodPs, rng_.range(1, kClkPeriodPs));
  }

  int run() {
    const uint64_t cycles = args_.num("cycles", 20000);
    iw::Watchdog dog(check_, cycles * 3 + 100);
    const uint64_t reset_at = rng_.range(cycles / 4, cycles * 3 / 4);

    idle_inputs();
    // Power-on: rst_ni is asserted as a falling edge, as a reset driver does.
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    dut_->rst_ni = 0;
    dut_->eval();
    model_.reset();
    check_reset_state("power-on reset");

    uint64_t falls = 0;
    iw::Scheduler::Edge edge;
    while (sched_.next(edge) && dog.tick()) {
      ctx_.time(sched_.now());
      check_.set_time(sched_.now());
      if (edge.rising) {
        dut_->clk_i = 1;
        dut_->eval();
        if (dut_->rst_ni) model_.step(pending_, iw::BusPins{}, iw::ChipPins{}, iw::ErrorEvents{});
        continue;
      }
      dut_->clk_i = 0;
      dut_->eval();
      ++falls;
      if (falls == 4) {
        dut_->rst_ni = 1;  // released away from the rising edge
        dut_->eval();
      }
      if (falls == reset_at) {
        // Reset in the middle of traffic: asynchronous, every register back to 0.
        dut_->rst_ni = 0;
        dut_->eval();
        model_.reset();
        check_reset_state("reset mid-traffic");
        ++cov_mid_reset_;
      }
      if (falls == reset_at + 3) {
        dut_->rst_ni = 1;
        dut_->eval();
      }
      if (!dut_->rst_ni) {
        idle_inputs();
        dut_->eval();
        continue;
      }
      cycle();
      if (falls >= cycles) break;
    }
    dut_->final();
    report_coverage();
    return check_.finish();
  }

 private:
  void idle_inputs() {
    pending_ = iw::HostAccess{false, false, 0, 0};
    dut_->dr_wp_wr_en_i = 0;
    dut_->dr_wp_sel_i = 0;
    dut_->dr_wp_wdata_i = 0;
    dut_->dr_disable_i = 0;
    dut_->bs_valid_s1_i = 0;
    dut_->bs_addr_s1_i = 0;
    dut_->bs_data_s1_i = 0;
    dut_->bs_ctrl_s1_i = 0;
    dut_->bs_extern_s1_i = 0;
    dut_->hc_halted_i = 0;
    dut_->hc_halt_rise_i = 0;
    dut_->wp_range_i = 0;
    dut_->wp_chain_i = 0;
    dut_->wp_dep_fire_i = 0;
  }

  void check_reset_state(const char* when) {
    // All registers 0 (so ENABLE = 0) and no hit, whatever the compare inputs.
    for (int sel = 0; sel < 8; ++sel) {
      dut_->dr_wp_sel_i = sel;
      dut_->bs_valid_s1_i = 1;
      dut_->bs_addr_s1_i = 0;
      dut_->bs_data_s1_i = 0;
      dut_->bs_ctrl_s1_i = 0;
      dut_->bs_extern_s1_i = 0;
      dut_->eval();
      IW_CHECK(check_, dut_->wp_rdata_o == 0, "%s: register %d reads 0x%08x, reset value 0", when, sel,
               dut_->wp_rdata_o);
      IW_CHECK(check_, dut_->wp_hit_s1_o == 0, "%s: hit with every register at reset", when);
    }
    idle_inputs();
    dut_->eval();
  }

  uint32_t biased_mask(int width, MaskKind& kind) {
    kind = MaskKind(rng_.range(0, kMaskKinds - 1));
    uint32_t all = width_mask(width);
    uint32_t some = 0;
    for (uint64_t k = rng_.range(1, 3); k > 0; --k) some |= 1u << rng_.range(0, width - 1);
    switch (kind) {
      case kMaskZero: return 0;
      case kMaskOnes: return all;
      case kMaskSparse: return some;
      case kMaskDense: return all & ~some;
      default: return uint32_t(rng_.bits(32)) & all;
    }
  }

  // A sampled field near `value`: equal, one bit off, off only in masked bits, or random.
  uint32_t near(uint32_t value, uint32_t mask, int width) {
    uint32_t all = width_mask(width);
    uint64_t pick = rng_.range(0, 99);
    if (pick < 45) return value & all;
    if (pick < 70) return (value ^ (1u << rng_.range(0, width - 1))) & all;
    if (pick < 88) return (value ^ (uint32_t(rng_.bits(32)) & mask)) & all;
    return uint32_t(rng_.bits(32)) & all;
  }

  uint32_t reg(int index) const { return model_.peek(iw::reg::wp(0, index)); }

  void check_readback(int sel, const char* when) {
    dut_->dr_wp_sel_i = sel;
    dut_->eval();
    uint32_t expect = model_.peek(iw::reg::wp(0, sel));
    IW_CHECK(check_, dut_->wp_rdata_o == expect, "%s: register %d reads 0x%08x, expected 0x%08x", when, sel,
             dut_->wp_rdata_o, expect);
  }

  void check_vector() {
    bool valid = rng_.chance(0.9);
    bool disable = rng_.chance(0.1);
    uint32_t addr = near(reg(iw::reg::kAddrValue), reg(iw::reg::kAddrMask), kAddrW);
    uint32_t data = near(reg(iw::reg::kDataValue), reg(iw::reg::kDataMask), kDataW);
    uint32_t cfield = near(reg(iw::reg::kCtrlValue) & 0x3Fu, reg(iw::reg::kCtrlMask) & 0x3Fu, 6);
    dut_->bs_valid_s1_i = valid;
    dut_->bs_addr_s1_i = addr;
    dut_->bs_data_s1_i = data;
    dut_->bs_ctrl_s1_i = cfield & 0x1Fu;
    dut_->bs_extern_s1_i = (cfield >> 5) & 1u;
    dut_->dr_disable_i = disable;
    dut_->eval();

    // The watchpoint rule, field by field, from the registers as the model holds them.
    uint32_t cv = reg(iw::reg::kCtrlValue);
    bool enable = (cv & iw::reg::kWpcEnable) != 0;
    bool a_ok = iw::Model::wp_rule(reg(iw::reg::kAddrValue), reg(iw::reg::kAddrMask), addr, kAddrW);
    bool d_ok = iw::Model::wp_rule(reg(iw::reg::kDataValue), reg(iw::reg::kDataMask), data, kDataW);
    bool c_ok = iw::Model::wp_rule(cv & 0x3Fu, reg(iw::reg::kCtrlMask) & 0x3Fu, cfield, 6);
    bool fields = a_ok && d_ok && c_ok;
    bool expect = enable && !disable && valid && fields;
    bool got = dut_->wp_hit_s1_o;
    IW_CHECK(check_, got == expect,
             "hit %d, expected %d: enable %d disable %d valid %d A 0x%08x (v 0x%08x m 0x%08x) "
             "D 0x%08x (v 0x%08x m 0x%08x) {EXT,C} 0x%02x (v 0x%03x m 0x%02x)",
             got, expect, enable, disable, valid, addr, reg(0), reg(1), data, reg(2), reg(3), cfield, cv,
             reg(5));
    if (expect) {
      ++cov_hits_;
      cov_hit_amask_[amask_kind_]++;
      cov_hit_dmask_[dmask_kind_]++;
      if (((cfield >> 5) & 1u) && !(reg(5) & iw::reg::kWpcExtern)) ++cov_hit_extern_;
    } else {
      ++cov_misses_;
      if (fields && valid && enable && disable) ++cov_disable_blocks_;
      if (fields && valid && !enable && !disable) ++cov_enable0_blocks_;
      if (fields && !valid && enable && !disable) ++cov_valid0_blocks_;
      if (enable && !disable && valid && a_ok && d_ok && !c_ok) ++cov_ctrl_miss_;
    }
    if (fields && (range_chain_written_ & 1)) ++cov_rc_value_;
    if (fields && (range_chain_written_ & 2)) ++cov_rc_mask_;
  }

  void cycle() {
    // Readback of a random register (indices 6 and 7 included), and of the one written
    // at the last edge.
    if (last_written_ >= 0) check_readback(last_written_, "readback after write");
    check_readback(int(rng_.range(0, 7)), "readback");
    for (int i = 0; i < 4; ++i) check_vector();

    // The access for the next edge.
    dut_->dr_wp_wr_en_i = 0;
    pending_ = iw::HostAccess{false, false, 0, 0};
    last_written_ = -1;
    uint64_t pick = rng_.range(0, 99);
    int index = int(rng_.range(0, 7));
    uint32_t wdata = uint32_t(rng_.bits(32));
    MaskKind kind = kMaskRandom;
    switch (index) {
      case iw::reg::kAddrValue:
        wdata = rng_.chance(0.5) ? uint32_t(dut_->bs_addr_s1_i) : wdata;
        break;
      case iw::reg::kAddrMask:
        wdata = biased_mask(kAddrW, kind) | (rng_.chance(0.2) ? ~width_mask(kAddrW) : 0u);
        break;
      case iw::reg::kDataValue:
        wdata = rng_.chance(0.5) ? uint32_t(dut_->bs_data_s1_i) : wdata;
        break;
      case iw::reg::kDataMask:
        wdata = biased_mask(kDataW, kind) | (rng_.chance(0.2) ? ~width_mask(kDataW) : 0u);
        break;
      case iw::reg::kCtrlValue:
        // ENABLE mostly on; RANGE, CHAIN and the unused high bits random.
        wdata = (wdata & ~iw::reg::kWpcEnable) | (rng_.chance(0.85) ? iw::reg::kWpcEnable : 0u);
        break;
      case iw::reg::kCtrlMask:
        wdata = biased_mask(6, kind) | (wdata & ~0x3Fu);
        break;
      default:
        break;  // reserved index 6 or 7: random data, must read 0 afterwards
    }
    if (pick < 30) {
      dut_->dr_wp_wr_en_i = 1;
      dut_->dr_wp_sel_i = index;
      dut_->dr_wp_wdata_i = wdata;
      pending_ = iw::HostAccess{true, true, iw::reg::wp(0, index), wdata};
      last_written_ = index;
      if (index == iw::reg::kAddrMask) amask_kind_ = kind;
      if (index == iw::reg::kDataMask) dmask_kind_ = kind;
      if (index == iw::reg::kCtrlValue) {
        range_chain_written_ = (range_chain_written_ & ~1) |
                               ((wdata & (iw::reg::kWpcRange | iw::reg::kWpcChain)) ? 1 : 0);
        if (wdata & (iw::reg::kWpcRange | iw::reg::kWpcChain)) ++cov_rc_writes_;
      }
      if (index == iw::reg::kCtrlMask) {
        range_chain_written_ = (range_chain_written_ & ~2) |
                               ((wdata & (iw::reg::kWpcRange | iw::reg::kWpcChain)) ? 2 : 0);
        if (wdata & (iw::reg::kWpcRange | iw::reg::kWpcChain)) ++cov_rc_writes_;
      }
      if (index >= 6) ++cov_reserved_writes_;
    } else if (pick < 40) {
      // Write enable low with index and data moving: nothing may be written.
      dut_->dr_wp_sel_i = index;
      dut_->dr_wp_wdata_i = wdata;
    } else {
      dut_->dr_wp_sel_i = int(rng_.range(0, 7));
    }
    dut_->eval();
    // Read data before the edge: the register as it stands.
    check_readback(dut_->dr_wp_sel_i, "readback before the edge");
  }

  void cover(bool reached, const char* what) {
    IW_CHECK(check_, reached, "cover point not reached: %s", what);
  }

  void report_coverage() {
    std::printf("MEASURE hits=%llu misses=%llu\n", (unsigned long long)cov_hits_,
                (unsigned long long)cov_misses_);
    cover(cov_hits_ > 100, "hits");
    for (int k = 0; k < kMaskKinds; ++k) {
      char what[64];
      std::snprintf(what, sizeof what, "hit with address mask %s", kMaskNames[k]);
      cover(cov_hit_amask_[k] > 0, what);
      std::snprintf(what, sizeof what, "hit with data mask %s", kMaskNames[k]);
      cover(cov_hit_dmask_[k] > 0, what);
    }
    cover(cov_disable_blocks_ > 0, "DISABLE=1 blocks a matching cycle");
    cover(cov_enable0_blocks_ > 0, "ENABLE=0 blocks a matching cycle");
    cover(cov_valid0_blocks_ > 0, "valid=0 blocks a matching cycle");
    cover(cov_hit_extern_ > 0, "hit on EXTERN pin 1 compared");
    cover(cov_ctrl_miss_ > 0, "miss on the control field alone");
    cover(cov_rc_writes_ > 0, "RANGE/CHAIN written 1");
    cover(cov_rc_value_ > 0, "match with RANGE/CHAIN written 1 in the control value");
    cover(cov_rc_mask_ > 0, "match with RANGE/CHAIN written 1 in the control mask");
    cover(cov_reserved_writes_ > 0, "write to index 6 or 7");
    cover(cov_mid_reset_ > 0, "reset mid-traffic");
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker check_;
  iw::Scheduler sched_;
  iw::Model model_;
  VerilatedContext ctx_;
  std::unique_ptr<Viw_wp_unit> dut_;
  int clk_ = 0;
  iw::HostAccess pending_{false, false, 0, 0};
  int last_written_ = -1;
  MaskKind amask_kind_ = kMaskZero, dmask_kind_ = kMaskZero;
  int range_chain_written_ = 0;
  uint64_t cov_hits_ = 0, cov_misses_ = 0, cov_hit_amask_[kMaskKinds] = {}, cov_hit_dmask_[kMaskKinds] = {};
  uint64_t cov_disable_blocks_ = 0, cov_enable0_blocks_ = 0, cov_valid0_blocks_ = 0, cov_hit_extern_ = 0;
  uint64_t cov_ctrl_miss_ = 0, cov_rc_writes_ = 0, cov_rc_value_ = 0, cov_rc_mask_ = 0;
  uint64_t cov_reserved_writes_ = 0, cov_mid_reset_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
