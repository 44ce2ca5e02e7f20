// Capture and readout logic of imp_trace against the reference model, clock by clock:
// random register traffic on every clock (command strobes in any mix, legal and illegal
// configurations written at any time, W1C writes, pointer writes, window reads and
// reads of every address), random bus slots with gaps past the timestamp's MAX, random
// trigger sources and resets. reg_rdata_o is compared on every clock, reads, writes and
// idle clocks alike, with the model's read of the address presented.
#include <cstdio>

#include "Vimp_trace.h"
#include "it_bench.h"

namespace {

using namespace it::reg;
using Bench = itb::Bench<Vimp_trace>;

uint32_t random_addr(iw::Rng& rng) {
  static const uint32_t interesting[] = {kControl, kConfig,  kStatus, kPre,   kPost,
                                         kTrigSel, kQualCtrl, kQualAddr, kQualAddrMask,
                                         kId,      kRdPtr,  kRdData};
  uint64_t r = rng.range(0, 99);
  if (r < 50) return interesting[rng.range(0, sizeof interesting / sizeof interesting[0] - 1)];
  if (r < 80) return kSegBase + uint32_t(rng.range(0, 31));
  return uint32_t(rng.bits(8));
}

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv, "trace_regs");
  itb::BusTraffic bus(b.rng, b.model.ts_max());
  itb::TrigTraffic trig(b.rng);
  trig.rate = b.args.real("trig_rate", 0.01);
  bus.p_long_gap = b.args.real("p_long_gap", 0.05);
  b.bus_gen = [&](it::Inputs& in) { bus(in); };
  b.trig_gen = [&](it::Inputs& in) { trig(in); };
  const uint64_t cycles = b.args.num("cycles", 200000);
  const double rst_rate = b.args.real("rst_rate", 0.0);
  const double cmd_rate = b.args.real("cmd_rate", 0.02);
  const int seg_log2_max = [] {
    int k = 0;
    while ((1 << k) < IT_SEG_MAX) ++k;
    return k;
  }();
  // Qualifier settings track the bus: a slot's address and C come from a small pool
  // around the programmed value, so that both outcomes happen.
  uint32_t qual_addr = uint32_t(b.rng.bits(32));
  bus.addr_base = qual_addr;
  bus.addr_rand_mask = 0x3u;

  // With +pin_quiet, PIN changes only inside quiet windows: the bus idle, no register
  // access and every other source steady from 4 clocks before the change to 12 after.
  // There a trigger one slot later (the synchronizer resolving late under
  // +iw_sync_jitter, "Trigger" and "Bus sample and capture pipeline") leaves the same
  // state by the window's end, so the model's nominal latency still predicts every
  // access. Such a run checks that the PIN trigger lands inside the window, not its
  // exact slot; the runs without the plusarg check the exact slot. Under the plusarg,
  // each idle clock of the window from the change on must show the read of the nominal
  // landing or of the landing one clock late, the same one all through the window.
  const bool pin_quiet = b.args.num("pin_quiet", 0) != 0;
  const bool pin_jitter = b.args.has("iw_sync_jitter");
  uint64_t quiet_windows = 0;
  trig.pin_random = !pin_quiet;
  while (b.alive() && b.cycle() < cycles) {
    if (pin_quiet && b.rng.chance(0.01)) {
      bus.hold_idle = true;
      trig.hold = true;
      b.idle(4);
      if (pin_jitter) b.pin_window_begin();
      trig.toggle_pin();
      b.idle(13);
      if (pin_jitter) b.pin_window_end();
      bus.hold_idle = false;
      trig.hold = false;
      ++quiet_windows;
      continue;
    }
    if (rst_rate > 0 && b.rng.chance(rst_rate)) {
      b.set_reset(false);
      b.idle(b.rng.range(1, 3));
      b.set_reset(true);
      b.idle(3);
      continue;
    }
    uint64_t r = b.rng.range(0, 999);
    if (r < 300) {
      b.idle(1);
    } else if (r < 550) {
      b.read(random_addr(b.rng));
    } else if (r < 700) {
      b.read(kRdData);
    } else if (r < 700 + uint64_t(cmd_rate * 1000)) {
      // Command strobes: one bit mostly, several at times, all four rarely.
      uint32_t bits = 1u << b.rng.range(0, 3);
      if (b.rng.chance(0.15)) bits |= uint32_t(b.rng.bits(4));
      if (b.rng.chance(0.1)) bits |= uint32_t(b.rng.bits(32)) & ~0xFu;  // reserved bits
      b.write(kControl, bits);
    } else if (r < 760) {
      int k = int(b.rng.range(0, uint64_t(seg_log2_max)));
      if (b.rng.chance(0.05)) k = int(b.rng.range(0, 15));
      bool ring = b.rng.chance(0.4);
      b.write(kConfig, uint32_t(k) | (ring ? kCfgRing : 0) |
                           (b.rng.chance(0.2) ? uint32_t(b.rng.bits(32)) & ~0x10Fu : 0));
    } else if (r < 800) {
      uint32_t len = uint32_t(IT_DEPTH);
      uint32_t v = b.rng.chance(0.8) ? uint32_t(b.rng.range(0, len / 2 + 2))
                                     : uint32_t(b.rng.bits(32));
      b.write(b.rng.chance(0.5) ? kPre : kPost, v);
    } else if (r < 820) {
      b.write(kTrigSel, uint32_t(b.rng.bits(32)));
    } else if (r < 850) {
      uint32_t v = uint32_t(b.rng.bits(32));
      if (b.rng.chance(0.5)) v |= kQualAll;
      b.write(kQualCtrl, v);
    } else if (r < 860) {
      b.write(kQualAddr, b.rng.chance(0.8) ? qual_addr : uint32_t(b.rng.bits(32)));
    } else if (r < 870) {
      b.write(kQualAddrMask, b.rng.chance(0.5) ? 0x1u : uint32_t(b.rng.bits(32)));
    } else if (r < 920) {
      int seg = b.rng.chance(0.9) ? int(b.rng.range(0, IT_SEG_MAX - 1)) : int(b.rng.range(0, 15));
      uint32_t index = b.rng.chance(0.8) ? uint32_t(b.rng.range(0, 4))
                                         : uint32_t(b.rng.range(0, uint64_t(IT_DEPTH) + 2));
      b.write(kRdPtr, rd_ptr(seg, index) | (b.rng.chance(0.1) ? 0x00F00000u : 0));
    } else if (r < 950) {
      b.write(kStatus, uint32_t(b.rng.bits(32)));
    } else if (r < 960) {
      // Writes to read-only and reserved addresses are ignored.
      uint32_t ro[] = {kId, kRdData, kSegBase + uint32_t(b.rng.range(0, 31)),
                       uint32_t(b.rng.range(0x12, 0x3F))};
      b.write(ro[b.rng.range(0, 3)], uint32_t(b.rng.bits(32)));
    } else if (r < 965) {
      // A whole closed segment through the window, with capture going on.
      for (int seg = 0; seg < IT_SEG_MAX; ++seg)
        if (b.model.seg(seg).closed && b.rng.chance(0.5) &&
            (seg != b.model.cur_seg() ||
             (b.model.state() != it::kPre && b.model.state() != it::kPost))) {
          b.read_segment(seg, 100000);
          break;
        }
    } else {
      bus.every_clock = b.rng.chance(0.3);
      b.idle(b.rng.range(1, 40));
      bus.every_clock = false;
    }
  }
  if (pin_quiet) {
    std::printf("MEASURE pin_quiet_windows=%llu\n", (unsigned long long)quiet_windows);
    if (pin_jitter)
      std::printf("MEASURE pin_windows=%llu pin_windows_late=%llu\n",
                  (unsigned long long)b.pin_windows(), (unsigned long long)b.pin_windows_late());
    IW_CHECK(b.chk, quiet_windows > 0 && b.model.cover(it::kCovSrcPin) > 0,
             "no PIN trigger in a quiet window");
  }
  return b.finish();
}
