// imp_trace alone through its register port, against the reference model: every access
// compared on its edge, every closed segment read back whole through the data window
// and compared entry by entry. +mode selects random capture over every segment count or
// one directed case of the specification's "Errors and corners" table and "Readout".
#include <algorithm>
#include <cstdio>
#include <set>
#include <string>

#include "Vimp_trace.h"
#include "it_bench.h"

namespace {

using namespace it::reg;
using Bench = itb::Bench<Vimp_trace>;

struct Test {
  Bench b;
  itb::BusTraffic bus;
  itb::TrigTraffic trig;
  Test(int argc, char** argv)
      : b(argc, argv, "trace_top"), bus(b.rng, (1u << IT_TS_W) - 1), trig(b.rng) {
    b.bus_gen = [this](it::Inputs& in) { bus(in); };
    b.trig_gen = [this](it::Inputs& in) { trig(in); };
  }
  uint32_t seg_len(int k) const { return uint32_t(IT_DEPTH >> k); }
  uint32_t state() { return b.status() & 7u; }
  // Runs clocks, with a software trigger now and then, until cond() holds.
  bool run_until(const std::function<bool()>& cond, uint64_t limit, const char* what,
                 double sw_trig = 0.0) {
    uint64_t start = b.cycle();
    while (b.alive() && !cond()) {
      if (b.cycle() - start > limit) {
        b.chk.fail("timed out after %llu clocks waiting for %s", (unsigned long long)limit, what);
        return false;
      }
      uint64_t r = b.rng.range(0, 99);
      if (sw_trig > 0 && b.rng.chance(sw_trig))
        b.command(kCtlTrig);
      else if (r < 10)
        b.status();
      else if (r < 13)
        b.read(uint32_t(b.rng.bits(8)));
      else
        b.idle(b.rng.range(1, 20));
    }
    return b.alive();
  }
  // Every read of RD_DATA until the next RD_PTR write returns END alone (READY = 0): the
  // pointer is stale ("Readout"). The reads are spread out with idle clocks; the
  // pointer does not move and STATUS shows RD_END without RD_READY.
  void expect_stale(int reads, const char* what) {
    uint32_t ptr = b.read(kRdPtr);
    for (int i = 0; i < reads && b.alive(); ++i) {
      uint32_t w0 = b.read(kRdData);
      IW_CHECK(b.chk, w0 == kRdEnd, "%s: read %d of RD_DATA 0x%08X, expected END alone", what, i,
               w0);
      b.idle(b.rng.range(0, i == reads / 2 ? 300 : 20));
    }
    uint32_t st = b.status();
    IW_CHECK(b.chk, (st & (kStRdEnd | kStRdReady)) == kStRdEnd,
             "%s: STATUS 0x%08X, expected RD_END without RD_READY", what, st);
    IW_CHECK(b.chk, b.read(kRdPtr) == ptr, "%s: the reads moved the pointer", what);
  }
  // Clocks until cond() holds, at most `limit`; the bus and triggers run as set.
  bool idle_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
    for (uint64_t i = 0; b.alive() && !cond(); ++i) {
      if (i >= limit) {
        b.chk.fail("timed out after %llu clocks waiting for %s", (unsigned long long)limit, what);
        return false;
      }
      b.idle(1);
    }
    return b.alive();
  }
  // Reads word 0 of RD_DATA until READY or END; returns it.
  uint32_t poll_word0(uint64_t limit, const char* what) {
    for (uint64_t i = 0; b.alive(); ++i) {
      uint32_t w0 = b.read(kRdData);
      if (w0 & (kRdReady | kRdEnd)) return w0;
      if (i >= limit) {
        b.chk.fail("%s: READY and END still 0 after %llu reads", what, (unsigned long long)limit);
        return w0;
      }
    }
    return 0;
  }
  void read_all_closed() {
    for (int s = 0; s < IT_SEG_MAX; ++s)
      if (b.model.seg(s).closed) b.read_segment(s);
  }
  // D of consecutive entries counts up by one when the bus carries sequence numbers and
  // the qualifier takes every valid slot: no slot inside a segment was dropped.
  void check_consecutive(int s, const std::vector<it::Entry>& got) {
    for (size_t i = 1; i < got.size(); ++i)
      IW_CHECK(b.chk, ((got[i].data - got[i - 1].data) & 0xFFFFu) == 1,
               "segment %d entries %zu and %zu: sequence %u then %u (a slot dropped)", s, i - 1,
               i, got[i - 1].data & 0xFFFFu, got[i].data & 0xFFFFu);
  }
};

