// it_readout alone against the model's readout ("Readout", "Units"): a random segment
// table with touch flags and segment count in place of the capture, random capture
// writes on the RAM port, the RAM input flops and RAM emulated (grant = request and no
// write; the RAM reads on the edge after the grant), pointer writes and RD_DATA reads.
// Compared every clock: READY, END, HELD, W, the word read, the pointer, each grant.
#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "Vit_readout.h"
#include "it_model.h"
#include "it_vl.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

constexpr int kSegMax = IT_SEG_MAX, kTsW = IT_TS_W, kAw = IT_AW;
constexpr int kDepth = 1 << kAw, kEntryW = 70 + kTsW;
constexpr int kEntryPieces = (kEntryW + 31) / 32, kTablePieces = (kSegMax * 16 + 31) / 32;

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

// RAM layout ("RAM"): {A, D, C, delta, gap}, gap at bit 0.
std::vector<uint32_t> pack(const it::Entry& e) {
  std::vector<uint32_t> w(size_t(kEntryPieces), 0);
  itv::set_field(w, 0, 1, e.gap);
  itv::set_field(w, 1, kTsW, e.delta);
  itv::set_field(w, 1 + kTsW, 5, e.ctrl);
  itv::set_field(w, 6 + kTsW, 32, e.data);
  itv::set_field(w, 38 + kTsW, 32, e.addr);
  return w;
}

}  // namespace

