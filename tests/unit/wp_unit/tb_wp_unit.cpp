// iw_wp_unit against the reference model (iw::WpUnitModel), through the unit's ports:
// register write and readback through the select index (0 to 6), the combinational
// match and fire of random compare vectors (biased masks, addresses on both sides of
// the magnitude bounds, random RANGE and CHAIN inputs, halted), and on every edge the
// PASS count, its ZERO flop and the chain latch under random writes, halt starts and
// dependent fires. Select index 7 is not a watchpoint register (the specification gives
// the unit no value for it): it is neither written nor read here.
#include <memory>

#include "Viw_wp_unit.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "iw_unit_clock.h"
#include "verilated.h"

namespace {

namespace reg = iw::reg;
constexpr int kAddrW = 32;
constexpr int kDataW = 32;
constexpr uint64_t kClkPeriodPs = 2000;

uint32_t width_mask(int width) { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u); }

enum MaskKind { kMaskZero, kMaskOnes, kMaskSparse, kMaskDense, kMaskRandom, kMaskKinds };
const char* const kMaskNames[kMaskKinds] = {"zero", "ones", "sparse", "dense", "random"};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv), rng_(args_.num("seed", 1)), check_("wp_unit"), sched_(rng_), model_(kAddrW, kDataW) {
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
    iw::assert_power_on_reset(*dut_);
    model_.reset();
    check_reset_state("power-on reset");

    iw::UnitClockHooks hooks;
    hooks.idle = [this] { idle_inputs(); };
    hooks.rising = [this] { model_edge(); };
    // Reset in the middle of traffic: asynchronous, every register back to 0.
    hooks.mid_reset = [this] {
      model_.reset();
      check_reset_state("reset mid-traffic");
      ++cov_mid_reset_;
    };
    hooks.cycle = [this] { cycle(); };
    // rst_ni released on the 4th falling edge, away from the rising edge.
    iw::run_unit_clock(ctx_, *dut_, sched_, check_, dog, cycles, 4, reset_at, hooks);
    dut_->final();
    report_coverage();
    return check_.finish();
  }

 private:
  struct Edge {
    bool write = false;
    int index = 0;
    uint32_t wdata = 0;
    bool halted = false, halt_start = false, dep_fire = false;
  };

  void idle_inputs() {
    pending_ = Edge{};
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

  iw::WpSample sample() const {
    return iw::WpSample{(bool)dut_->bs_valid_s1_i, (uint32_t)dut_->bs_addr_s1_i, (uint32_t)dut_->bs_data_s1_i,
                        (uint32_t)dut_->bs_ctrl_s1_i, (bool)dut_->bs_extern_s1_i};
  }
  bool model_match() const {
    return model_.match(sample(), dut_->dr_disable_i, dut_->wp_range_i, dut_->wp_chain_i);
  }

  // The rising edge: the model takes the write, the match of the vector on the ports,
  // halted, the halt start and the dependent's fire.
  void model_edge() {
    bool m = pending_match_;
    bool fired = model_.fire(m, pending_.halted);
    bool chain_before = model_.chain();
    bool zero_before = model_.zero();
    model_.edge(pending_.write, pending_.index, pending_.wdata, m, pending_.halted, pending_.halt_start,
                pending_.dep_fire);
    // Cover points of the specification's plan seen at this edge.
    bool ctrl_write = pending_.write && pending_.index == reg::kCtrlValue;
    if (fired) ++cov_fire_mode_[model_mode_before_];
    if (m && !pending_.halted && !zero_before && !(pending_.write && pending_.index == reg::kPass)) ++cov_decrement_;
    if (m && !pending_.halted && pending_.write && pending_.index == reg::kPass) ++cov_pass_write_on_match_;
    if (m && pending_.halted) ++cov_match_halted_;
    if (fired && (ctrl_write || pending_.halt_start)) ++cov_chain_set_loses_;
    if (fired && pending_.dep_fire && !ctrl_write && !pending_.halt_start) ++cov_chain_set_beats_dep_;
    if (chain_before && !fired && pending_.dep_fire && !ctrl_write && !pending_.halt_start) ++cov_chain_dep_clear_;
    if (chain_before && pending_.halt_start) ++cov_chain_halt_clear_;
    if (chain_before && ctrl_write) ++cov_chain_ctrl_clear_;
  }

  void check_reset_state(const char* when) {
    // All registers 0 (so ENABLE = 0, PASS 0), no match, no fire, chain latch 0.
    for (int sel = 0; sel < reg::kWpRegs; ++sel) {
      dut_->dr_wp_sel_i = sel;
      dut_->bs_valid_s1_i = 1;
      dut_->wp_range_i = 1;
      dut_->wp_chain_i = 1;
      dut_->eval();
      IW_CHECK(check_, dut_->wp_rdata_o == 0, "%s: register %d reads 0x%08x, reset value 0", when, sel,
               dut_->wp_rdata_o);
      IW_CHECK(check_, dut_->wp_hit_s1_o == 0 && dut_->wp_fire_s1_o == 0, "%s: match or fire at reset", when);
      IW_CHECK(check_, dut_->wp_chain_o == 0 && dut_->wp_action_o == 0, "%s: chain %d action %d at reset", when,
               dut_->wp_chain_o, dut_->wp_action_o);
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
  // An address on either side of the masked bound, masked bits random.
  uint32_t near_bound(uint32_t value, uint32_t mask) {
    uint32_t base = value & ~mask;
    uint32_t a;
    switch (rng_.range(0, 6)) {
      case 0: a = base - 1u; break;
      case 1: case 2: a = base; break;
      case 3: a = base + 1u; break;
      case 4: a = base + uint32_t(rng_.range(2, 300)); break;
      case 5: a = base - uint32_t(rng_.range(2, 300)); break;
      default: a = uint32_t(rng_.bits(32)); break;
    }
    return (a & ~mask) | (uint32_t(rng_.bits(32)) & mask);
  }

  uint32_t reg_value(int index) const { return model_.read(index); }

  void check_readback(int sel, const char* when) {
    dut_->dr_wp_sel_i = sel;
    dut_->eval();
    uint32_t expect = model_.read(sel);
    IW_CHECK(check_, dut_->wp_rdata_o == expect, "%s: register %d reads 0x%08x, expected 0x%08x", when, sel,
             dut_->wp_rdata_o, expect);
  }

  // Drives one compare vector and checks match and fire against the model.
  void drive_vector() {
    uint32_t av = reg_value(reg::kAddrValue), am = reg_value(reg::kAddrMask);
    dut_->bs_valid_s1_i = rng_.chance(0.9);
    dut_->bs_addr_s1_i = model_.addr_mode() == reg::kModeEq && rng_.chance(0.5) ? near(av, am, kAddrW)
                                                                                 : near_bound(av, am);
    dut_->bs_data_s1_i = near(reg_value(reg::kDataValue), reg_value(reg::kDataMask), kDataW);
    uint32_t cv = reg_value(reg::kCtrlValue), cm = reg_value(reg::kCtrlMask);
    uint32_t cfield = near(cv & 0xFFu, cm & 0xFFu, 8);
    dut_->bs_ctrl_s1_i = cfield & 0x1Fu;
    dut_->bs_extern_s1_i = (cfield >> 5) & 1u;
    dut_->wp_chain_i = rng_.chance(0.8) ? (cfield >> 6) & 1u : rng_.bits(1);
    dut_->wp_range_i = rng_.chance(0.8) ? (cfield >> 7) & 1u : rng_.bits(1);
    dut_->dr_disable_i = rng_.chance(0.08);
    dut_->hc_halted_i = rng_.chance(0.15);
  }
  void check_vector() {
    drive_vector();
    dut_->eval();
    bool m = model_match();
    bool f = model_.fire(m, dut_->hc_halted_i);
    IW_CHECK(check_, dut_->wp_hit_s1_o == m && dut_->wp_fire_s1_o == f,
             "match %d fire %d, expected %d %d: mode %d valid %d disable %d halted %d A 0x%08x (v 0x%08x m 0x%08x) "
             "D 0x%08x (v 0x%08x m 0x%08x) {R,C,EXT,C} %d%d%d 0x%02x (v 0x%04x m 0x%02x) PASS %u ZERO %d",
             dut_->wp_hit_s1_o, dut_->wp_fire_s1_o, m, f, model_.addr_mode(), dut_->bs_valid_s1_i,
             dut_->dr_disable_i, dut_->hc_halted_i, dut_->bs_addr_s1_i, reg_value(0), reg_value(1),
             dut_->bs_data_s1_i, reg_value(2), reg_value(3), dut_->wp_range_i, dut_->wp_chain_i,
             dut_->bs_extern_s1_i, dut_->bs_ctrl_s1_i, reg_value(4), reg_value(5), model_.pass(), model_.zero());
    if (m) {
      ++cov_hits_;
      cov_hit_amask_[amask_kind_]++;
      cov_match_mode_[model_.addr_mode()]++;
      if (!(reg_value(reg::kCtrlMask) & reg::kWpcRange)) ++cov_match_range_compared_[dut_->wp_range_i];
      if (!(reg_value(reg::kCtrlMask) & reg::kWpcChain)) ++cov_match_chain_compared_[dut_->wp_chain_i];
    } else {
      ++cov_misses_;
      cov_miss_mode_[model_.addr_mode()]++;
    }
    if (m && !f) ++cov_match_no_fire_;
  }

  void cycle() {
    // Outputs as after the last edge: chain latch, ACTION, readback.
    IW_CHECK(check_, dut_->wp_chain_o == model_.chain(), "chain latch %d, expected %d", dut_->wp_chain_o,
             model_.chain());
    IW_CHECK(check_, dut_->wp_action_o == uint32_t(model_.action()), "wp_action_o %d, expected %d",
             dut_->wp_action_o, model_.action());
    if (last_written_ >= 0) check_readback(last_written_, "readback after write");
    check_readback(int(rng_.range(0, reg::kWpRegs - 1)), "readback");
    for (int i = 0; i < 4; ++i) check_vector();

    // The inputs for the next edge: a vector, a write, halted, halt start, dependent fire.
    drive_vector();
    Edge e;
    e.halted = dut_->hc_halted_i;
    e.halt_start = !e.halted && rng_.chance(0.05);
    e.dep_fire = rng_.chance(0.1);
    dut_->hc_halt_rise_i = e.halt_start;
    dut_->wp_dep_fire_i = e.dep_fire;
    dut_->dr_wp_wr_en_i = 0;
    last_written_ = -1;
    uint64_t pick = rng_.range(0, 99);
    int index = int(rng_.range(0, reg::kWpRegs - 1));
    uint32_t wdata = uint32_t(rng_.bits(32));
    MaskKind kind = kMaskRandom;
    switch (index) {
      case reg::kAddrValue: wdata = rng_.chance(0.5) ? uint32_t(dut_->bs_addr_s1_i) : wdata; break;
      case reg::kAddrMask: wdata = biased_mask(kAddrW, kind); break;
      case reg::kDataValue: wdata = rng_.chance(0.5) ? uint32_t(dut_->bs_data_s1_i) : wdata; break;
      case reg::kDataMask: wdata = biased_mask(kDataW, kind); break;
      case reg::kCtrlValue:
        // ENABLE mostly on; every other field and the ignored high bits random.
        wdata = (wdata & ~reg::kWpcEnable) | (rng_.chance(0.85) ? reg::kWpcEnable : 0u);
        break;
      case reg::kCtrlMask: wdata = biased_mask(8, kind) | (wdata & ~0xFFu); break;
      default:  // PASS: mostly small, bits 31:16 random
        wdata = (wdata & 0xFFFF0000u) | (rng_.chance(0.8) ? uint32_t(rng_.range(0, 4)) : (wdata & 0xFFFFu));
        break;
    }
    if (pick < 30) {
      dut_->dr_wp_wr_en_i = 1;
      dut_->dr_wp_sel_i = index;
      dut_->dr_wp_wdata_i = wdata;
      e.write = true;
      e.index = index;
      e.wdata = wdata;
      last_written_ = index;
      if (index == reg::kAddrMask) amask_kind_ = kind;
      if (index == reg::kPass) ++cov_pass_writes_;
    } else if (pick < 40) {
      // Write enable low with index and data moving: nothing may be written.
      dut_->dr_wp_sel_i = index;
      dut_->dr_wp_wdata_i = wdata;
    } else {
      dut_->dr_wp_sel_i = int(rng_.range(0, reg::kWpRegs - 1));
    }
    dut_->eval();
    pending_ = e;
    pending_match_ = model_match();
    model_mode_before_ = model_.addr_mode();
    // Outputs before the edge: the match and fire of the vector now on the ports.
    IW_CHECK(check_, dut_->wp_hit_s1_o == pending_match_ &&
                         dut_->wp_fire_s1_o == model_.fire(pending_match_, e.halted),
             "before the edge: match %d fire %d, expected %d %d", dut_->wp_hit_s1_o, dut_->wp_fire_s1_o,
             pending_match_, model_.fire(pending_match_, e.halted));
    check_readback(dut_->dr_wp_sel_i, "readback before the edge");
  }

  void cover(bool reached, const char* what) { IW_CHECK(check_, reached, "cover point not reached: %s", what); }

  void report_coverage() {
    std::printf("MEASURE hits=%llu misses=%llu\n", (unsigned long long)cov_hits_, (unsigned long long)cov_misses_);
    static const char* const kModes[4] = {"eq", "ge", "lt", "ne"};
    for (int m = 0; m < 4; ++m)
      std::printf("INFO wp_unit mode %s: %llu matches, %llu misses, %llu fires\n", kModes[m],
                  (unsigned long long)cov_match_mode_[m], (unsigned long long)cov_miss_mode_[m],
                  (unsigned long long)cov_fire_mode_[m]);
    std::printf("INFO wp_unit PASS: %llu writes, %llu decrements, %llu writes on a counted match, %llu matches "
                "while halted; chain: %llu sets losing to a clear, %llu sets beating a dependent fire, %llu "
                "dependent clears, %llu halt-start clears, %llu control-write clears\n",
                (unsigned long long)cov_pass_writes_, (unsigned long long)cov_decrement_,
                (unsigned long long)cov_pass_write_on_match_, (unsigned long long)cov_match_halted_,
                (unsigned long long)cov_chain_set_loses_, (unsigned long long)cov_chain_set_beats_dep_,
                (unsigned long long)cov_chain_dep_clear_, (unsigned long long)cov_chain_halt_clear_,
                (unsigned long long)cov_chain_ctrl_clear_);
    cover(cov_hits_ > 100, "hits");
    for (int k = 0; k < kMaskKinds; ++k) {
      char what[64];
      std::snprintf(what, sizeof what, "hit with address mask %s", kMaskNames[k]);
      cover(cov_hit_amask_[k] > 0, what);
    }
    for (int m = 0; m < 4; ++m) {
      char what[64];
      std::snprintf(what, sizeof what, "match, miss and fire in address mode %s", kModes[m]);
      cover(cov_match_mode_[m] > 0 && cov_miss_mode_[m] > 0 && cov_fire_mode_[m] > 0, what);
    }
    cover(cov_match_range_compared_[0] && cov_match_range_compared_[1], "matches with RANGE compared, input 0 and 1");
    cover(cov_match_chain_compared_[0] && cov_match_chain_compared_[1], "matches with CHAIN compared, input 0 and 1");
    cover(cov_match_no_fire_ > 0, "a match that does not fire (PASS or halted)");
    cover(cov_decrement_ > 0 && cov_pass_write_on_match_ > 0 && cov_match_halted_ > 0, "PASS events");
    cover(cov_chain_set_loses_ > 0 && cov_chain_set_beats_dep_ > 0 && cov_chain_dep_clear_ > 0 &&
              cov_chain_halt_clear_ > 0 && cov_chain_ctrl_clear_ > 0,
          "chain latch priorities");
    cover(cov_mid_reset_ > 0, "reset mid-traffic");
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker check_;
  iw::Scheduler sched_;
  iw::WpUnitModel model_;
  VerilatedContext ctx_;
  std::unique_ptr<Viw_wp_unit> dut_;
  int clk_ = 0;
  Edge pending_;
  bool pending_match_ = false;
  int model_mode_before_ = 0;
  int last_written_ = -1;
  MaskKind amask_kind_ = kMaskZero;
  uint64_t cov_hits_ = 0, cov_misses_ = 0, cov_hit_amask_[kMaskKinds] = {};
  uint64_t cov_match_mode_[4] = {}, cov_miss_mode_[4] = {}, cov_fire_mode_[4] = {};
  uint64_t cov_match_range_compared_[2] = {}, cov_match_chain_compared_[2] = {}, cov_match_no_fire_ = 0;
  uint64_t cov_pass_writes_ = 0, cov_decrement_ = 0, cov_pass_write_on_match_ = 0, cov_match_halted_ = 0;
  uint64_t cov_chain_set_loses_ = 0, cov_chain_set_beats_dep_ = 0, cov_chain_dep_clear_ = 0;
  uint64_t cov_chain_halt_clear_ = 0, cov_chain_ctrl_clear_ = 0, cov_mid_reset_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