// Random capture: each segment count, RING or not, random PRE/POST, qualifier and
// trigger sources; capture runs until FULL (RING = 0) or until every segment has been
// closed at least once more (RING = 1), then STOP and every closed segment read back.
void random_runs(Test& t) {
  Bench& b = t.b;
  int order[4] = {0, 1, 2, 3};
  for (int i = 3; i > 0; --i) std::swap(order[i], order[b.rng.range(0, uint64_t(i))]);
  for (int round = 0; round < int(b.args.num("rounds", 4)) && b.alive(); ++round) {
    int k = order[round % 4];
    Bench::Setup s;
    s.seg_log2 = k;
    s.ring = k > 0 && b.rng.chance(0.5);
    uint32_t len = t.seg_len(k);
    uint32_t cap = std::min<uint32_t>(len, uint32_t(b.args.num("max_window", 200)));
    s.pre = uint32_t(b.rng.range(0, cap));
    s.post = uint32_t(b.rng.range(0, std::min(cap, len - s.pre)));
    if (b.rng.chance(0.15)) s.post = len - s.pre;  // PRE + POST = L
    s.trig_sel = uint32_t(b.rng.range(1, 31));
    if (b.rng.chance(0.5)) {
      // A qualifier that takes about half of the slots: address bits and C bits.
      s.qual_ctrl = (uint32_t(b.rng.bits(5)) << kQualCValueLsb) |
                    (uint32_t(b.rng.range(0, 31) | 0x18u) << kQualCMaskLsb);
      s.qual_addr = uint32_t(b.rng.bits(32));
      s.qual_mask = ~(1u << b.rng.range(0, 31));
      t.bus.addr_base = s.qual_addr;
      t.bus.addr_rand_mask = b.rng.chance(0.5) ? 0xFFFFFFFFu : (1u << b.rng.range(0, 31));
    } else {
      t.bus.addr_rand_mask = 0xFFFFFFFFu;
    }
    t.bus.density = b.rng.chance(0.5) ? 1.0 : 0.5;
    t.trig.rate = 1.0 / double(b.rng.range(100, 600));
    b.configure(s);
    b.command(kCtlArm);
    b.idle(2);
    IW_CHECK(b.chk, b.model.state() == it::kPre, "round %d: ARM of SEG_LOG2 %d refused", round,
             k);
    int segs = 1 << k;
    uint64_t closes_wanted = s.ring ? uint64_t(segs) + 1 : uint64_t(segs);
    uint64_t trig_at_arm = b.model.triggers();
    t.run_until(
        [&] {
          return s.ring ? b.model.triggers() - trig_at_arm >= closes_wanted + 1
                        : b.model.state() == it::kFull;
        },
        400000 + 4000ull * (s.pre + s.post) * uint64_t(segs), "the segments to close", 0.01);
    if (b.model.state() == it::kPre || b.model.state() == it::kPost) b.command(kCtlStop);
    b.idle(2);
    uint32_t st = t.state();
    IW_CHECK(b.chk, st == it::kFull || st == it::kStopped, "round %d: state %u after capture",
             round, st);
    std::printf("round %d: SEG_LOG2 %d RING %d PRE %u POST %u: state %u, %llu stored\n", round, k,
                int(s.ring), s.pre, s.post, st, (unsigned long long)b.model.stored());
    t.read_all_closed();
  }
}

// Trigger before the pre-trigger window has filled: accepted, PRE_VALID = what was
// stored so far.
void pre_unfilled(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 1;
  s.pre = 100;
  s.post = 20;
  t.bus.density = 0.5;
  t.trig.enabled = false;
  b.configure(s);
  b.command(kCtlArm);
  uint64_t at_arm = b.model.stored();
  t.run_until([&] { return b.model.stored() - at_arm >= 30; }, 10000, "30 stored entries");
  b.command(kCtlTrig);
  uint64_t before = b.model.stored() - at_arm;
  t.run_until([&] { return b.model.seg(0).closed; }, 10000, "segment 0 to close");
  uint32_t info1 = b.read(seg_info1(0));
  uint32_t pre_valid = info1 >> 16;
  IW_CHECK(b.chk, pre_valid < 100 && pre_valid >= 30 && pre_valid <= before + 1,
           "PRE_VALID %u, expected the %llu or so stored before the trigger (below PRE 100)",
           pre_valid, (unsigned long long)before);
  IW_CHECK(b.chk, (info1 & 0xFFFFu) == 20, "POST_DONE %u, expected 20", info1 & 0xFFFFu);
  IW_CHECK(b.chk, b.read(seg_info0(0)) & kInfoTriggered, "segment 0 not TRIGGERED");
  auto got = b.read_segment(0);
  IW_CHECK(b.chk, got.size() == pre_valid + 20, "read %zu entries", got.size());
}

// A trigger during the post count and on the slot that completes it: dropped with
// MISSED; the segment closes as counted; the W1C write on the event's edge loses.
void trig_in_post(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 2;
  s.pre = 10;
  s.post = 50;
  t.bus.every_clock = true;
  t.trig.enabled = false;
  b.configure(s);
  b.command(kCtlArm);
  b.idle(30);
  b.command(kCtlTrig);  // slot E: first post entry
  b.idle(10);
  b.command(kCtlTrig);  // during the post count
  b.write(kStatus, kStMissed);  // W1C on the edge of the MISSED event: the event wins
  IW_CHECK(b.chk, b.status() & kStMissed, "MISSED not set by a trigger in POST");
  b.write(kStatus, kStMissed);
  IW_CHECK(b.chk, !(b.status() & kStMissed), "MISSED not cleared by W1C");
  // With the bus valid on every clock, the slot driven now is counted two steps on: a
  // TRIG write landing on it acts on the slot that completes the post count.
  while (b.alive() && b.model.state() == it::kPost && b.model.post_cnt() + 2 < 50) b.idle(1);
  IW_CHECK(b.chk, b.model.state() == it::kPost && b.model.post_cnt() + 2 == 50,
           "post count %u before the last-slot trigger", b.model.post_cnt());
  b.command(kCtlTrig);
  t.run_until([&] { return b.model.seg(0).closed; }, 1000, "segment 0 to close");
  IW_CHECK(b.chk, b.model.cover(it::kCovTrigOnLastPost) > 0,
           "the trigger did not land on the slot that completes the post count");
  IW_CHECK(b.chk, b.status() & kStMissed, "MISSED not set by the trigger on the last post slot");
  uint32_t info1 = b.read(seg_info1(0));
  IW_CHECK(b.chk, (info1 & 0xFFFFu) == 50 && (info1 >> 16) == 10,
           "segment 0 PRE_VALID %u POST_DONE %u, expected 10 and 50", info1 >> 16,
           info1 & 0xFFFFu);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPre, "capture did not go on in segment 1");
  b.command(kCtlStop);
  t.read_all_closed();
}

