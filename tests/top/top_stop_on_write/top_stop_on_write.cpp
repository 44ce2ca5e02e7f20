// Stop on a write to one bank address with nOPC = 1 (the specification's example):
// watchpoint 0 armed over JTAG with address mask 0, data mask all ones, control value
// 0x109 and mask 0xF6. Random bus cycles biased to hit and to near misses; the halts
// must agree with the model on every clock, break_o must rise exactly one clock after
// the edge that sampled the hitting cycle, the bus stalls while halted, and each halt
// is resumed over JTAG (DBGRQ 0, ones to the cause).
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_stop_on_write");
  using namespace iw::reg;
  const uint64_t want_cycles = h.args.num("bus_cycles", 10000);
  const uint32_t bank_addr = (uint32_t)h.rng.bits(32);
  const uint32_t ctrl_value = 0x109, ctrl_mask = 0xF6;

  // The bus idles while the watchpoint is armed and read back.
  h.bus_gen = [](iw::BusPins& b) { b.valid = false; };
  h.jtag_init();
  h.jtag_write(wp(0, kAddrValue), bank_addr);
  h.jtag_write(wp(0, kAddrMask), 0);
  h.jtag_write(wp(0, kDataValue), (uint32_t)h.rng.bits(32));
  h.jtag_write(wp(0, kDataMask), 0xFFFFFFFFu);
  h.jtag_write(wp(0, kCtrlMask), ctrl_mask);
  h.jtag_write(wp(0, kCtrlValue), ctrl_value);
  IW_CHECK(h.chk, h.jtag_read(wp(0, kAddrValue)) == bank_addr, "address value read-back");
  IW_CHECK(h.chk, h.jtag_read(wp(0, kCtrlValue)) == ctrl_value, "control value read-back");
  IW_CHECK(h.chk, h.jtag_read(wp(0, kCtrlMask)) == ctrl_mask, "control mask read-back");

  // The specification's rule for this set-up, written out: the address equals the bank
  // address, nRW (C[0]) = 1 and nOPC (C[3]) = 1; data, MAS, nTRANS, EXTERN,
  // RANGE and CHAIN ignored.
  auto rule_hit = [&](const iw::BusPins& p) {
    return p.valid && p.addr == bank_addr && (p.ctrl & 0x1) && (p.ctrl & 0x8);
  };

  uint64_t sent = 0, hits_sent = 0, last_sent_cycle = 0;
  h.bus_gen = [&](iw::BusPins& b) {
    b.data = (uint32_t)h.rng.bits(32);
    b.ext = (uint32_t)h.rng.bits(3);
    b.ctrl = (uint32_t)h.rng.bits(5);
    b.addr = (uint32_t)h.rng.bits(32);
    b.valid = false;
    if (h.dut()->break_o || sent >= want_cycles) return;  // the sequencer is stalled
    if (!h.rng.chance(0.8)) return;
    b.valid = true;
    ++sent;
    last_sent_cycle = h.cycle();
    uint64_t r = h.rng.range(0, 999);
    if (r < 25) {  // a hit
      b.addr = bank_addr;
      b.ctrl |= 0x9;
    } else if (r < 100) {  // near misses: one address bit, nRW or nOPC wrong
      b.addr = bank_addr;
      b.ctrl |= 0x9;
      switch (h.rng.range(0, 2)) {
        case 0: b.addr ^= 1u << h.rng.range(0, 31); break;
        case 1: b.ctrl &= ~0x1u; break;
        default: b.ctrl &= ~0x8u; break;
      }
    } else if (r < 200) {
      b.addr = bank_addr;
    }
    if (rule_hit(b)) ++hits_sent;
  };

  // Break latency, from the specification's rule: a cycle that hits while not halted,
  // sampled at edge N, has break_o high after N+1; break_o never rises otherwise.
  // on_cycle runs after the model compare of edge N and before the next bus cycle is
  // driven, so h.bus is the cycle sampled at N and break_o is as after N.
  bool hit_pending = false;
  uint64_t hit_edge = 0;
  bool prev_break = false;
  int latency_max = 0;
  uint64_t halts_seen = 0;
  bool seen_low = false;
  h.on_cycle = [&]() {
    bool brk = h.dut()->break_o;
    if (!brk) seen_low = true;
    uint64_t now = h.cycle();
    if (brk && !prev_break) {
      ++halts_seen;
      if (!hit_pending) {
        h.chk.fail("break_o rose with no hitting cycle sampled before");
      } else {
        int latency = (int)(now - hit_edge);
        latency_max = std::max(latency_max, latency);
        IW_CHECK(h.chk, latency == 1, "break latency %d clocks", latency);
      }
      hit_pending = false;
    } else if (hit_pending && now - hit_edge > 8) {
      h.chk.fail("a hitting cycle sampled at edge %llu did not halt", (unsigned long long)hit_edge);
      hit_pending = false;
    }
    if (!brk && !hit_pending && rule_hit(h.bus)) {
      hit_pending = true;
      hit_edge = now;
    }
    prev_break = brk;
  };

  uint64_t halts = 0;
  // Until the bus has sent its cycles and the last one has passed the compare: it may
  // still halt.
  auto bus_done = [&] { return sent >= want_cycles && h.cycle() > last_sent_cycle + 3; };
  while (h.alive()) {
    h.run_until([&] { return h.dut()->break_o || bus_done(); }, 2000000, "a halt");
    if (!h.dut()->break_o) break;
    ++halts;
    // The bus stalls while halted.
    uint64_t stall = h.rng.range(3, 30);
    uint64_t sent_at_halt = sent;
    h.run_cycles(stall);
    IW_CHECK(h.chk, h.dut()->break_o && h.dut()->freeze_o, "halt not held while stalled");
    IW_CHECK(h.chk, sent == sent_at_halt, "bus cycles sent while halted");
    uint32_t cause = h.jtag_read(kCause);
    IW_CHECK(h.chk, cause == (1u << kCauseWpLsb), "halt cause 0x%08X, expected WP0", cause);
    if (halts % 8 == 1) {
      uint32_t hit_addr = h.jtag_read(kHitAddr);
      uint32_t hit_ctrl = h.jtag_read(kHitCtrl);
      IW_CHECK(h.chk, hit_addr == bank_addr, "hit capture address 0x%08X", hit_addr);
      IW_CHECK(h.chk, (hit_ctrl >> kHitValidBit) & 1, "hit capture not VALID");
      IW_CHECK(h.chk, ((hit_ctrl >> kHitWpLsb) & 7) == 1, "hit capture watchpoints 0x%X",
               (hit_ctrl >> kHitWpLsb) & 7);
      IW_CHECK(h.chk, (hit_ctrl & 0x9) == 0x9, "hit capture control 0x%X", hit_ctrl & 31);
    }
    h.jtag_write(kCtrl, 0);
    seen_low = false;
    h.jtag_write(kCause, 0xFFFFFFFFu);
    // The bus runs again at once, so a new hit may already have halted it.
    IW_CHECK(h.chk, seen_low, "break_o never fell after the resume");
  }
  h.run_cycles(20);
  IW_CHECK(h.chk, sent >= want_cycles, "only %llu bus cycles sent", (unsigned long long)sent);
  IW_CHECK(h.chk, halts > 0 && halts == halts_seen, "halts %llu, break_o rises %llu",
           (unsigned long long)halts, (unsigned long long)halts_seen);
  std::printf("MEASURE bus_cycles=%llu hits_sent=%llu halts=%llu\n", (unsigned long long)sent,
              (unsigned long long)hits_sent, (unsigned long long)halts);
  std::printf("MEASURE break_latency_max=%d\n", latency_max);
  return h.finish();
}
