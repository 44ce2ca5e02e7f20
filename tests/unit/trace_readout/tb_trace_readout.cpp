// it_readout alone against the model's readout ("Readout", "Units"): a random segment
// table with touch flags and segment count in place of the capture, random capture
// writes on the RAM port, the RAM input flops and RAM emulated (grant = request and no
// write; the RAM reads on the edge after the grant), pointer writes and RD_DATA reads.
// Compared every clock: READY, END, HELD, W, the word read, the pointer, each grant.
// +mode=reopen drives one directed case instead: a read paused in a segment that is
// reopened or cleared and closed again (+variant=trig, arm, arm_reclose).
#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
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

// The capture step's clear flags (an accepted ARM's clear of every segment, a reopen)
// reach it_readout on cp_tb_clear_i ("Units"); without that input they cannot be driven
// and the run fails.
template <class T, class = void>
struct HasClearInput : std::false_type {};
template <class T>
struct HasClearInput<T, std::void_t<decltype(std::declval<T&>().cp_tb_clear_i)>>
    : std::true_type {};
template <class T>
void drive_clear(T& top, uint32_t bits) {
  if constexpr (HasClearInput<T>::value)
    top.cp_tb_clear_i = bits;
  else
    (void)top, (void)bits;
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
  // The previous step cleared the segment (an accepted ARM clears every one) or reopened
  // it; a closed entry changes only so (reopened in RING, cleared by ARM, or cleared and
  // closed again in an ARM's step).
  bool cleared[16] = {};
  if (!HasClearInput<Vit_readout>::value)
    chk.fail("it_readout has no cp_tb_clear_i input: the capture step's clear flags cannot "
             "be driven");
  int seg_log2 = 0;
  // Emulated RAM input flops and RAM output.
  bool arb_rd = false;
  uint32_t arb_addr = 0;
  std::vector<uint32_t> ram_out(size_t(kEntryPieces), 0);
  uint64_t grants = 0, table_changes = 0, pops = 0, ready_reads = 0, write_run = 0,
           stale_clocks = 0;
  bool write_burst = false;
  bool last_grant = false;

  auto drive_table = [&] {
    std::vector<uint32_t> off(size_t(kTablePieces), 0), pre(off), post(off);
    uint32_t closed = 0, touched = 0, clear_bits = 0;
    for (int s = 0; s < kSegMax; ++s) {
      if (table[s].closed) closed |= 1u << s;
      if (touch[s]) touched |= 1u << s;
      if (cleared[s]) clear_bits |= 1u << s;
      itv::set_field(off, 16 * s, 16, table[s].trig_off);
      itv::set_field(pre, 16 * s, 16, table[s].pre_valid);
      itv::set_field(post, 16 * s, 16, table[s].post_done);
    }
    top->cp_tb_closed_i = closed;
    top->cp_tb_touch_i = touched;
    drive_clear(*top, clear_bits);
    itv::put(top->cp_tb_trig_off_i, off);
    itv::put(top->cp_tb_pre_valid_i, pre);
    itv::put(top->cp_tb_post_done_i, post);
    top->cp_wk_seg_log2_i = uint32_t(seg_log2);
  };
  // One step's flags start clear; set_entry changes an entry as a capture step does and
  // raises its touch flag, and its clear flag when the entry was closed; arm_clear is an
  // accepted ARM's clear of the whole table, every segment's clear flag raised.
  auto clear_flags = [&] {
    for (int s = 0; s < 16; ++s) touch[s] = cleared[s] = false;
  };
  auto set_entry = [&](int s, const it::SegInfo& n) {
    const it::SegInfo before = table[s];
    table[s] = n;
    bool differs = before.closed != n.closed || before.trig_off != n.trig_off ||
                   before.pre_valid != n.pre_valid || before.post_done != n.post_done ||
                   before.triggered != n.triggered;
    touch[s] = touch[s] || differs;
    cleared[s] = cleared[s] || (differs && before.closed);
  };
  auto arm_clear = [&] {
    for (int s = 0; s < kSegMax; ++s) {
      set_entry(s, it::SegInfo{});
      cleared[s] = true;
    }
  };
  // What the capture step would leave: a segment closed with a record inside the
  // geometry, a segment opened (cleared), or an ARM with a new segment count.
  auto change_table = [&] {
    clear_flags();
    if (!rng.chance(p_table)) return;
    ++table_changes;
    int segs = 1 << seg_log2;
    uint32_t len = uint32_t(kDepth >> seg_log2);
    if (rng.chance(0.05)) {
      seg_log2 = int(rng.range(0, uint64_t(seg_log2_max)));
      arm_clear();
      return;
    }
    int s = int(rng.range(0, uint64_t(segs - 1)));
    if (table[s].closed && rng.chance(0.5)) {
      set_entry(s, it::SegInfo{});
    } else {
      it::SegInfo n;
      n.closed = true;
      n.triggered = rng.chance(0.8);
      n.pre_valid = uint32_t(rng.range(0, rng.chance(0.5) ? 6 : len));
      n.post_done = uint32_t(rng.range(0, std::min<uint32_t>(len - n.pre_valid, 8 + uint32_t(rng.bits(1)) * len)));
      n.trig_off = uint32_t(rng.range(0, len - 1));
      set_entry(s, n);
    }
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

  // One clock: the access `acc` as the register file passes it on, `write_now` a capture
  // write entering the RAM input flops on this edge, and `change` the capture step's
  // table change on this edge. Compared before the edge: READY, END, HELD, W, the word
  // read, the pointer; at the edge: each grant and its address. Returns the word read.
  uint64_t cyc = 0;
  auto cycle = [&](const it::Inputs& acc, bool write_now,
                   const std::function<void()>& change) -> uint32_t {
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
    uint32_t want_word = model.read_value(it::reg::kRdData);
    uint32_t got_word = top->ro_word_o;
    IW_CHECK(chk, got_word == want_word, "cycle %llu: RD_DATA word 0x%08X, model 0x%08X",
             (unsigned long long)cyc, got_word, want_word);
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
    stale_clocks += model.stale();
    uint32_t rd_addr = top->ro_rd_addr_o;

    // The edge.
    model.step_readout(table, touch, cleared, seg_log2, write_now, acc);
    IW_CHECK(chk, grant == model.fetch_issued(), "cycle %llu: grant %d (request %d, write %d), "
             "model fetch %d", (unsigned long long)cyc, grant, top->ro_rd_req_o, write_now,
             model.fetch_issued());
    if (grant && model.fetch_issued())
      IW_CHECK(chk, rd_addr == model.fetch_addr(), "cycle %llu: fetch address 0x%X, model 0x%X",
               (unsigned long long)cyc, rd_addr, model.fetch_addr());
    grants += grant;
    last_grant = grant;
    pops += acc.reg_valid && !acc.reg_write;
    ctx->timeInc(1000);
    top->clk_i = 1;
    top->eval();
    // The emulated RAM reads on the edge after the grant; then the input flops load.
    if (arb_rd) ram_out = mem[arb_addr % kDepth];
    arb_rd = grant;
    arb_addr = rd_addr;
    change();
    drive_table();
    ctx->timeInc(1000);
    top->clk_i = 0;
    top->eval();
    ++cyc;
    if (ctx->gotFinish()) {
      chk.fail("the simulation stopped ($finish or a failed assertion)");
      return got_word;
    }
    return got_word;
  };
  const std::function<void()> no_change = [&] { clear_flags(); };
  const it::Inputs idle_acc{};
  it::Inputs rd_acc;
  rd_acc.reg_valid = true;
  rd_acc.reg_addr = it::reg::kRdData;
  auto ptr_acc = [](int seg, uint32_t index) {
    it::Inputs a;
    a.reg_valid = a.reg_write = true;
    a.reg_addr = it::reg::kRdPtr;
    a.reg_wdata = it::reg::rd_ptr(seg, index);
    return a;
  };

  const std::string mode = args.str("mode", "random");
  if (mode == "random") {
    for (uint64_t n = 0; n < cycles && wd.tick(); ++n) {
      // Register accesses as the register file passes them on: pointer writes, and
      // RD_DATA reads that mostly follow the host's protocol.
      it::Inputs acc;
      uint64_t r = rng.range(0, 99);
      if (r < 4) {
        int seg = rng.chance(0.9) ? int(rng.range(0, kSegMax - 1)) : int(rng.range(0, 15));
        uint32_t index = rng.chance(0.8) ? uint32_t(rng.range(0, 6)) : uint32_t(rng.bits(16));
        acc = ptr_acc(seg, index);
      } else if (r < 4 + uint64_t(args.num("read_pct", 40))) {
        acc = rd_acc;
      }
      if (!write_burst && rng.chance(0.01)) {
        write_burst = true;
        write_run = rng.range(20, 300);
      }
      bool write_now = write_burst ? true : rng.chance(p_write);
      if (write_burst && --write_run == 0) write_burst = false;
      cycle(acc, write_now, change_table);
      if (ctx->gotFinish() || chk.errors() > 50) break;
    }
  } else if (mode == "reopen") {
    // A read paused inside a closed segment, then that segment reopened (RING) or the
    // table cleared (ARM) and the segment closed again with new entries: the pointer is
    // stale from then on, END = 1 and READY = 0 on every read and nothing is fetched
    // until RD_PTR is written again; then the new entries read normally. The same with
    // an ARM that clears segment 0 and closes it again in its own step, a few clocks
    // after the pointer write (a fetch in flight). Two segments, PRE 0, POST 3, as the
    // capture step would leave the table; the RAM takes the new entries as the capture
    // writes them.
    const std::string variant = args.str("variant", "trig");
    auto fresh_entry = [&](uint32_t addr) {
      it::Entry e{uint32_t(rng.bits(32)), uint32_t(rng.bits(32)), uint32_t(rng.bits(5)),
                  uint32_t(rng.bits(kTsW)), rng.chance(0.5), 0};
      model.ram(addr) = e;
      mem[size_t(addr)] = pack(e);
      return e;
    };
    auto idle = [&](int n, bool write_now) {
      for (int i = 0; i < n; ++i) cycle(idle_acc, write_now, no_change);
    };
    auto closed_record = [](uint32_t trig_off, uint32_t post) {
      it::SegInfo n;
      n.closed = n.triggered = true;
      n.trig_off = trig_off;
      n.post_done = post;
      return n;
    };
    // Reads word 0 until READY (or END), within `limit` clocks; returns word 0.
    auto poll = [&](int limit) {
      uint32_t w0 = 0;
      for (int i = 0; i < limit; ++i) {
        w0 = cycle(rd_acc, false, no_change);
        if (w0 & (it::reg::kRdReady | it::reg::kRdEnd)) break;
      }
      return w0;
    };
    auto expect_entry = [&](const char* what, uint32_t w0, const it::Entry& e) {
      uint32_t want0 = it::reg::kRdReady | (e.gap ? it::reg::kRdGap : 0) |
                       (e.delta << it::reg::kRdDeltaLsb) | e.ctrl;
      IW_CHECK(chk, w0 == want0, "%s: word 0 0x%08X, expected 0x%08X", what, w0, want0);
      uint32_t a = cycle(rd_acc, false, no_change);
      uint32_t d = cycle(rd_acc, false, no_change);
      IW_CHECK(chk, a == e.addr && d == e.data, "%s: A 0x%08X D 0x%08X, expected 0x%08X 0x%08X",
               what, a, d, e.addr, e.data);
    };
    // Every read until the next RD_PTR write: END alone, READY 0, and no fetch.
    auto expect_stale = [&](const char* what, int reads) {
      for (int i = 0; i < reads; ++i) {
        uint32_t w0 = cycle(rd_acc, false, no_change);
        IW_CHECK(chk, w0 == it::reg::kRdEnd && !last_grant,
                 "%s, read %d: word 0 0x%08X (grant %d), expected END alone and no fetch", what,
                 i, w0, last_grant);
        for (uint64_t k = rng.range(0, 3); k > 0; --k) {
          cycle(idle_acc, false, no_change);
          IW_CHECK(chk, !last_grant, "%s: a fetch with the pointer stale", what);
        }
      }
      IW_CHECK(chk, top->ro_ptr_seg_o == 0 && !top->ro_ready_o && top->ro_end_o,
               "%s: pointer %u:%u READY %d END %d after the reads", what, top->ro_ptr_seg_o,
               top->ro_ptr_index_o, top->ro_ready_o, top->ro_end_o);
    };
    cycle(idle_acc, false, [&] {
      clear_flags();
      seg_log2 = 1;
    });
    idle(3, false);
    if (variant == "arm_reclose") {
      for (int lead = 0; lead < 6; ++lead) {
        // Segment 0 closed with three entries; the pointer written, and `lead` clocks
        // later the step of an ARM clears the table and closes segment 0 again with one
        // new entry (a trigger on the ARM's own slot with POST = 1).
        std::vector<it::Entry> olds;
        for (uint32_t i = 0; i < 3; ++i) olds.push_back(fresh_entry(i));
        cycle(idle_acc, false, [&] {
          clear_flags();
          set_entry(0, closed_record(0, 3));
        });
        idle(3, false);
        cycle(ptr_acc(0, 0), false, no_change);
        idle(lead, false);
        it::Entry fresh;
        cycle(idle_acc, true, [&] {
          clear_flags();
          arm_clear();
          set_entry(0, closed_record(0, 1));
          fresh = fresh_entry(0);
        });
        idle(1, false);
        expect_stale("ARM closing segment 0 again in its step", 8);
        cycle(ptr_acc(0, 0), false, no_change);
        expect_entry("segment 0 entry 0 after RD_PTR", poll(40), fresh);
        uint32_t w0 = poll(10);
        IW_CHECK(chk, w0 == it::reg::kRdEnd, "past LEN: word 0 0x%08X, expected END", w0);
        // The next round starts from an empty table.
        cycle(idle_acc, false, [&] {
          clear_flags();
          set_entry(0, it::SegInfo{});
        });
        idle(2, false);
      }
    } else if (variant == "trig" || variant == "arm") {
      // Segment 0 closes with three entries at offsets 0 to 2; the read of entry 0.
      std::vector<it::Entry> olds;
      for (uint32_t i = 0; i < 3; ++i) olds.push_back(fresh_entry(i));
      cycle(idle_acc, false, [&] {
        clear_flags();
        set_entry(0, closed_record(0, 3));
      });
      idle(3, false);
      cycle(ptr_acc(0, 0), false, no_change);
      expect_entry("segment 0 entry 0", poll(40), olds[0]);
      // Capture again: segment 1's post count and close, with segment 0 reopened on the
      // same step (RING), or an ARM's clear of the table.
      idle(3, true);
      cycle(idle_acc, true, [&] {
        clear_flags();
        if (variant == "trig") {
          set_entry(1, closed_record(0, 3));
          set_entry(0, it::SegInfo{});
        } else {
          arm_clear();
        }
      });
      // Ten pre entries and three post entries into segment 0 (new contents at offsets 0
      // to 12), its close at TRIG_OFF 10, then ten more writes and ten idle clocks.
      std::vector<it::Entry> news;
      for (uint32_t off = 0; off < 13; ++off)
        cycle(idle_acc, true, [&, off] {
          clear_flags();
          news.push_back(fresh_entry(off));
        });
      cycle(idle_acc, true, [&] {
        clear_flags();
        set_entry(0, closed_record(10, 3));
        if (variant == "trig") set_entry(1, it::SegInfo{});
      });
      idle(10, true);
      idle(10, false);
      expect_stale(variant == "trig" ? "segment 0 reopened and closed again"
                                     : "table cleared by ARM and segment 0 closed again",
                   8);
      IW_CHECK(chk, top->ro_ptr_index_o == 1, "pointer index %u, expected 1 (after entry 0)",
               top->ro_ptr_index_o);
      // A new pointer reads the new entries.
      cycle(ptr_acc(0, 0), false, no_change);
      for (uint32_t i = 0; i < 3; ++i) {
        char what[64];
        std::snprintf(what, sizeof what, "new segment 0 entry %u", i);
        expect_entry(what, poll(40), news[10 + i]);
      }
      uint32_t w0 = poll(10);
      IW_CHECK(chk, w0 == it::reg::kRdEnd, "past LEN: word 0 0x%08X, expected END", w0);
    } else {
      chk.fail("unknown variant '%s'", variant.c_str());
    }
  } else {
    chk.fail("unknown mode '%s'", mode.c_str());
  }
  IW_CHECK(chk, grants > 0 && ready_reads > 0, "no fetch granted or no entry read");
  std::printf("MEASURE grants=%llu ready_reads=%llu table_changes=%llu rd_data_reads=%llu "
              "stale_clocks=%llu\n",
              (unsigned long long)grants, (unsigned long long)ready_reads,
              (unsigned long long)table_changes, (unsigned long long)pops,
              (unsigned long long)stale_clocks);
  top->final();
  return chk.finish();
}