// All segments full: RING = 0 reaches FULL and stores nothing more; a trigger there is
// MISSED, REARM has no effect, ARM starts over. RING = 1 reopens the oldest segment.
void all_full(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 2;
  s.pre = 6;
  s.post = 5;
  s.trig_sel = 0xEu;  // WP0..WP2 pulses
  t.trig.rate = 0.01;
  b.configure(s);
  b.command(kCtlArm);
  t.run_until([&] { return b.model.state() == it::kFull; }, 200000, "FULL");
  uint32_t st = b.status();
  IW_CHECK(b.chk, (st & 7u) == it::kFull && ((st >> kStClosedLsb) & 0xFFu) == 0xFu &&
                      ((st >> kStCurSegLsb) & 15u) == 3u,
           "STATUS 0x%08X in FULL, expected state 4, segments 0-3 closed, CUR_SEG 3", st);
  uint64_t stored = b.model.stored();
  b.idle(500);
  IW_CHECK(b.chk, b.model.stored() == stored, "entries stored in FULL");
  b.write(kStatus, kStMissed);
  b.command(kCtlTrig);
  b.idle(2);
  IW_CHECK(b.chk, b.status() & kStMissed, "a trigger in FULL did not set MISSED");
  b.command(kCtlRearm);
  b.idle(2);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kFull, "REARM in FULL changed the state");
  t.read_all_closed();
  b.command(kCtlArm);
  b.idle(2);
  st = b.status();
  IW_CHECK(b.chk, (st & 7u) == it::kPre && (st >> kStClosedLsb) == 0,
           "STATUS 0x%08X after ARM from FULL, expected PRE with no segment closed", st);
  // RING = 1: after four closes the fifth reopens segment 0 and closes it again.
  b.command(kCtlStop);
  s.ring = true;
  b.configure(s);
  b.command(kCtlArm);
  uint64_t trig0 = b.model.triggers();
  t.run_until([&] { return b.model.triggers() - trig0 >= 6; }, 400000, "six closes in RING");
  IW_CHECK(b.chk, b.model.cover(it::kCovRingWrap) > 0, "no closed segment was reopened");
  b.command(kCtlStop);
  b.idle(2);
  t.read_all_closed();
}

// Reads of the open segment, of a segment never closed, of SEG >= S and past a
// segment's end: END = 1, nothing fetched, the pointer unchanged.
void read_end(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 1;
  s.pre = 8;
  s.post = 8;
  t.trig.enabled = false;
  b.configure(s);
  b.command(kCtlArm);
  b.idle(50);
  auto expect_end = [&](int seg, uint32_t index, const char* what) {
    b.write(kRdPtr, rd_ptr(seg, index));
    b.idle(3);
    for (int i = 0; i < 3; ++i) {
      uint32_t w0 = b.read(kRdData);
      IW_CHECK(b.chk, w0 == kRdEnd, "%s: word 0 0x%08X, expected END alone", what, w0);
    }
    IW_CHECK(b.chk, b.read(kRdPtr) == rd_ptr(seg, index), "%s: the read moved the pointer", what);
    IW_CHECK(b.chk, b.status() & kStRdEnd, "%s: STATUS.RD_END not set", what);
  };
  expect_end(0, 0, "open segment 0");
  expect_end(1, 0, "segment 1, never closed");
  expect_end(2, 0, "segment 2, SEG >= S");
  expect_end(15, 0, "segment 15");
  b.command(kCtlTrig);
  t.run_until([&] { return b.model.seg(0).closed; }, 10000, "segment 0 to close");
  expect_end(1, 0, "open segment 1");
  uint32_t len = b.model.seg(0).len();
  expect_end(0, len, "segment 0 at LEN");
  expect_end(0, len + 7, "segment 0 past LEN");
  b.read_segment(0);
  // A pointer set to the open segment starts its fetch by itself once it closes.
  b.write(kRdPtr, rd_ptr(1, 0));
  b.command(kCtlTrig);
  t.run_until([&] { return (b.read(kRdData) & kRdReady) != 0; }, 20000,
              "READY once segment 1 closed");
  IW_CHECK(b.chk, b.model.seg(1).closed, "READY before segment 1 closed");
  b.command(kCtlStop);
  b.read_segment(1);
}

