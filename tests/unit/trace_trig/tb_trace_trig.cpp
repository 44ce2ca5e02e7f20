// it_trig and it_bus_sample alone against the model's sample stage ("Trigger", "Bus
// sample and capture pipeline", "Units"): random trigger sources (BREAK levels, WP
// pulses, PIN changed between edges), random TRIG_SEL, random bus slots and resets; the
// rising edge of each source at the slot in the sample stage, the enabled trigger, and
// the sampled slot, compared before every edge.
#include <cstdio>
#include <memory>

#include "Vtb_trace_trig.h"
#include "it_model.h"
#include "iw_sim.h"
#include "verilated.h"

int main(int argc, char** argv) {
  iw::Args args(argc, argv);
  iw::Rng rng(args.num("seed", 1));
  iw::Checker chk("trace_trig");
  iw::Watchdog wd(chk, args.num("max_cycles", 5000000));
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  auto top = std::make_unique<Vtb_trace_trig>(ctx.get());
  it::Model model(it::Config{});
  const uint64_t cycles = args.num("cycles", 200000);
  const double rate = args.real("rate", 0.2);
  const double rst_rate = args.real("rst_rate", 0.001);
  it::Inputs in;
  uint64_t rises[5] = {}, triggers = 0, resets = 0;
  bool in_reset = true;
  int release_edges = 0;

  top->clk_i = 0;
  top->rst_ni = 0;
  top->eval();
  for (uint64_t cyc = 0; cyc < cycles && wd.tick(); ++cyc) {
    // Inputs for the next edge; rst_ni changes between edges.
    if (!in_reset && rng.chance(rst_rate)) {
      in_reset = true;
      ++resets;
    } else if (in_reset && rng.chance(0.3)) {
      in_reset = false;
      release_edges = 0;
    }
    if (rng.chance(rate)) in.trig_break = !in.trig_break;
    in.trig_wp = rng.chance(rate) ? uint32_t(rng.bits(3)) : 0;
    if (rng.chance(rate)) in.trig_pin = !in.trig_pin;
    in.bus_valid = rng.chance(0.6);
    in.addr = uint32_t(rng.bits(32));
    in.data = uint32_t(rng.bits(32));
    in.ctrl = uint32_t(rng.bits(5));
    uint32_t sel = rng.chance(0.1) ? 0x1Fu : uint32_t(rng.bits(5));
    top->rst_ni = !in_reset;
    top->trig_break_i = in.trig_break;
    top->trig_wp_i = in.trig_wp;
    top->trig_pin_i = in.trig_pin;
    top->rg_trig_sel_i = sel;
    top->bus_valid_i = in.bus_valid;
    top->bus_addr_i = in.addr;
    top->bus_data_i = in.data;
    top->bus_ctrl_i = in.ctrl;
    top->eval();
    if (in_reset) model.reset();
    // The units' reset is rst_ni itself here: every edge with rst_ni high is functional.
    if (!in_reset && release_edges > 0) {
      uint32_t want = model.source_edges();
      bool want_trigger = (want & sel) != 0;
      IW_CHECK(chk, top->tg_rise_o == want && top->tg_trigger_o == want_trigger,
               "cycle %llu: rises 0x%02X trigger %d, model 0x%02X %d (select 0x%02X)",
               (unsigned long long)cyc, top->tg_rise_o, top->tg_trigger_o, want, want_trigger, sel);
      IW_CHECK(chk, top->bs_valid_s1_o == model.sample_valid(),
               "cycle %llu: sampled valid %d, model %d", (unsigned long long)cyc,
               top->bs_valid_s1_o, model.sample_valid());
      for (int i = 0; i < 5; ++i) rises[i] += (want >> i) & 1u;
      triggers += want_trigger;
    }
    uint32_t want_addr = in.addr, want_data = in.data, want_ctrl = in.ctrl;
    bool sampled = !in_reset && in.bus_valid;
    ctx->timeInc(1000);
    top->clk_i = 1;
    top->eval();
    if (!in_reset) {
      model.step(in);
      ++release_edges;
    }
    // A valid slot's A, D and C are in the sample stage after its edge.
    if (sampled)
      IW_CHECK(chk, top->bs_addr_s1_o == want_addr && top->bs_data_s1_o == want_data &&
                        top->bs_ctrl_s1_o == want_ctrl,
               "cycle %llu: sampled A/D/C %08X %08X %02X, driven %08X %08X %02X",
               (unsigned long long)cyc, top->bs_addr_s1_o, top->bs_data_s1_o, top->bs_ctrl_s1_o,
               want_addr, want_data, want_ctrl);
    ctx->timeInc(1000);
    top->clk_i = 0;
    top->eval();
    if (ctx->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      break;
    }
  }
  std::printf("MEASURE rises break=%llu wp0=%llu wp1=%llu wp2=%llu pin=%llu triggers=%llu "
              "resets=%llu\n",
              (unsigned long long)rises[0], (unsigned long long)rises[1],
              (unsigned long long)rises[2], (unsigned long long)rises[3],
              (unsigned long long)rises[4], (unsigned long long)triggers,
              (unsigned long long)resets);
  IW_CHECK(chk, rises[0] && rises[1] && rises[2] && rises[3] && rises[4] && triggers,
           "not every source rose");
  top->final();
  return chk.finish();
}
