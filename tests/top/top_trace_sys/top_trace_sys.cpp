// System test through the pins: imp_watch with imp_trace on its auxiliary port. A halting
// watchpoint on a bank address, imp_trace armed with a random segment count, pre/post
// counts, qualifier and a BREAK or WP0 trigger; halts resumed from a host; every closed
// segment read back over JTAG and over SPI through AUX_ADDR/AUX_DATA and compared with
// iw_model and it_model (stepped in lockstep) and with the test's own log of bus slots;
// imp_trace's reg_rdata_o is compared with it_model's read of the addressed register on
// every clock.
#define IWTOP_AUX_INTERNAL 1
#include "../harness/iw_top_harness.h"
#include "it_model.h"

namespace {

using namespace iw::reg;
namespace tr = it::reg;

// A valid slot the test drove, with its sample edge, kept when the test's own reading of
// the qualifier accepts it.
struct Slot {
  uint64_t edge;
  uint32_t addr, data, ctrl;
};

// imp_trace's identification at its default parameters ("Register map", ID): version
// 0x01, log2(DEPTH) 11, log2(SEG_MAX) 3, TS_W 8.
constexpr uint32_t kTraceId = 0x01u | (11u << 8) | (3u << 16) | (8u << 24);
constexpr int kSegMax = 8;

}  // namespace

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_trace_sys");
  it::Model tm(it::Config{});
  auto& rng = h.rng;

  // ---- the run's settings ---------------------------------------------------------------
  const bool during = h.args.has("read_during_capture");
  const int seg_log2 = (int)h.args.num("seg_log2", rng.range(1, 2));
  const int segs = 1 << seg_log2;
  const bool ring = during ? false : h.args.num("ring", rng.range(0, 1)) != 0;
  const uint32_t pre = (uint32_t)h.args.num("pre", rng.range(4, 24));
  const uint32_t post = (uint32_t)h.args.num("post", rng.range(2, 16));
  const bool trig_wp0 = h.args.str("trig", "break") == "wp0";
  const uint32_t trig_sel = trig_wp0 ? 1u << tr::kTselWpLsb : tr::kTselBreak;  // a halting source
  uint32_t cur_trig_sel = trig_sel;  // TRIG_SEL as written
  const bool qual_all = h.args.num("qual_all", rng.chance(0.3)) != 0;
  const uint32_t region = (uint32_t)rng.range(1, 14) << 28;
  const uint32_t qual_addr_mask = 0x0FFFFFFFu;
  const uint32_t qual_c_mask = rng.chance(0.5) ? 0x1Fu : 0x1Eu;  // nRW compared or not
  const uint32_t qual_c_value = (uint32_t)rng.bits(5);
  const uint32_t qual_ctrl = (qual_all ? tr::kQualAll : 0u) | (qual_c_value << tr::kQualCValueLsb) |
                             (qual_c_mask << tr::kQualCMaskLsb);
  const uint32_t bank = region | ((uint32_t)rng.bits(28) & ~3u);
  const uint32_t bank_trig = region | ((uint32_t)rng.bits(28) | 2u);  // never the halting bank
  // Halts: past the segment count with RING = 0 (FULL) or RING = 1 (a wrap); fewer than
  // the segments when a closed one is read during capture, so that capture goes on.
  const uint64_t halts_want = h.args.num("halts", during ? (uint64_t)segs / 2 : (uint64_t)segs + 2);

  auto qualifies = [&](uint32_t a, uint32_t c) {
    if (qual_all) return true;
    return ((a ^ region) & ~qual_addr_mask) == 0 && ((c ^ qual_c_value) & ~qual_c_mask & 31u) == 0;
  };

  // ---- hosts -------------------------------------------------------------------------------
  uint64_t acc_jtag = 0, acc_spi = 0;
  auto wr = [&](bool spi, uint32_t a, uint32_t d) {
    if (spi) h.spi_write(a, d), ++acc_spi;
    else h.jtag_write(a, d), ++acc_jtag;
  };
  auto rd = [&](bool spi, uint32_t a) {
    if (spi) return ++acc_spi, h.spi_read(a);
    return ++acc_jtag, h.jtag_read(a);
  };
  auto any = [&] { return rng.chance(0.5); };
  auto trace_wr = [&](bool spi, uint32_t reg, uint32_t v) {
    wr(spi, kAuxAddr, reg);
    wr(spi, kAuxData, v);
  };
  auto trace_rd = [&](bool spi, uint32_t reg) {
    wr(spi, kAuxAddr, reg);
    return rd(spi, kAuxData);
  };

  // ---- the bus ---------------------------------------------------------------------------
  bool hits_on = false;
  uint64_t trig_budget = 0;  // WP1 hits still to send (each one closes a segment)
  double p_valid = 0.7;
  uint64_t idle_left = 0;
  h.bus_gen = [&](iw::BusPins& b) {
    b.ext = (uint32_t)rng.bits(2);
    b.addr = rng.chance(0.7) ? region | (uint32_t)rng.bits(28) : (uint32_t)rng.bits(32);
    b.data = (uint32_t)rng.bits(32);
    b.ctrl = (uint32_t)rng.bits(5);
    if (idle_left == 0 && rng.chance(0.002)) idle_left = rng.range(200, 320);  // past MAX
    if (idle_left) --idle_left;
    b.valid = !h.dut()->break_o && idle_left == 0 && rng.chance(p_valid);
    if (hits_on && rng.chance(0.02)) b.addr = bank;
    else if (trig_budget && rng.chance(1e-4)) b.addr = bank_trig, --trig_budget;
    else return;
    if (rng.chance(0.8)) b.ctrl = (qual_c_value & ~qual_c_mask & 31u) | (b.ctrl & qual_c_mask);
  };

  // ---- lockstep: it_model beside iw_model -------------------------------------------------
  // Before each edge the auxiliary port carries the access at the register file (iw_model's
  // decode with the INDEX as it stood), the trigger inputs carry break_o and trig_o as
  // iw_model had them after the previous edge, and the bus is the harness's pins.
  iw::ModelOutputs prev_out = h.model.outputs();
  uint32_t prev_index = h.model.aux_index();
  uint32_t prev_src = 0;
  std::vector<Slot> log;
  // Trigger slots: any enabled source's rise, and the halting source's alone.
  std::vector<uint64_t> trig_slots, halt_trig_slots, halt_slots;
  uint32_t hook_value = 0;
  uint64_t hook_reads = 0, lock_errors = 0, rdata_checks = 0, rdata_errors = 0;
  h.model.aux_rdata = [&](uint32_t index) {
    ++hook_reads;
    hook_value = tm.read_value(index);
    return hook_value;
  };
  h.on_cycle = [&] {
    const uint64_t e = h.cycle();
    const iw::HostAccess& a = h.last_acc;
    it::Inputs in;
    in.bus_valid = h.bus.valid;
    in.addr = h.bus.addr;
    in.data = h.bus.data;
    in.ctrl = h.bus.ctrl & 31u;
    in.trig_break = prev_out.brk;
    in.trig_wp = prev_out.trig & 7u;
    in.reg_valid = a.valid && (a.addr & 31u) == kAuxData;
    in.reg_write = a.valid && a.write;
    in.reg_addr = prev_index;
    in.reg_wdata = a.valid ? a.wdata : 0u;
    if (h.in_reset()) {
      tm.reset();
    } else {
      uint32_t r = tm.step(in);
      if (in.reg_valid && !in.reg_write && r != hook_value) {
        ++lock_errors;
        h.chk.fail("it_model read 0x%08X at edge %llu, iw_model took 0x%08X", r, (unsigned long long)e,
                   hook_value);
      }
    }
    // imp_trace's reg_rdata_o after the edge is the read of the register aux_addr_o
    // addresses, on every clock, with or without an access ("Register port").
    if (!h.in_reset()) {
      const uint32_t want = tm.read_value(h.dut()->aux_addr_o);
      ++rdata_checks;
      if (h.dut()->obs_trace_rdata_o != want && ++rdata_errors <= 5)
        h.chk.fail("imp_trace reg_rdata_o 0x%08X after edge %llu (address 0x%02X), it_model 0x%08X",
                   (uint32_t)h.dut()->obs_trace_rdata_o, (unsigned long long)e, (uint32_t)h.dut()->aux_addr_o,
                   want);
    }
    if (in.bus_valid && qualifies(in.addr, in.ctrl)) log.push_back({e, in.addr, in.data, in.ctrl});
    const iw::ModelOutputs m = h.model.outputs();
    // The sources as imp_trace samples them at edge e + 1: a rise there is slot e + 1's.
    const uint32_t src = (m.brk ? 1u : 0u) | ((m.trig & 7u) << 1);
    if (src & ~prev_src & cur_trig_sel) trig_slots.push_back(e + 1);
    if (src & ~prev_src & trig_sel) halt_trig_slots.push_back(e + 1);
    if (m.brk && !prev_out.brk) halt_slots.push_back(e - 1);  // break_o rises at N + 1
    prev_src = src;
    prev_out = m;
    prev_index = h.model.aux_index();
  };

  // ---- checks of a segment read back -----------------------------------------------------
  uint64_t entries_compared = 0, segments_read = 0, halts_located = 0, halts_before = 0, log_checked = 0,
           not_ready_polls = 0;
  auto find_slot = [&](const it::Entry& x) -> long {
    for (size_t k = 0; k < log.size(); ++k)
      if (log[k].addr == x.addr && log[k].data == x.data && log[k].ctrl == x.ctrl) return (long)k;
    return -1;
  };
  // The entries are consecutive qualified slots of the log (none dropped); a triggered
  // segment's trigger lies after its last pre entry and at or before its first post entry,
  // and the halting cycle of a BREAK or WP0 trigger (two slots before it) is one of the
  // last two pre entries when it qualified.
  auto check_log = [&](const char* via, int s, const it::SegInfo& info, const std::vector<it::Entry>& got) {
    if (got.empty()) return;
    long k0 = find_slot(got[0]);
    if (k0 < 0) {
      h.chk.fail("%s: segment %d entry 0 (A 0x%08X D 0x%08X C 0x%02X) is no qualified slot the bus drove", via, s,
                 got[0].addr, got[0].data, got[0].ctrl);
      return;
    }
    for (size_t i = 0; i < got.size(); ++i) {
      size_t k = (size_t)k0 + i;
      bool same = k < log.size() && log[k].addr == got[i].addr && log[k].data == got[i].data &&
                  log[k].ctrl == got[i].ctrl;
      IW_CHECK(h.chk, same, "%s: segment %d entry %zu is not the qualified slot after entry %zu (log slot %s)", via, s,
               i, i ? i - 1 : 0, k < log.size() ? "present" : "past the log");
      if (!same) return;
    }
    ++log_checked;
    if (!info.triggered) return;
    const uint32_t p = info.pre_valid;
    const uint64_t after = p ? log[(size_t)k0 + p - 1].edge : 0;
    const uint64_t upto = info.post_done ? log[(size_t)k0 + p].edge : UINT64_MAX;
    // The trigger that acted: the first rise after the last pre entry (none was taken
    // before it in PRE), or with no pre entry the last rise up to the first post entry.
    uint64_t t = 0;
    for (uint64_t x : trig_slots)
      if (x > after && x <= upto && (p == 0 || t == 0)) t = x;
    IW_CHECK(h.chk, t != 0, "%s: segment %d: no trigger source rise between its last pre and first post entries",
             via, s);
    if (!t) return;
    if (std::find(halt_trig_slots.begin(), halt_trig_slots.end(), t) == halt_trig_slots.end()) return;  // WP1
    bool halted = std::find(halt_slots.begin(), halt_slots.end(), t - 2) != halt_slots.end();
    IW_CHECK(h.chk, halted, "%s: segment %d: trigger slot %llu is not two slots after a halting cycle", via, s,
             (unsigned long long)t);
    if (!halted) return;
    long kh = -1;
    for (size_t k = 0; k < log.size(); ++k)
      if (log[k].edge == t - 2) kh = (long)k;
    if (kh < 0) return;  // the halting cycle did not qualify: nothing stored to find
    // Relative to the segment's first entry it sits at PRE_VALID - 1 or - 2; below 0 it
    // is not in the segment (stored before it opened, or not counted with PRE 0).
    long pos = kh - k0;
    IW_CHECK(h.chk, pos == (long)p - 1 || pos == (long)p - 2,
             "%s: segment %d: the halting cycle is entry %ld, PRE_VALID %u", via, s, pos, p);
    if (pos >= 0) ++halts_located;
    else ++halts_before;
  };

  // One closed segment through RD_PTR (written with AUTOINC, which steps INDEX onto
  // RD_DATA) and RD_DATA polled word by word, compared with it_model's record of what it
  // stored (its log, and its RAM at the specification's addresses).
  auto read_segment = [&](bool spi, int s) {
    const char* via = spi ? "SPI" : "JTAG";
    const it::SegInfo info = tm.seg(s);
    const std::vector<it::Entry> want = tm.seg_entries_log(s);
    const std::vector<it::Entry> want_ram = tm.seg_entries_ram(s);
    IW_CHECK(h.chk, want == want_ram, "it_model: segment %d's log and RAM views disagree (%zu and %zu entries)", s,
             want.size(), want_ram.size());
    wr(spi, kAuxAddr, kAuxAutoinc | tr::kRdPtr);
    wr(spi, kAuxData, tr::rd_ptr(s, 0));
    uint32_t index = rd(spi, kAuxAddr);
    IW_CHECK(h.chk, index == (kAuxAutoinc | tr::kRdData), "%s: AUX_ADDR after the RD_PTR write 0x%08X", via, index);
    wr(spi, kAuxAddr, tr::kRdData);
    std::vector<it::Entry> got;
    for (uint32_t i = 0; i < info.len() && h.alive(); ++i) {
      uint32_t w0 = 0;
      int polls = 0;
      do {
        w0 = rd(spi, kAuxData);
        if (!(w0 & (tr::kRdReady | tr::kRdEnd))) ++not_ready_polls;
      } while (!(w0 & (tr::kRdReady | tr::kRdEnd)) && ++polls < 400 && h.alive());
      if (!(w0 & tr::kRdReady)) {
        h.chk.fail("%s: segment %d entry %u: word 0 0x%08X after %d polls (no READY)", via, s, i, w0, polls);
        break;
      }
      it::Entry x;
      x.ctrl = w0 & 31u;
      x.delta = (w0 >> tr::kRdDeltaLsb) & 0xFFu;
      x.gap = (w0 & tr::kRdGap) != 0;
      x.addr = rd(spi, kAuxData);
      x.data = rd(spi, kAuxData);
      got.push_back(x);
    }
    uint32_t end = rd(spi, kAuxData);
    IW_CHECK(h.chk, (end & (tr::kRdEnd | tr::kRdReady)) == tr::kRdEnd, "%s: segment %d: word 0 past LEN 0x%08X",
             via, s, end);
    IW_CHECK(h.chk, got.size() == want.size(), "%s: segment %d: %zu entries read, it_model holds %zu", via, s,
             got.size(), want.size());
    for (size_t i = 0; i < got.size() && i < want.size(); ++i) {
      const it::Entry& g = got[i];
      const it::Entry& w = want[i];
      IW_CHECK(h.chk, g == w,
               "%s: segment %d entry %zu: A 0x%08X D 0x%08X C 0x%02X delta %u gap %d, expected A 0x%08X D 0x%08X "
               "C 0x%02X delta %u gap %d (slot %llu)",
               via, s, i, g.addr, g.data, g.ctrl, g.delta, g.gap, w.addr, w.data, w.ctrl, w.delta, w.gap,
               (unsigned long long)w.slot);
      ++entries_compared;
    }
    check_log(via, s, info, got);
    ++segments_read;
    return got;
  };
  // The table in one AUTOINC sweep over SEG_INFO0/1, and STATUS, against it_model.
  auto read_table = [&](bool spi) {
    const char* via = spi ? "SPI" : "JTAG";
    wr(spi, kAuxAddr, kAuxAutoinc | tr::kSegBase);
    for (int s = 0; s < kSegMax; ++s) {
      const it::SegInfo& w = tm.seg(s);
      uint32_t i0 = rd(spi, kAuxData), i1 = rd(spi, kAuxData);
      uint32_t w0 = (w.closed ? tr::kInfoClosed : 0u) | (w.triggered ? tr::kInfoTriggered : 0u) | w.trig_off;
      uint32_t w1 = (w.pre_valid << 16) | w.post_done;
      IW_CHECK(h.chk, i0 == w0 && i1 == w1, "%s: SEG_INFO(%d) 0x%08X 0x%08X, expected 0x%08X 0x%08X", via, s, i0, i1,
               w0, w1);
    }
    uint32_t st = trace_rd(spi, tr::kStatus);
    uint32_t closed = 0;
    for (int s = 0; s < kSegMax; ++s) closed |= (tm.seg(s).closed ? 1u : 0u) << s;
    IW_CHECK(h.chk, (st >> tr::kStClosedLsb) == closed && (st & 7u) == (uint32_t)tm.state(),
             "%s: STATUS 0x%08X, it_model state %d closed 0x%02X", via, st, (int)tm.state(), closed);
  };

  // ---- setup -----------------------------------------------------------------------------
  h.jtag_init();
  wr(any(), kCtrl, 0);
  for (int port = 0; port < 2; ++port) {
    uint32_t id = trace_rd(port == 1, tr::kId);
    IW_CHECK(h.chk, id == kTraceId, "%s: imp_trace ID 0x%08X, expected 0x%08X", port ? "SPI" : "JTAG", id, kTraceId);
  }
  // Watchpoint 0 halts on the bank address (data, C, EXTERN, RANGE and CHAIN ignored).
  wr(any(), wp(0, kAddrValue), bank);
  wr(any(), wp(0, kAddrMask), 0);
  wr(any(), wp(0, kDataMask), 0xFFFFFFFFu);
  wr(any(), wp(0, kCtrlMask), 0xFFu);
  wr(any(), wp(0, kCtrlValue), kWpcEnable | action(kActHalt));
  // Watchpoint 1, trigger only, on a second bank address: armed for the read during capture.
  wr(any(), wp(1, kAddrValue), bank_trig);
  wr(any(), wp(1, kAddrMask), 0);
  wr(any(), wp(1, kDataMask), 0xFFFFFFFFu);
  wr(any(), wp(1, kCtrlMask), 0xFFu);
  trace_wr(any(), tr::kConfig, uint32_t(seg_log2) | (ring ? tr::kCfgRing : 0u));
  trace_wr(any(), tr::kPre, pre);
  trace_wr(any(), tr::kPost, post);
  trace_wr(any(), tr::kTrigSel, trig_sel);
  trace_wr(any(), tr::kQualCtrl, qual_ctrl);
  trace_wr(any(), tr::kQualAddr, region);
  trace_wr(any(), tr::kQualAddrMask, qual_addr_mask);
  IW_CHECK(h.chk, trace_rd(any(), tr::kQualCtrl) == qual_ctrl, "QUAL_CTRL read back");
  trace_wr(any(), tr::kControl, tr::kCtlArm);
  uint32_t st = trace_rd(any(), tr::kStatus);
  IW_CHECK(h.chk, (st & 7u) == it::kPre && !(st & tr::kStCfgErr), "STATUS after ARM 0x%08X, expected state PRE", st);
  std::printf("INFO segments=%d ring=%d pre=%u post=%u trig=%s qual_all=%d c_mask=0x%02X bank=0x%08X\n", segs,
              (int)ring, pre, post, trig_wp0 ? "wp0" : "break", (int)qual_all, qual_c_mask, bank);

  // ---- halts -----------------------------------------------------------------------------
  hits_on = true;
  uint64_t halts = 0;
  while (h.alive() && halts < halts_want) {
    if (!h.run_until([&] { return (bool)h.dut()->break_o; }, 200000, "a halt")) break;
    ++halts;
    h.run_cycles(rng.range(2, 30));
    bool spi = any();
    if (rng.chance(0.3)) rd(spi, kCause);
    if (halts == halts_want) wr(spi, wp(0, kCtrlValue), 0);  // the last halt: no more
    wr(spi, kCtrl, 0);
    wr(spi, kCause, 0xFFFFFFFFu);
  }
  hits_on = false;
  IW_CHECK(h.chk, halts == halts_want, "%llu halts, %llu wanted", (unsigned long long)halts,
           (unsigned long long)halts_want);
  h.run_until([&] { return tm.state() != it::kPost; }, 100000, "the last post count");

  // ---- a closed segment read over SPI while capture goes on -------------------------------
  uint64_t during_stored = 0, during_triggers = 0, during_entries = 0;
  if (during && h.alive()) {
    int s0 = -1;
    for (int s = 0; s < segs && s0 < 0; ++s)
      if (tm.seg(s).closed && tm.seg(s).len() > 0) s0 = s;
    IW_CHECK(h.chk, s0 >= 0, "no closed segment with entries to read during capture");
    cur_trig_sel = trig_sel | (1u << (tr::kTselWpLsb + 1));
    trace_wr(any(), tr::kTrigSel, cur_trig_sel);
    wr(any(), wp(1, kCtrlValue), kWpcEnable | action(kActTrigger));
    // Triggers while reading, but fewer than the segments left, so that capture goes on.
    trig_budget = (uint64_t)std::max(0, std::min(2, segs - 2 - tm.cur_seg()));
    p_valid = 0.95;
    if (s0 >= 0) {
      const it::SegInfo before = tm.seg(s0);
      const uint64_t stored0 = tm.stored(), trig0 = tm.triggers();
      std::vector<it::Entry> got = read_segment(true, s0);
      during_stored = tm.stored() - stored0;
      during_triggers = tm.triggers() - trig0;
      during_entries = got.size();
      const it::SegInfo& after = tm.seg(s0);
      IW_CHECK(h.chk, after.closed && after.trig_off == before.trig_off && after.len() == before.len(),
               "segment %d changed while it was read", s0);
      IW_CHECK(h.chk, during_stored > 0, "no slot was stored while segment %d was read", s0);
      IW_CHECK(h.chk, tm.state() == it::kPre || tm.state() == it::kPost,
               "capture did not go on to the end of the read of segment %d (state %d)", s0, (int)tm.state());
    }
    trig_budget = 0;
    p_valid = 0.7;
    wr(any(), wp(1, kCtrlValue), 0);
    h.run_until([&] { return tm.state() != it::kPost; }, 100000, "the post count after the read");
  }

  // ---- stop, then every closed segment over JTAG and over SPI ----------------------------
  trace_wr(any(), tr::kControl, tr::kCtlStop);
  h.run_cycles(8);
  IW_CHECK(h.chk, tm.state() == it::kStopped || tm.state() == it::kFull, "it_model state %d after STOP",
           (int)tm.state());
  read_table(false);
  read_table(true);
  uint64_t closed_segs = 0;
  for (int s = 0; s < segs && h.alive(); ++s) {
    if (!tm.seg(s).closed) continue;
    ++closed_segs;
    std::vector<it::Entry> by_jtag = read_segment(false, s);
    std::vector<it::Entry> by_spi = read_segment(true, s);
    IW_CHECK(h.chk, by_jtag == by_spi, "segment %d reads differently over JTAG and SPI", s);
  }
  uint32_t fin = trace_rd(any(), tr::kStatus);

  IW_CHECK(h.chk, closed_segs > 0 && entries_compared > 0, "nothing read back: %llu closed segments, %llu entries",
           (unsigned long long)closed_segs, (unsigned long long)entries_compared);
  IW_CHECK(h.chk, log_checked == segments_read, "%llu of %llu segment reads matched the bus log",
           (unsigned long long)log_checked, (unsigned long long)segments_read);
  // With PRE below 2 the halting cycle may have no place among a segment's pre entries.
  if (pre >= 2) IW_CHECK(h.chk, halts_located > 0, "no halting cycle was found in a segment");
  IW_CHECK(h.chk, hook_reads > 0 && lock_errors == 0, "lockstep: %llu AUX_DATA reads, %llu disagreements",
           (unsigned long long)hook_reads, (unsigned long long)lock_errors);
  IW_CHECK(h.chk, rdata_checks > 0 && rdata_errors == 0, "imp_trace reg_rdata_o: %llu of %llu clocks differ",
           (unsigned long long)rdata_errors, (unsigned long long)rdata_checks);
  std::printf("INFO final STATUS 0x%08X missed=%d stored=%llu triggers=%llu\n", fin, (int)tm.missed(),
              (unsigned long long)tm.stored(), (unsigned long long)tm.triggers());
  std::printf("MEASURE halts=%llu segments_closed=%llu segments_read=%llu entries_compared=%llu "
              "halts_located=%llu halts_before_first_entry=%llu\n",
              (unsigned long long)halts, (unsigned long long)closed_segs, (unsigned long long)segments_read,
              (unsigned long long)entries_compared, (unsigned long long)halts_located,
              (unsigned long long)halts_before);
  std::printf("MEASURE host_accesses jtag=%llu spi=%llu rd_data_not_ready=%llu\n", (unsigned long long)acc_jtag,
              (unsigned long long)acc_spi, (unsigned long long)not_ready_polls);
  if (during)
    std::printf("MEASURE read_during_capture entries=%llu slots_stored=%llu triggers=%llu\n",
                (unsigned long long)during_entries, (unsigned long long)during_stored,
                (unsigned long long)during_triggers);
  return h.finish();
}