// ARM while capturing (PRE and POST), REARM while capturing, STOP in every state,
// several command bits in one write, and the three refused ARMs.
void commands(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 2;
  s.pre = 20;
  s.post = 30;
  t.trig.enabled = false;
  t.bus.density = 1.0;
  b.configure(s);
  b.command(kCtlStop);  // STOP in IDLE: no effect
  b.command(kCtlRearm);  // REARM in IDLE: no effect
  b.idle(2);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kIdle, "STOP or REARM left IDLE");
  b.command(kCtlArm);
  b.idle(40);
  b.command(kCtlRearm);  // in PRE: no effect
  b.command(kCtlTrig);
  b.idle(5);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPost, "not in POST after the trigger");
  b.command(kCtlRearm);  // in POST: no effect
  b.idle(2);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPost, "REARM in POST changed the state");
  b.command(kCtlArm);  // in POST: the run restarts
  b.idle(2);
  uint32_t st = b.status();
  IW_CHECK(b.chk, (st & 7u) == it::kPre && (st >> kStClosedLsb) == 0 && ((st >> 8) & 15u) == 0,
           "STATUS 0x%08X after ARM in POST, expected PRE in segment 0", st);
  b.idle(10);
  b.command(kCtlArm);  // in PRE: restarts too
  b.idle(30);
  b.command(kCtlStop);  // STOP in PRE: closed with TRIGGERED = 0
  b.idle(2);
  uint32_t info0 = b.read(seg_info0(0));
  IW_CHECK(b.chk, (info0 & kInfoClosed) && !(info0 & kInfoTriggered),
           "SEG_INFO0(0) 0x%08X after STOP in PRE, expected CLOSED without TRIGGERED", info0);
  b.command(kCtlStop);  // STOP in STOPPED: no effect
  b.command(kCtlRearm);  // continues in segment 1
  b.idle(40);
  b.command(kCtlTrig | kCtlStop);  // several bits: only STOP acts (STOP before TRIG)
  b.idle(2);
  info0 = b.read(seg_info0(1));
  IW_CHECK(b.chk, (info0 & kInfoClosed) && !(info0 & kInfoTriggered),
           "SEG_INFO0(1) 0x%08X after STOP|TRIG, expected STOP alone", info0);
  b.command(kCtlRearm);
  b.idle(30);
  b.command(kCtlTrig);
  b.idle(10);
  b.command(kCtlStop);  // STOP in POST: POST_DONE < POST
  b.idle(2);
  uint32_t info1 = b.read(seg_info1(2));
  IW_CHECK(b.chk, (info1 & 0xFFFFu) < 30 && (b.read(seg_info0(2)) & kInfoTriggered),
           "SEG_INFO1(2) 0x%08X after STOP in POST", info1);
  t.read_all_closed();
  // Refused ARMs: CFG_ERR, nothing else changes.
  uint32_t before = b.status();
  struct Bad {
    uint32_t config, pre, post;
    const char* what;
  } bad[3] = {{uint32_t(4), 0, 0, "SEG_LOG2 above log2(SEG_MAX)"},
              {uint32_t(3), uint32_t(IT_DEPTH / 8), 1, "PRE + POST above L"},
              {kCfgRing, 0, 0, "RING with one segment"}};
  for (const Bad& x : bad) {
    b.write(kConfig, x.config);
    b.write(kPre, x.pre);
    b.write(kPost, x.post);
    b.command(kCtlArm);
    b.idle(2);
    uint32_t st2 = b.status();
    IW_CHECK(b.chk, (st2 & kStCfgErr) && (st2 & ~(kStCfgErr | kStRdReady | kStRdEnd)) ==
                                             (before & ~(kStCfgErr | kStRdReady | kStRdEnd)),
             "ARM with %s: STATUS 0x%08X (before 0x%08X)", x.what, st2, before);
    b.write(kStatus, kStCfgErr);
    IW_CHECK(b.chk, !(b.status() & kStCfgErr), "CFG_ERR not cleared by W1C");
  }
  IW_CHECK(b.chk, b.model.cover(it::kCovCfgErrSeg) && b.model.cover(it::kCovCfgErrSum) &&
                      b.model.cover(it::kCovCfgErrRing1),
           "not every refused ARM was seen by the model");
  // A refused ARM while capturing leaves the run going.
  b.write(kConfig, 2);
  b.write(kPre, 5);
  b.write(kPost, 5);
  b.command(kCtlArm);
  b.idle(3);
  b.write(kConfig, 4);
  b.command(kCtlArm);
  b.write(kStatus, kStCfgErr);  // W1C on the edge of the CFG_ERR event: the event wins
  IW_CHECK(b.chk, (b.status() & (kStCfgErr | 7u)) == (kStCfgErr | it::kPre),
           "refused ARM in PRE: CFG_ERR and state PRE expected");
  // BREAK already high at ARM: no trigger until it falls and rises again.
  bool brk = true;
  b.trig_gen = [&](it::Inputs& in) {
    in.trig_wp = 0;
    in.trig_pin = false;
    in.trig_break = brk;
  };
  b.idle(5);
  b.write(kConfig, 2);
  b.write(kPre, 5);
  b.write(kPost, 30);
  b.write(kTrigSel, kTselBreak);
  b.command(kCtlArm);
  b.idle(60);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPre, "a BREAK level high at ARM triggered");
  brk = false;
  b.idle(3);
  brk = true;
  b.idle(4);
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPost, "BREAK rising after ARM did not trigger");
  IW_CHECK(b.chk, b.model.cover(it::kCovLevelAtArm) > 0, "the model did not see the case");
  b.command(kCtlStop);
  t.read_all_closed();
}

// Timestamps: exactly MAX clocks between stored entries gives delta = MAX with GAP 0;
// one more gives GAP 1; longer stays saturated. The bench drives the bus itself.
void ts_saturation(Test& t) {
  Bench& b = t.b;
  const uint32_t max = (1u << IT_TS_W) - 1;
  Bench::Setup s;
  s.seg_log2 = 0;
  s.pre = 0;
  s.post = 16;
  t.trig.enabled = false;
  uint64_t next_valid = 0;
  std::vector<uint64_t> gaps = {1, 2, max - 1, max, max + 1, max + 2, 3 * max, 1, max, max + 1};
  size_t gi = 0;
  std::vector<uint64_t> slot_edges;
  b.bus_gen = [&](it::Inputs& in) {
    in.bus_valid = false;
    in.addr = uint32_t(b.rng.bits(32));
    in.data = uint32_t(b.rng.bits(32));
    in.ctrl = uint32_t(b.rng.bits(5));
    if (next_valid && b.cycle() + 1 == next_valid) {
      in.bus_valid = true;
      slot_edges.push_back(next_valid);
      next_valid = gi < gaps.size() ? next_valid + gaps[gi++] : 0;
    }
  };
  b.configure(s);
  b.command(kCtlTrig);  // IDLE: ignored
  b.command(kCtlArm);   // lands at edge E: the first entry's delta counts from E
  uint64_t arm_edge = b.cycle();
  b.command(kCtlTrig);  // POST from the next slot on
  next_valid = b.cycle() + 5;
  t.run_until([&] { return next_valid == 0 && b.cycle() > slot_edges.back() + 4; }, 100000,
              "the timed slots");
  b.command(kCtlStop);
  b.idle(2);
  auto got = b.read_segment(0);
  IW_CHECK(b.chk, got.size() == slot_edges.size(), "%zu entries read, %zu slots sent", got.size(),
           slot_edges.size());
  for (size_t i = 0; i < got.size() && i < slot_edges.size(); ++i) {
    uint64_t dist = slot_edges[i] - (i ? slot_edges[i - 1] : arm_edge);
    uint32_t want_delta = uint32_t(std::min<uint64_t>(dist, max));
    bool want_gap = dist > max;
    IW_CHECK(b.chk, got[i].delta == want_delta && got[i].gap == want_gap,
             "entry %zu: %llu clocks after the previous, delta %u gap %d, expected %u gap %d", i,
             (unsigned long long)dist, got[i].delta, got[i].gap, want_delta, want_gap);
  }
  IW_CHECK(b.chk, b.model.cover(it::kCovTsSaturate) && b.model.cover(it::kCovTsExactMax),
           "saturation and exact MAX not both stored");
}