int main(int argc, char** argv) {
  iw::Args args(argc, argv);
  iw::Rng rng(args.num("seed", 1));
  iw::Checker chk("trace_readout");
  iw::Watchdog wd(chk, args.num("max_cycles", 5000000));
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  auto top = std::make_unique<Vit_readout>(ctx.get());
  it::Model model(it::Config{kDepth, kSegMax, kTsW});
  const uint64_t cycles = args.num("cycles", 200000);
  const double p_table = args.real("p_table", 0.01);
  const double p_write = args.real("p_write", 0.5);
  const int seg_log2_max = log2_of(kSegMax);

  // The RAM's content: random entries, fixed for the run.
  std::vector<std::vector<uint32_t>> mem(kDepth);
  for (int a = 0; a < kDepth; ++a) {
    it::Entry e{uint32_t(rng.bits(32)), uint32_t(rng.bits(32)), uint32_t(rng.bits(5)),
                uint32_t(rng.bits(kTsW)), rng.chance(0.5), 0};
    model.ram(uint32_t(a)) = e;
    mem[size_t(a)] = pack(e);
  }

  it::SegInfo table[16] = {};
  bool touch[16] = {};
  int seg_log2 = 0;
  // Emulated RAM input flops and RAM output.
  bool arb_rd = false;
  uint32_t arb_addr = 0;
  std::vector<uint32_t> ram_out(size_t(kEntryPieces), 0);
  uint64_t grants = 0, table_changes = 0, pops = 0, ready_reads = 0, write_run = 0;
  bool write_burst = false;

  auto drive_table = [&] {
    std::vector<uint32_t> off(size_t(kTablePieces), 0), pre(off), post(off);
    uint32_t closed = 0, touched = 0;
    for (int s = 0; s < kSegMax; ++s) {
      if (table[s].closed) closed |= 1u << s;
      if (touch[s]) touched |= 1u << s;
      itv::set_field(off, 16 * s, 16, table[s].trig_off);
      itv::set_field(pre, 16 * s, 16, table[s].pre_valid);
      itv::set_field(post, 16 * s, 16, table[s].post_done);
    }
    top->cp_tb_closed_i = closed;
    top->cp_tb_touch_i = touched;
    itv::put(top->cp_tb_trig_off_i, off);
    itv::put(top->cp_tb_pre_valid_i, pre);
    itv::put(top->cp_tb_post_done_i, post);
    top->cp_wk_seg_log2_i = uint32_t(seg_log2);
  };
  // What the capture step would leave: a segment closed with a record inside the
  // geometry, a segment opened (cleared), or an ARM with a new segment count.
  auto change_table = [&] {
    for (bool& t : touch) t = false;
    if (!rng.chance(p_table)) return;
    ++table_changes;
    int segs = 1 << seg_log2;
    uint32_t len = uint32_t(kDepth >> seg_log2);
    if (rng.chance(0.05)) {
      seg_log2 = int(rng.range(0, uint64_t(seg_log2_max)));
      for (int s = 0; s < kSegMax; ++s) {
        touch[s] = table[s].closed;
        table[s] = it::SegInfo{};
      }
      return;
    }
    int s = int(rng.range(0, uint64_t(segs - 1)));
    it::SegInfo before = table[s];
    if (table[s].closed && rng.chance(0.5)) {
      table[s] = it::SegInfo{};
    } else {
      it::SegInfo n;
      n.closed = true;
      n.triggered = rng.chance(0.8);
      n.pre_valid = uint32_t(rng.range(0, rng.chance(0.5) ? 6 : len));
      n.post_done = uint32_t(rng.range(0, std::min<uint32_t>(len - n.pre_valid, 8 + uint32_t(rng.bits(1)) * len)));
      n.trig_off = uint32_t(rng.range(0, len - 1));
      table[s] = n;
    }
    touch[s] = before.closed != table[s].closed || before.trig_off != table[s].trig_off ||
               before.pre_valid != table[s].pre_valid || before.post_done != table[s].post_done ||
               before.triggered != table[s].triggered;
  };

  top->clk_i = 0;
  top->rst_ni = 0;
  top->rg_ptr_wr_i = 0;
  top->rg_pop_i = 0;
  top->ar_rd_grant_i = 0;
  drive_table();
  top->eval();
  for (int i = 0; i < 3; ++i) {
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
  }
  top->rst_ni = 1;
  top->eval();
  model.reset();

  for (uint64_t cyc = 0; cyc < cycles && wd.tick(); ++cyc) {
    // Register accesses as the register file passes them on: pointer writes, and RD_DATA
    // reads that mostly follow the host's protocol.
    it::Inputs acc;
    uint64_t r = rng.range(0, 99);
    if (r < 4) {
      int seg = rng.chance(0.9) ? int(rng.range(0, kSegMax - 1)) : int(rng.range(0, 15));
      uint32_t index = rng.chance(0.8) ? uint32_t(rng.range(0, 6)) : uint32_t(rng.bits(16));
      acc = it::Inputs{};
      acc.reg_valid = acc.reg_write = true;
      acc.reg_addr = it::reg::kRdPtr;
      acc.reg_wdata = it::reg::rd_ptr(seg, index);
    } else if (r < 4 + uint64_t(args.num("read_pct", 40))) {
      acc.reg_valid = true;
      acc.reg_write = false;
      acc.reg_addr = it::reg::kRdData;
    }
    if (!write_burst && rng.chance(0.01)) {
      write_burst = true;
      write_run = rng.range(20, 300);
    }
    bool write_now = write_burst ? true : rng.chance(p_write);
    if (write_burst && --write_run == 0) write_burst = false;

    top->rg_ptr_wr_i = acc.reg_valid && acc.reg_write;
    top->rg_ptr_seg_i = (acc.reg_wdata >> it::reg::kRdPtrSegLsb) & 15u;
    top->rg_ptr_index_i = acc.reg_wdata & 0xFFFFu;
    top->rg_pop_i = acc.reg_valid && !acc.reg_write;
    top->ar_rd_grant_i = 0;
    itv::put(top->ram_rdata_i, ram_out);
    top->eval();
    bool grant = top->ro_rd_req_o && !write_now;
    top->ar_rd_grant_i = grant;
    top->eval();

    // Before the edge: the window's outputs against the model after the last edge.
    uint32_t want_word = model.read_value(true, false, it::reg::kRdData);
    IW_CHECK(chk, top->ro_word_o == want_word, "cycle %llu: RD_DATA word 0x%08X, model 0x%08X",
             (unsigned long long)cyc, top->ro_word_o, want_word);
    IW_CHECK(chk, top->ro_ready_o == model.ready() && top->ro_end_o == model.end(),
             "cycle %llu: READY %d END %d, model %d %d", (unsigned long long)cyc, top->ro_ready_o,
             top->ro_end_o, model.ready(), model.end());
    IW_CHECK(chk, top->ro_held_o == model.held() && top->ro_word_idx_o == uint32_t(model.word()),
             "cycle %llu: HELD %d W %d, model %d %d", (unsigned long long)cyc, top->ro_held_o,
             top->ro_word_idx_o, model.held(), model.word());
    IW_CHECK(chk, top->ro_ptr_seg_o == uint32_t(model.ptr_seg()) &&
                      top->ro_ptr_index_o == model.ptr_index(),
             "cycle %llu: pointer %u:%u, model %d:%u", (unsigned long long)cyc, top->ro_ptr_seg_o,
             top->ro_ptr_index_o, model.ptr_seg(), model.ptr_index());
    if (acc.reg_valid && !acc.reg_write && (want_word & it::reg::kRdReady) && model.word() == 0)
      ++ready_reads;
    uint32_t rd_addr = top->ro_rd_addr_o;

    // The edge.
    model.step_readout(table, touch, seg_log2, write_now, acc);
    IW_CHECK(chk, grant == model.fetch_issued(), "cycle %llu: grant %d (request %d, write %d), "
             "model fetch %d", (unsigned long long)cyc, grant, top->ro_rd_req_o, write_now,
             model.fetch_issued());
    if (grant && model.fetch_issued())
      IW_CHECK(chk, rd_addr == model.fetch_addr(), "cycle %llu: fetch address 0x%X, model 0x%X",
               (unsigned long long)cyc, rd_addr, model.fetch_addr());
    grants += grant;
    pops += acc.reg_valid && !acc.reg_write;
    ctx->timeInc(1000);
    top->clk_i = 1;
    top->eval();
    // The emulated RAM reads on the edge after the grant; then the input flops load.
    if (arb_rd) ram_out = mem[arb_addr % kDepth];
    arb_rd = grant;
    arb_addr = rd_addr;
    change_table();
    drive_table();
    ctx->timeInc(1000);
    top->clk_i = 0;
    top->eval();
    if (ctx->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      break;
    }
    if (chk.errors() > 50) break;
  }
  IW_CHECK(chk, grants > 0 && ready_reads > 0, "no fetch granted or no entry read");
  std::printf("MEASURE grants=%llu ready_reads=%llu table_changes=%llu rd_data_reads=%llu\n",
              (unsigned long long)grants, (unsigned long long)ready_reads,
              (unsigned long long)table_changes, (unsigned long long)pops);
  top->final();
  return chk.finish();
}
