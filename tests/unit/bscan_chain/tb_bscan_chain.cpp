// Unit test of imp_bscan_chain through its own ports: every cell kind (input, output,
// output-enable control, bidirectional data and control) in function, EXTEST, CLAMP
// and HIGHZ against the boundary-register model written from the specification
// ("Cells", "Pin muxes"). The decodes come from a TAP state walk on random TMS,
// qualified by a random instruction (EXTEST, SAMPLE/PRELOAD, CLAMP, HIGHZ or another),
// with the mode lines loaded on the falling edge in Update-IR as the TAP's flops are.
// +free_modes draws the selection and the mode line independently (the chain decides
// nothing from the instruction, so every combination has a defined result).
// Pins are compared after every edge and input change, bscan_tdo_o after every edge.
#include <cstdio>
#include <memory>

#include "Vimp_bscan_chain.h"
#include "ib_model.h"
#include "iw_sim.h"
#include "iw_tap.h"
#include "verilated.h"

namespace {

using ib::Config;
namespace tap = iw::tap;

#ifdef IB_CONFIG_ALT
const Config kConfig = Config::alternate();
const char* const kName = "bscan_chain_alt";
#else
const Config kConfig = Config::standard();
const char* const kName = "bscan_chain";
#endif

uint64_t mask_of(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_(kName),
        wd_(chk_, args_.num("max_cycles", 10000000)),
        ctx_(new VerilatedContext),
        cfg_(kConfig),
        chain_(kConfig) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    dut_.reset(new Vimp_bscan_chain(ctx_.get()));
    free_modes_ = args_.num("free_modes", 0) != 0;
  }
  ~Bench() { dut_->final(); }

  int run();

 private:
  void eval() {
    ctx_->time(now_);
    chk_.set_time(now_);
    dut_->eval();
  }
  ib::Inputs effective() const {
    ib::Inputs e = in_;
    e.pad_bidir_in = ib::pad_feedback(chain_.pins(modes_, in_), board_, cfg_.num_bidir);
    return e;
  }
  void drive() {
    ib::Inputs e = effective();
    dut_->pad_in_i = e.pad_in;
    dut_->core_out_i = e.core_out;
    dut_->core_out_en_i = e.core_out_en;
    dut_->core_bidir_out_i = e.core_bidir_out;
    dut_->core_bidir_en_i = e.core_bidir_en;
    dut_->pad_bidir_in_i = e.pad_bidir_in;
    bool tlr = state_ == tap::kReset;
    dut_->bscan_reset_i = tlr;
    dut_->bscan_capture_dr_i = selected_ && state_ == tap::kCaptureDr;
    dut_->bscan_shift_dr_i = selected_ && state_ == tap::kShiftDr;
    dut_->bscan_update_dr_i = selected_ && state_ == tap::kUpdateDr;
    dut_->bscan_extest_i = modes_.extest;
    dut_->bscan_clamp_i = modes_.clamp;
    dut_->bscan_highz_i = modes_.highz;
    eval();
  }
  void compare(const char* where) {
    ib::Pins want = chain_.pins(modes_, effective()), got;
    got.core_in = uint64_t(dut_->core_in_o);
    got.pad_out = uint64_t(dut_->pad_out_o);
    got.pad_out_en = uint64_t(dut_->pad_out_en_o);
    got.core_bidir_in = uint64_t(dut_->core_bidir_in_o);
    got.pad_bidir_out = uint64_t(dut_->pad_bidir_out_o);
    got.pad_bidir_en = uint64_t(dut_->pad_bidir_en_o);
    IW_CHECK(chk_, got == want, "%s (state %X, sel %d, extest %d clamp %d highz %d): pins %s, model %s",
             where, state_, selected_, modes_.extest, modes_.clamp, modes_.highz,
             got.str().c_str(), want.str().c_str());
    IW_CHECK(chk_, bool(dut_->bscan_tdo_o) == chain_.tdo(), "%s (state %X): bscan_tdo_o %d, model %d",
             where, state_, dut_->bscan_tdo_o, chain_.tdo());
  }
  void new_instruction() {
    int pick = int(rng_.range(0, 4));
    const uint32_t ops[5] = {ib::kIrExtest, ib::kIrSample, ib::kIrClamp, ib::kIrHighz, ib::kIrBypass};
    next_modes_ = ib::Tap::decode(ops[pick]);
    next_selected_ = ops[pick] == ib::kIrExtest || ops[pick] == ib::kIrSample;
    if (free_modes_) {
      next_selected_ = rng_.chance(0.6);
      int m = int(rng_.range(0, 3));
      next_modes_ = ib::Modes{};
      next_modes_.extest = m == 1;
      next_modes_.clamp = m == 2;
      next_modes_.highz = m == 3;
    }
  }
  void trst() {
    dut_->trst_ni = 0;
    state_ = tap::kReset;
    modes_ = ib::Modes{};
    selected_ = false;
    chain_.trst();
    drive();
    compare("TRST_n asserted");
    ++trsts_;
    now_ += 2000;
    dut_->trst_ni = 1;
    drive();
    compare("TRST_n released");
  }
  void random_inputs() {
    in_.pad_in = rng_.bits(64) & mask_of(cfg_.num_in);
    in_.core_out = rng_.bits(64) & mask_of(cfg_.num_out);
    in_.core_out_en = rng_.bits(64) & mask_of(cfg_.num_out_en);
    in_.core_bidir_out = rng_.bits(64) & mask_of(cfg_.num_bidir);
    in_.core_bidir_en = rng_.bits(64) & mask_of(cfg_.num_bidir);
    board_ = rng_.bits(64) & mask_of(cfg_.num_bidir);
  }

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Watchdog wd_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vimp_bscan_chain> dut_;
  Config cfg_;
  ib::Chain chain_;
  ib::Inputs in_;
  uint64_t board_ = 0;
  int state_ = tap::kReset;
  bool selected_ = false, next_selected_ = false, free_modes_ = false;
  ib::Modes modes_, next_modes_;
  uint64_t now_ = 0, trsts_ = 0;
};

