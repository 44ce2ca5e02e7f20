// it_ram_arb alone ("Readout", "Units", "Clocks and resets"): the grant is the fetch
// request on a clock with no capture write; on each edge the RAM input flops take the
// write, else the granted read, else nothing; enable and write enable are reset, the
// address and data flops matter only with them. Random writes, requests and resets.
#include <cstdio>
#include <memory>
#include <vector>

#include "Vit_ram_arb.h"
#include "it_vl.h"
#include "iw_sim.h"
#include "verilated.h"

int main(int argc, char** argv) {
  iw::Args args(argc, argv);
  iw::Rng rng(args.num("seed", 1));
  iw::Checker chk("trace_ram_arb");
  iw::Watchdog wd(chk, args.num("max_cycles", 5000000));
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  auto top = std::make_unique<Vit_ram_arb>(ctx.get());
  constexpr int kAw = IT_AW, kEntryW = IT_ENTRY_W, kPieces = (kEntryW + 31) / 32;
  const uint64_t cycles = args.num("cycles", 200000);
  const double p_wr = args.real("p_wr", 0.5), p_req = args.real("p_req", 0.5);
  uint64_t writes = 0, reads = 0, collisions = 0, resets = 0;
  bool in_reset = true;

  top->clk_i = 0;
  top->rst_ni = 0;
  top->eval();
  for (uint64_t cyc = 0; cyc < cycles && wd.tick(); ++cyc) {
    if (!in_reset && rng.chance(0.001)) {
      in_reset = true;
      ++resets;
    } else if (in_reset && rng.chance(0.3)) {
      in_reset = false;
    }
    bool wr = rng.chance(p_wr), req = rng.chance(p_req);
    uint32_t wr_addr = uint32_t(rng.bits(kAw)), rd_addr = uint32_t(rng.bits(kAw));
    std::vector<uint32_t> wdata(kPieces);
    for (int i = 0; i < kPieces; ++i) wdata[size_t(i)] = uint32_t(rng.bits(32));
    itv::set_field(wdata, kEntryW, 32 * kPieces - kEntryW, 0);
    top->rst_ni = !in_reset;
    top->cp_wr_i = wr;
    top->cp_wr_addr_i = wr_addr;
    itv::put(top->cp_wr_data_i, wdata);
    top->ro_rd_req_i = req;
    top->ro_rd_addr_i = rd_addr;
    top->eval();
    bool grant = req && !wr;
    IW_CHECK(chk, top->ar_rd_grant_o == grant, "cycle %llu: grant %d with request %d, write %d",
             (unsigned long long)cyc, top->ar_rd_grant_o, req, wr);
    collisions += req && wr;
    ctx->timeInc(1000);
    top->clk_i = 1;
    top->eval();
    if (in_reset) {
      IW_CHECK(chk, !top->ar_ce_q_o && !top->ar_we_q_o, "cycle %llu: RAM enable in reset",
               (unsigned long long)cyc);
    } else {
      IW_CHECK(chk, top->ar_ce_q_o == (wr || grant) && top->ar_we_q_o == wr,
               "cycle %llu: enable %d write %d, expected %d %d", (unsigned long long)cyc,
               top->ar_ce_q_o, top->ar_we_q_o, wr || grant, wr);
      if (wr || grant)
        IW_CHECK(chk, top->ar_addr_q_o == (wr ? wr_addr : rd_addr),
                 "cycle %llu: address 0x%X, expected 0x%X (%s)", (unsigned long long)cyc,
                 top->ar_addr_q_o, wr ? wr_addr : rd_addr, wr ? "write" : "read");
      if (wr) {
        std::vector<uint32_t> got = itv::get(top->ar_wdata_q_o, kPieces);
        IW_CHECK(chk, got == wdata, "cycle %llu: write data differs", (unsigned long long)cyc);
      }
      writes += wr;
      reads += grant;
    }
    ctx->timeInc(1000);
    top->clk_i = 0;
    top->eval();
    if (ctx->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      break;
    }
  }
  std::printf("MEASURE writes=%llu reads=%llu requests_held_off=%llu resets=%llu\n",
              (unsigned long long)writes, (unsigned long long)reads,
              (unsigned long long)collisions, (unsigned long long)resets);
  IW_CHECK(chk, writes && reads && collisions, "writes, reads or held-off requests missing");
  top->final();
  return chk.finish();
}