// Reset in operation: in POST, and with a window fetch in flight; every register back
// to its reset value, then a new run captures and reads back.
void reset_in_operation(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 1;
  s.pre = 12;
  s.post = 40;
  s.trig_sel = kTselBreak | kTselPin;
  s.qual_ctrl = 0;
  s.qual_mask = 0xFFFFFFFFu;
  t.trig.enabled = false;
  auto check_reset_values = [&](const char* when) {
    IW_CHECK(b.chk, b.read(kConfig) == 0 && b.read(kPre) == 0 && b.read(kPost) == 0 &&
                        b.read(kTrigSel) == 0 && b.read(kQualCtrl) == kQualAll &&
                        b.read(kQualAddr) == 0 && b.read(kQualAddrMask) == 0 &&
                        b.read(kRdPtr) == 0,
             "%s: a register not at its reset value", when);
    uint32_t st = b.status();
    IW_CHECK(b.chk, (st & ~kStRdEnd) == 0, "%s: STATUS 0x%08X, expected IDLE and nothing closed",
             when, st);
    for (int seg = 0; seg < IT_SEG_MAX; ++seg)
      IW_CHECK(b.chk, b.read(seg_info0(seg)) == 0 && b.read(seg_info1(seg)) == 0,
               "%s: segment %d table not cleared", when, seg);
    IW_CHECK(b.chk, b.read(kRdData) == kRdEnd, "%s: window not empty with END", when);
  };
  uint64_t resets_in_post = 0, resets_in_fetch = 0;
  for (int pass = 0; pass < 2 && b.alive(); ++pass) {
    b.configure(s);
    b.command(kCtlArm);
    b.idle(60);
    b.command(kCtlTrig);
    t.run_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close");
    if (pass == 0) {
      b.command(kCtlTrig);  // segment 1 into POST
      b.idle(5);
      IW_CHECK(b.chk, b.model.state() == it::kPost, "not in POST before the reset");
    } else {
      // Reset with the window's fetch in the RAM pipeline: the pointer written, then the
      // clocks until the model has the fetch in flight.
      b.write(kRdPtr, rd_ptr(0, 0));
      for (int i = 0; i < 50 && !b.model.fetch_in_flight() && b.alive(); ++i) b.idle(1);
      IW_CHECK(b.chk, b.model.fetch_in_flight(), "no fetch in flight before the reset");
    }
    if (pass == 0 && b.model.state() == it::kPost) ++resets_in_post;
    if (pass == 1 && b.model.fetch_in_flight()) ++resets_in_fetch;
    b.set_reset(false);
    b.idle(b.rng.range(1, 4));
    b.set_reset(true);
    b.idle(4);
    check_reset_values(pass == 0 ? "after reset in POST" : "after reset with a fetch in flight");
  }
  std::printf("MEASURE rst_mid_capture=%llu rst_mid_prefetch=%llu\n",
              (unsigned long long)resets_in_post, (unsigned long long)resets_in_fetch);
  s.qual_ctrl = kQualAll;
  b.configure(s);
  b.command(kCtlArm);
  b.idle(30);
  b.command(kCtlTrig);
  t.run_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close after reset");
  b.command(kCtlStop);
  t.read_all_closed();
}

// A closed segment read while capture goes on in the others, with the bus valid on
// most clocks and bursts on every clock: every entry read matches, the entries of each
// segment are consecutive bus slots (none dropped), and the window polls while starved.
void read_during_capture(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 3;
  s.ring = b.args.num("ring", 0) != 0;
  s.pre = 40;
  s.post = 60;
  s.trig_sel = 0x1Fu;
  t.bus.seq_data = true;
  t.bus.density = 0.9;
  t.bus.p_long_gap = 0;
  // In RING a segment is reopened about S segment-times after it closed; keep that well
  // beyond the time a whole read takes.
  t.trig.rate = s.ring ? 0.0004 : 0.003;
  b.configure(s);
  b.command(kCtlArm);
  int next = 0;
  uint64_t reads = 0, whole = 0, burst_end = 0;
  b.on_edge = [&] {
    if (t.bus.every_clock && b.cycle() >= burst_end) t.bus.every_clock = false;
  };
  uint64_t start = b.cycle();
  while (b.alive() && b.cycle() - start < b.args.num("clocks", 300000)) {
    bool capturing = b.model.state() == it::kPre || b.model.state() == it::kPost;
    if (b.model.seg(next).closed && (next != b.model.cur_seg() || !capturing)) {
      // In RING the segment after the open one is reopened next: read only a segment
      // that capture will not reach first.
      int segs = 1 << s.seg_log2;
      if (s.ring && (b.model.cur_seg() + 1) % segs == next) {
        next = (next + 1) % segs;
        continue;
      }
      // The first read, and some later ones, start with a burst on every clock of 150 to
      // 400 clocks: the window is starved (READY = 0, END = 0) until it ends.
      if (reads == 0 || b.rng.chance(0.3)) {
        t.bus.every_clock = true;
        burst_end = b.cycle() + b.rng.range(150, 400);
      }
      auto got = b.read_segment(next);
      t.check_consecutive(next, got);
      ++reads;
      if (got.size() == b.model.seg(next).len() && b.model.seg(next).closed) ++whole;
      next = (next + 1) % segs;
      if (!s.ring && next == 0) break;
      if (s.ring && whole >= 2u * uint64_t(segs)) break;
    } else {
      b.idle(b.rng.range(1, 30));
    }
    if (!s.ring && b.model.state() == it::kFull && !b.model.seg(next).closed) break;
  }
  std::printf("MEASURE segments_read_during_capture=%llu whole=%llu\n",
              (unsigned long long)reads, (unsigned long long)whole);
  IW_CHECK(b.chk, whole >= 4, "only %llu segments read whole during capture",
           (unsigned long long)whole);
  IW_CHECK(b.chk, b.model.cover(it::kCovReadStarved) > 0,
           "no read was starved for over 100 clocks by capture on every clock");
}