int Bench::run() {
  uint64_t cycles = args_.num("cycles", 200000);
  double trst_rate = args_.real("trst_rate", 0.001);
  double tms_bias = args_.real("tms_bias", 0.3);
  random_inputs();
  dut_->tck_i = 0;
  dut_->trst_ni = 1;
  drive();
  trst();
  // Coverage of the plan's kinds and modes: periods in each mode with an update-stage
  // load, and the update count of each Update-DR.
  uint64_t mode_updates[4] = {}, captures = 0, updates = 0, tlr_loads = 0;
  int shifts = 0;
  for (uint64_t i = 0; i < cycles && wd_.tick(); ++i) {
    // TCK low: random inputs now and then.
    now_ += 4000;
    if (rng_.chance(0.3)) random_inputs();
    drive();
    compare("inputs, TCK low");
    if (rng_.chance(trst_rate)) trst();
    // Rising edge: the decodes of the current state act; the state moves.
    now_ += 6000;
    bool tms = rng_.chance(tms_bias);
    // A long Shift-DR now and then, so that whole-register scans happen.
    if (state_ == tap::kShiftDr && shifts < cfg_.length() && rng_.chance(0.9)) tms = false;
    bool tdi = rng_.chance(0.5);
    dut_->bscan_tdi_i = tdi;
    drive();
    ib::Inputs e = effective();
    if (selected_ && state_ == tap::kCaptureDr) {
      chain_.capture(e);
      ++captures;
      shifts = 0;
    } else if (selected_ && state_ == tap::kShiftDr) {
      chain_.shift(tdi);
      ++shifts;
    }
    dut_->tck_i = 1;
    eval();
    state_ = tap::next(state_, tms);
    compare("rising TCK");
    // Just after the rising edge the decodes of the new state (Moore).
    now_ += 1000;
    drive();
    compare("decodes of the new state");
    // Falling edge: update stage and mode flops.
    now_ += 9000;
    dut_->tck_i = 0;
    if (state_ == tap::kUpdateIr) {
      new_instruction();
      modes_ = next_modes_;
      selected_ = next_selected_;
    } else if (state_ == tap::kUpdateDr && selected_) {
      chain_.update();
      ++updates;
      int m = modes_.extest ? 1 : modes_.clamp ? 2 : modes_.highz ? 3 : 0;
      ++mode_updates[m];
    } else if (state_ == tap::kReset) {
      modes_ = ib::Modes{};
      selected_ = false;
      chain_.load_safe();
      ++tlr_loads;
    }
    eval();
    drive();
    compare("falling TCK");
  }
  IW_CHECK(chk_, !ctx_->gotFinish(), "the simulation stopped ($finish or a failed assertion)");
  IW_CHECK(chk_, ctx_->errorCount() == 0, "%d assertion failures in the bound checkers",
           int(ctx_->errorCount()));
  IW_CHECK(chk_, captures > 0 && updates > 0 && tlr_loads > 0,
           "no capture, update or Test-Logic-Reset load happened");
  std::printf("MEASURE cycles=%llu captures=%llu updates=%llu tlr_loads=%llu trst=%llu\n",
              (unsigned long long)cycles, (unsigned long long)captures,
              (unsigned long long)updates, (unsigned long long)tlr_loads,
              (unsigned long long)trsts_);
  std::printf("MEASURE updates_in function=%llu extest=%llu clamp=%llu highz=%llu\n",
              (unsigned long long)mode_updates[0], (unsigned long long)mode_updates[1],
              (unsigned long long)mode_updates[2], (unsigned long long)mode_updates[3]);
  return chk_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
