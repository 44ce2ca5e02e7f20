// Unit test of the boundary-scan cells against the cell rules of the specification
// ("Cells"): the shift stage captures, shifts or holds on rising TCK; the update stage
// loads the shift stage in Update-DR, the safe value in Test-Logic-Reset, or holds, on
// falling TCK; TRST_n sets the shift stage to 0 and the update stage to its safe value
// at once. The decodes are one-hot per TCK period and change just after a rising edge,
// as a TAP gives them; the parallel and scan inputs change at random while TCK is low.
#include <cstdio>
#include <memory>

#include "Vtb_bscan_cells.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

enum Decode { kNone, kCapture, kShift, kUpdate, kReset, kDecodes };
const char* decode_name(int d) {
  static const char* names[] = {"none", "Capture-DR", "Shift-DR", "Update-DR", "Test-Logic-Reset"};
  return names[d];
}

struct CellModel {
  bool safe = false, has_update = false;
  bool shift = false, update = false;
  void trst() {
    shift = false;
    update = has_update ? safe : false;
  }
  void rising(int decode, bool capture, bool scan) {
    if (decode == kCapture) shift = capture;
    else if (decode == kShift) shift = scan;
  }
  void falling(int decode) {
    if (!has_update) return;
    if (decode == kUpdate) update = shift;
    else if (decode == kReset) update = safe;
  }
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        chk_("bscan_cells"),
        wd_(chk_, args_.num("max_cycles", 10000000)),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    dut_.reset(new Vtb_bscan_cells(ctx_.get()));
    cells_[0].has_update = false;
    cells_[1].has_update = true;
    cells_[1].safe = false;
    cells_[2].has_update = true;
    cells_[2].safe = true;
  }
  ~Bench() { dut_->final(); }

  void eval() {
    ctx_->time(now_);
    chk_.set_time(now_);
    dut_->eval();
  }
  void apply_decode(int d) {
    decode_ = d;
    dut_->capture_dr_i = d == kCapture;
    dut_->shift_dr_i = d == kShift;
    dut_->update_dr_i = d == kUpdate;
    dut_->reset_i = d == kReset;
  }
  void compare(const char* where) {
    for (int c = 0; c < 3; ++c) {
      bool got = (dut_->scan_o >> c) & 1;
      IW_CHECK(chk_, got == cells_[c].shift, "%s (decode %s): cell %d shift stage %d, model %d",
               where, decode_name(decode_), c, got, cells_[c].shift);
    }
    for (int c = 1; c < 3; ++c) {
      bool got = (dut_->update_o >> (c - 1)) & 1;
      IW_CHECK(chk_, got == cells_[c].update,
               "%s (decode %s): update cell SAFE=%d update stage %d, model %d", where,
               decode_name(decode_), cells_[c].safe, got, cells_[c].update);
    }
  }
  void trst_pulse(const char* where) {
    dut_->trst_ni = 0;
    eval();
    for (auto& c : cells_) c.trst();
    compare(where);
    ++trsts_;
    now_ += 1000;
    dut_->trst_ni = 1;
    eval();
    compare("TRST_n released");
  }

  int run() {
    uint64_t cycles = args_.num("cycles", 200000);
    double trst_rate = args_.real("trst_rate", 0.005);
    // Power-up: random initial state, then TRST_n.
    dut_->tck_i = 0;
    dut_->trst_ni = 1;
    apply_decode(kNone);
    eval();
    trst_pulse("power-up TRST_n");
    uint64_t seen[kDecodes][2] = {};
    for (uint64_t i = 0; i < cycles && wd_.tick(); ++i) {
      // TCK low: new parallel and scan inputs.
      dut_->capture_i = uint32_t(rng_.bits(3));
      dut_->scan_i = uint32_t(rng_.bits(3));
      now_ += 5000;
      eval();
      compare("inputs changed, TCK low");
      if (rng_.chance(trst_rate)) trst_pulse("TRST_n with TCK low");
      // Rising edge: the decode of this period acts on the shift stage.
      now_ += 5000;
      dut_->tck_i = 1;
      for (int c = 0; c < 3; ++c)
        cells_[c].rising(decode_, (dut_->capture_i >> c) & 1, (dut_->scan_i >> c) & 1);
      eval();
      compare("rising TCK");
      // Just after it: the next state's decode.
      int d = int(rng_.range(0, kDecodes - 1));
      apply_decode(d);
      now_ += 1000;
      eval();
      compare("decode changed");
      if (rng_.chance(trst_rate)) trst_pulse("TRST_n with TCK high");
      // Falling edge: the decode acts on the update stage.
      now_ += 9000;
      dut_->tck_i = 0;
      for (auto& c : cells_) c.falling(decode_);
      eval();
      compare("falling TCK");
      seen[decode_][cells_[1].shift]++;
    }
    IW_CHECK(chk_, !ctx_->gotFinish(), "the simulation stopped ($finish or a failed assertion)");
    IW_CHECK(chk_, ctx_->errorCount() == 0, "%d assertion failures", int(ctx_->errorCount()));
    for (int d = 0; d < kDecodes; ++d)
      IW_CHECK(chk_, seen[d][0] && seen[d][1], "decode %s never met a shift stage of 0 and of 1",
               decode_name(d));
    std::printf("MEASURE cycles=%llu trst_pulses=%llu\n", (unsigned long long)cycles,
                (unsigned long long)trsts_);
    return chk_.finish();
  }

 private:
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker chk_;
  iw::Watchdog wd_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_bscan_cells> dut_;
  CellModel cells_[3];
  int decode_ = kNone;
  uint64_t now_ = 0, trsts_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