// Table cleared by ARM during readout ("Errors and corners"): the ARM's step lands on
// the edge at which the window issues its fetch (RD_PTR written, then ARM on the next
// clock, the bus idle); the fetch is dropped, HELD stays 0 and END reads 1. With
// +seg_log2 the new run has another segment count, so the pointer's segment may lie
// beyond the new S.
void arm_during_fetch(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 3;
  s.pre = 4;
  s.post = 4;
  s.trig_sel = 0;
  t.trig.enabled = false;
  b.configure(s);
  b.command(kCtlArm);
  for (int seg = 0; seg < 8 && b.alive(); ++seg) {
    b.idle(20);
    b.command(kCtlTrig);
    t.run_until([&] { return b.model.seg(seg).closed; }, 20000, "a segment to close");
  }
  IW_CHECK(b.chk, b.model.state() == it::kFull, "not FULL after eight triggers");
  const int new_log2 = int(b.args.num("seg_log2", 0));
  const int seg = int(b.args.num("seg", 3));
  b.bus_gen = [](it::Inputs& in) { in.bus_valid = false; };
  b.write(kConfig, uint32_t(new_log2));
  b.idle(3);
  b.write(kRdPtr, rd_ptr(seg, 1));  // lands at E; the fetch enters the RAM flops at E+2
  b.command(kCtlArm);               // lands at E+1; its step is at E+2
  for (int i = 0; i < 8 && b.alive(); ++i) {
    uint32_t w0 = b.read(kRdData);
    if (i >= 2)
      IW_CHECK(b.chk, w0 == kRdEnd, "read %d after the ARM: word 0 0x%08X, expected END", i, w0);
  }
  IW_CHECK(b.chk, (b.status() & 7u) == it::kPre, "the ARM was not accepted");
  b.command(kCtlStop);
  b.idle(2);
  t.read_all_closed();
}

// The setup of the reopen cases: two segments, RING, PRE 0, POST 3, qualifier ALL, the
// bus valid on every clock; ARM, TRIG, and segment 0 closed with the bus then idle.
// Returns segment 0's entries.
std::vector<it::Entry> close_segment0_ring(Test& t, bool seq_data) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 1;
  s.ring = true;
  s.pre = 0;
  s.post = 3;
  t.trig.enabled = false;
  t.bus.every_clock = true;
  t.bus.seq_data = seq_data;
  t.bus.hold_idle = true;
  b.configure(s);
  t.bus.hold_idle = false;
  b.command(kCtlArm);
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(0).closed; }, 100, "segment 0 to close");
  t.bus.hold_idle = true;
  b.idle(3);
  return b.model.seg_entries_log(0);
}

// A read paused inside a closed segment, then, with capture going on, the segment
// reopened (RING, +variant=trig) or the table cleared (+variant=arm: an ARM and a new
// run) and closed again with new entries. The pointer is stale: END = 1 and READY = 0 on
// every read until RD_PTR is written again ("Readout"), so that no entry of the new
// window is read as the continuation of the old one; after a new RD_PTR write the new
// entries read normally. Two segments, RING, PRE 0, POST 3, qualifier ALL.
void reopen_read(Test& t) {
  Bench& b = t.b;
  const std::string variant = b.args.str("variant", "trig");
  const bool arm = variant == "arm";
  const std::vector<it::Entry> old = close_segment0_ring(t, true);
  IW_CHECK(b.chk, old.size() == 3, "segment 0 closed with %zu entries, expected 3", old.size());
  // Entry 0 through the window.
  b.write(kRdPtr, rd_ptr(0, 0));
  uint32_t w0 = t.poll_word0(100, "entry 0");
  uint32_t a = b.read(kRdData), d = b.read(kRdData);
  IW_CHECK(b.chk, (w0 & kRdReady) && !old.empty() && a == old[0].addr && d == old[0].data,
           "entry 0: word 0 0x%08X A 0x%08X D 0x%08X", w0, a, d);
  // Capture again: TRIG closes segment 1 and reopens segment 0, or ARM starts a new run.
  t.bus.hold_idle = false;
  b.command(arm ? kCtlArm : kCtlTrig);
  b.idle(10);
  IW_CHECK(b.chk, !b.model.seg(0).closed && b.model.seg(1).closed == !arm,
           "after the %s: segment 0 closed %d, segment 1 closed %d", arm ? "ARM" : "TRIG",
           b.model.seg(0).closed, b.model.seg(1).closed);
  b.command(kCtlTrig);
  b.idle(10);
  t.bus.hold_idle = true;
  b.idle(10);
  const std::vector<it::Entry> fresh = b.model.seg_entries_log(0);
  IW_CHECK(b.chk, b.model.seg(0).closed && fresh.size() == 3 && old.size() == 3 &&
                      ((fresh[0].data - old[2].data) & 0xFFFFu) > 3,
           "segment 0 not closed again with 3 entries of a later window");
  t.expect_stale(12, arm ? "table cleared by ARM, segment 0 closed again"
                         : "segment 0 reopened and closed again");
  IW_CHECK(b.chk, b.read(kRdPtr) == rd_ptr(0, 1), "RD_PTR 0x%08X, expected (0, 1)",
           b.read(kRdPtr));
  // A new pointer: the new window's entries.
  auto got = b.read_segment(0);
  IW_CHECK(b.chk, got == fresh, "the new segment 0 read %zu entries, not the 3 new ones",
           got.size());
  b.command(kCtlStop);
}

