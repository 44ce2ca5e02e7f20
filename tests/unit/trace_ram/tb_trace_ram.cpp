// The one-port RAM wrapper it_ram_1p against a C++ model of a one-port RAM (no write
// mask; a write stores on the edge it is presented, a read returns the word after that
// edge). The bench drives the inputs from its own flops, right after each edge, and
// samples the read data into its own flop on the next edge, as the arbiter and the
// window do. Random operations over a small address pool and the whole range.
#include <cstdio>
#include <memory>
#include <vector>

#include "Vit_ram_1p.h"
#include "it_ram_model.h"
#include "it_vl.h"
#include "iw_sim.h"
#include "verilated.h"

using itv::get;
using itv::put;

int main(int argc, char** argv) {
  iw::Args args(argc, argv);
  iw::Rng rng(args.num("seed", 1));
  iw::Checker chk("trace_ram");
  iw::Watchdog wd(chk, args.num("max_cycles", 10000000));
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto top = std::make_unique<Vit_ram_1p>(ctx.get());
  const uint32_t depth = IT_RAM_DEPTH;
  const int width = IT_RAM_WIDTH;
  it::RamModel model(depth, width);
  const int n = model.pieces();
  const uint64_t cycles = args.num("cycles", 200000);

  // A small pool of addresses (for write-then-read on the same word) plus the ends.
  std::vector<uint32_t> pool;
  for (int i = 0; i < 6; ++i) pool.push_back(uint32_t(rng.range(0, depth - 1)));
  pool.push_back(0);
  pool.push_back(depth - 1);

  it::RamModel::Port in;
  in.wdata.assign(size_t(n), 0);
  bool pending_read = false, pending_known = false;
  std::vector<uint32_t> pending_word;
  uint64_t reads_checked = 0, writes = 0, idle_reads = 0, back_to_back = 0;
  bool last_was_write = false;
  uint32_t last_write_addr = 0;

  top->clk_i = 0;
  top->ce_i = 0;
  top->we_i = 0;
  top->addr_i = 0;
  top->eval();
  for (uint64_t cyc = 0; cyc < cycles && wd.tick(); ++cyc) {
    // The bench's input flops: new values right after the previous edge.
    double p_ce = args.real("p_ce", 0.8);
    in.ce = rng.chance(p_ce);
    in.we = rng.chance(0.5);
    in.addr = rng.chance(0.7) ? pool[rng.range(0, pool.size() - 1)]
                              : uint32_t(rng.range(0, depth - 1));
    if (last_was_write && rng.chance(0.3)) in.addr = last_write_addr;
    for (int i = 0; i < n; ++i) in.wdata[size_t(i)] = uint32_t(rng.bits(32)) & model.piece_mask(i);
    top->ce_i = in.ce;
    top->we_i = in.we;
    top->addr_i = in.addr;
    put(top->wdata_i, in.wdata);
    top->eval();
    // The bench's output flop samples rdata_o on this edge: the read of the last edge.
    if (pending_read) {
      std::vector<uint32_t> got = get(top->rdata_o, n);
      for (int i = 0; i < n; ++i) got[size_t(i)] &= model.piece_mask(i);
      if (pending_known) {
        IW_CHECK(chk, got == pending_word, "cycle %llu: read data differs from the model in bits %d..",
                 (unsigned long long)cyc, [&] {
                   for (int i = 0; i < n; ++i)
                     if (got[size_t(i)] != pending_word[size_t(i)]) return 32 * i;
                   return 0;
                 }());
        ++reads_checked;
      } else {
        ++idle_reads;  // a word never written: its content is undefined
      }
    }
    std::vector<uint32_t> word;
    bool known = false;
    bool read = model.edge(in, word, known);
    if (read && last_was_write && in.addr == last_write_addr) ++back_to_back;
    last_was_write = in.ce && in.we;
    if (last_was_write) {
      last_write_addr = in.addr;
      ++writes;
    }
    pending_read = read;
    pending_known = known;
    pending_word = word;
    ctx->timeInc(1000);
    top->clk_i = 1;
    top->eval();
    ctx->timeInc(1000);
    top->clk_i = 0;
    top->eval();
  }
  IW_CHECK(chk, reads_checked > 0 && writes > 0, "no read of a written word was checked");
  IW_CHECK(chk, back_to_back > 0, "no read of the word written on the edge before");
  std::printf("MEASURE writes=%llu reads_checked=%llu reads_of_unwritten=%llu read_after_write=%llu\n",
              (unsigned long long)writes, (unsigned long long)reads_checked,
              (unsigned long long)idle_reads, (unsigned long long)back_to_back);
  top->final();
  return chk.finish();
}