// A read cut between words: word 0 of entry 0 read, then segment 0 reopened (RING). Words
// 1 and 2 still return that entry's A and D from the window ("Errors and corners"); the
// word-2 pop moves INDEX but keeps the pointer stale, so every read after it (the next
// access included) returns END alone, before and after segment 0 closes again.
void reopen_partial(Test& t) {
  Bench& b = t.b;
  const std::vector<it::Entry> old = close_segment0_ring(t, false);
  b.write(kRdPtr, rd_ptr(0, 0));
  uint32_t w0 = t.poll_word0(100, "entry 0");
  IW_CHECK(b.chk, (w0 & kRdReady) != 0, "entry 0 word 0 0x%08X without READY", w0);
  t.bus.hold_idle = false;
  b.command(kCtlTrig);
  t.idle_until([&] { return !b.model.seg(0).closed; }, 100, "segment 0 to reopen");
  b.idle(4);
  uint32_t a = b.read(kRdData), d = b.read(kRdData);
  IW_CHECK(b.chk, !old.empty() && a == old[0].addr && d == old[0].data,
           "words 1 and 2 after the reopen: A 0x%08X D 0x%08X, expected entry 0's", a, d);
  uint32_t next = b.read(kRdData);  // the access right after the pop
  IW_CHECK(b.chk, next == kRdEnd, "the read after the pop: 0x%08X, expected END alone", next);
  t.expect_stale(6, "segment 0 reopened during a read");
  b.command(kCtlTrig);
  b.idle(10);
  t.bus.hold_idle = true;
  b.idle(10);
  IW_CHECK(b.chk, b.model.seg(0).closed, "segment 0 not closed again");
  t.expect_stale(6, "segment 0 reopened during a read and closed again");
  IW_CHECK(b.chk, b.read(kRdPtr) == rd_ptr(0, 1), "RD_PTR after the pop, expected (0, 1)");
  b.read_segment(0);
  b.command(kCtlStop);
}

// A pointer written to an open segment: when that segment closes the fetch starts by
// itself; but when an ARM clears the table after the pointer was written (the pointer to
// the open segment, or to a segment never closed), the pointer is stale and the segment
// closing in the new run reads END until RD_PTR is written again.
void arm_ptr_open(Test& t) {
  Bench& b = t.b;
  Bench::Setup s;
  s.seg_log2 = 2;
  s.pre = 4;
  s.post = 4;
  t.trig.enabled = false;
  t.bus.density = 0.8;
  t.bus.p_long_gap = 0;
  b.configure(s);
  b.command(kCtlArm);
  b.idle(20);
  // Control: no clear after the pointer write, so the fetch starts by itself.
  b.write(kRdPtr, rd_ptr(0, 0));
  b.idle(3);
  IW_CHECK(b.chk, b.read(kRdData) == kRdEnd, "open segment 0: END expected");
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close");
  // END follows the close one clock late; then READY once the fetch is served.
  uint32_t w0 = 0;
  for (int i = 0; i < 20000 && b.alive() && !(w0 & kRdReady); ++i) w0 = b.read(kRdData);
  IW_CHECK(b.chk, (w0 & kRdReady) != 0, "pointer to the open segment 0: no READY once it closed");
  // Pointer to the open segment 1, then ARM: segment 1 closing in the new run is not read.
  b.write(kRdPtr, rd_ptr(1, 0));
  b.idle(3);
  b.command(kCtlArm);
  b.idle(20);
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close");
  b.idle(20);
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(1).closed; }, 20000, "segment 1 to close");
  t.expect_stale(8, "pointer to the open segment 1, then ARM");
  // Pointer to segment 3, never closed in this run, then ARM: the same.
  b.write(kRdPtr, rd_ptr(3, 0));
  b.idle(3);
  b.command(kCtlArm);
  for (int seg = 0; seg < 4 && b.alive(); ++seg) {
    b.idle(20);
    b.command(kCtlTrig);
    t.idle_until([&] { return b.model.seg(seg).closed; }, 20000, "a segment to close");
  }
  t.expect_stale(8, "pointer to segment 3 never closed, then ARM");
  b.read_segment(3);
  b.read_segment(1);
  // The ARM's step edge: RD_PTR landing on the clock before the ARM is made stale by its
  // step; RD_PTR landing on the step's own edge (the clock after the ARM) is not, and its
  // fetch starts by itself once segment 0 closes.
  b.write(kRdPtr, rd_ptr(0, 0));
  b.command(kCtlArm);
  b.idle(20);
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close");
  t.expect_stale(4, "RD_PTR on the clock before the ARM");
  b.command(kCtlArm);
  b.write(kRdPtr, rd_ptr(0, 0));
  b.idle(20);
  b.command(kCtlTrig);
  t.idle_until([&] { return b.model.seg(0).closed; }, 20000, "segment 0 to close");
  w0 = 0;
  for (int i = 0; i < 20000 && b.alive() && !(w0 & kRdReady); ++i) w0 = b.read(kRdData);
  IW_CHECK(b.chk, (w0 & kRdReady) != 0,
           "RD_PTR on the ARM's step edge: no READY once segment 0 closed");
  b.command(kCtlStop);
}

// Reopen and close timing swept across the read's state: two segments in RING, POST 1 to
// 3, the post slots of the reopening close every 1 to 3 clocks, the re-closing TRIG 0 to
// 8 clocks after the reopen, and the read at the reopen with a fetch in flight (RD_PTR
// written 0 to 4 clocks before the reopening TRIG), an entry held, word 0 read, or one
// entry read whole. The host reads RD_DATA on random clocks through it all: from the
// access edge two after the reopen every word-0 read must be END alone until RD_PTR is
// written; then the new entries read normally.
void reopen_sweep(Test& t) {
  Bench& b = t.b;
  std::set<uint64_t> slots;  // sample edges of the valid slots
  uint32_t seq = 0;
  b.bus_gen = [&](it::Inputs& in) {
    in.addr = uint32_t(b.rng.bits(32));
    in.data = uint32_t(b.rng.bits(32));
    in.ctrl = uint32_t(b.rng.bits(5));
    in.bus_valid = slots.count(b.cycle() + 1) != 0;
    if (in.bus_valid) in.data = (in.data & 0xFFFF0000u) | (seq++ & 0xFFFFu);
  };
  t.trig.enabled = false;
  auto fill = [&](uint64_t from, uint32_t n, uint64_t spacing) {
    for (uint32_t k = 0; k < n; ++k) slots.insert(from + k * spacing);
  };
  uint64_t rounds = 0, fetch_at_reopen = 0, close_within_2 = 0, both = 0, end_reads = 0;
  uint64_t reopen_edge = 0;
  bool checking = false;
  // One host clock: a read of RD_DATA on about half of the clocks, else idle; a word-0
  // read landing two or more edges after the reopen must be END alone.
  auto host_clock = [&] {
    if (!b.rng.chance(0.5)) {
      b.idle(1);
      return;
    }
    bool word0 = b.model.word() == 0;
    uint32_t v = b.read(kRdData);
    if (checking && word0 && b.cycle() >= reopen_edge + 2) {
      ++end_reads;
      IW_CHECK(b.chk, v == kRdEnd, "round %llu: word 0 0x%08X at edge %llu (reopen at %llu), "
               "expected END alone", (unsigned long long)rounds, v, (unsigned long long)b.cycle(),
               (unsigned long long)reopen_edge);
    }
  };
  for (uint32_t post = 1; post <= 3; ++post)
    for (uint64_t spacing = 1; spacing <= 3; ++spacing)
      for (uint64_t gap : {0, 1, 2, 4, 8})
        for (int read_state = 0; read_state < 4; ++read_state)
          for (uint64_t lead = 0; lead < (read_state == 0 ? 5u : 1u) && b.alive(); ++lead) {
            ++rounds;
            checking = false;
            slots.clear();
            Bench::Setup s;
            s.seg_log2 = 1;
            s.ring = true;
            s.pre = 0;
            s.post = post;
            b.configure(s);
            b.command(kCtlArm);
            uint64_t e = b.cycle() + 1;
            fill(e, post, 1);
            b.command(kCtlTrig);
            t.idle_until([&] { return b.model.seg(0).closed; }, 50, "segment 0 to close");
            b.idle(3);
            const std::vector<it::Entry> old = b.model.seg_entries_log(0);
            b.write(kRdPtr, rd_ptr(0, 0));
            if (read_state == 0) {
              b.idle(lead);
            } else if (read_state == 1) {
              t.idle_until([&] { return b.model.ready(); }, 50, "an entry held");
            } else {
              t.poll_word0(50, "entry 0");
              if (read_state == 3) {
                b.read(kRdData);
                b.read(kRdData);
                b.idle(6);
              }
            }
            // TRIG: segment 1's post slots, its close and segment 0's reopen at edge X.
            uint64_t e0 = b.cycle() + 1;
            fill(e0, post, spacing);
            reopen_edge = e0 + (post - 1) * spacing + 1;
            b.command(kCtlTrig);
            // The re-closing TRIG lands at X + gap (on X itself with gap 0); segment 0
            // closes after its post slots.
            const uint64_t trig_edge = reopen_edge + gap;
            uint64_t close_edge = 0;
            bool in_flight = false;
            while (b.alive() && (close_edge == 0 || b.cycle() < close_edge + 12)) {
              if (b.cycle() + 1 == trig_edge) {
                fill(trig_edge, post, spacing);
                close_edge = trig_edge + (post - 1) * spacing + 1;
                b.command(kCtlTrig);
              } else {
                host_clock();
              }
              if (b.cycle() == reopen_edge) {
                IW_CHECK(b.chk, !b.model.seg(0).closed && b.model.seg(1).closed,
                         "round %llu: segment 0 not reopened at edge %llu",
                         (unsigned long long)rounds, (unsigned long long)reopen_edge);
                checking = true;
                in_flight = b.model.fetch_in_flight();
              }
            }
            IW_CHECK(b.chk, b.model.seg(0).closed && b.model.seg(0).len() == post,
                     "round %llu: segment 0 not closed again with %u entries",
                     (unsigned long long)rounds, post);
            if (in_flight) ++fetch_at_reopen;
            if (close_edge - reopen_edge <= 2) ++close_within_2;
            if (in_flight && close_edge - reopen_edge <= 2) ++both;
            checking = false;
            t.expect_stale(2, "segment 0 reopened and closed again");
            const std::vector<it::Entry> fresh = b.model.seg_entries_log(0);
            auto got = b.read_segment(0);
            IW_CHECK(b.chk, got == fresh && !got.empty() && !old.empty() &&
                                got[0].data != old[0].data,
                     "round %llu: the new segment 0 read %zu entries", (unsigned long long)rounds,
                     got.size());
          }
  std::printf("MEASURE reopen_rounds=%llu fetch_in_flight_at_reopen=%llu "
              "closed_again_within_2=%llu both=%llu stale_end_reads=%llu\n",
              (unsigned long long)rounds, (unsigned long long)fetch_at_reopen,
              (unsigned long long)close_within_2, (unsigned long long)both,
              (unsigned long long)end_reads);
  IW_CHECK(b.chk, both > 0 && end_reads > rounds,
           "the sweep did not reach a reopen and close within two clocks with a fetch in flight");
}

}  // namespace

int main(int argc, char** argv) {
  Test t(argc, argv);
  std::string mode = t.b.args.str("mode", "random");
  if (mode == "random") random_runs(t);
  else if (mode == "pre_unfilled") pre_unfilled(t);
  else if (mode == "trig_in_post") trig_in_post(t);
  else if (mode == "all_full") all_full(t);
  else if (mode == "read_end") read_end(t);
  else if (mode == "commands") commands(t);
  else if (mode == "ts_saturation") ts_saturation(t);
  else if (mode == "reset") reset_in_operation(t);
  else if (mode == "read_during_capture") read_during_capture(t);
  else if (mode == "arm_during_fetch") arm_during_fetch(t);
  else if (mode == "reopen_read") reopen_read(t);
  else if (mode == "reopen_partial") reopen_partial(t);
  else if (mode == "arm_ptr_open") arm_ptr_open(t);
  else if (mode == "reopen_sweep") reopen_sweep(t);
  else t.b.chk.fail("unknown mode '%s'", mode.c_str());
  return t.b.finish();
}
