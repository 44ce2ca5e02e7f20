// Random release 2.0 watchpoint configurations through the pins: every field of every
// watchpoint (address and data value/mask, control value with ENABLE, RANGE, CHAIN,
// EXTERN, C, ADDR_MODE and ACTION, control mask, PASS) set at random over JTAG and SPI,
// and rewritten at random while the bus runs; MON_EN and DISABLE changed now and then;
// ext_halt_i pulsed at random, also while halted. The bus is biased to the programmed
// values and to both sides of the magnitude bounds. The harness compares break_o,
// freeze_o, dbgack_o, intdis_o, monitor_irq_o, trig_o and aux_addr_o with the model on
// every clock, every read's data, and the break latency of every watchpoint and
// external halt. Every halt is resumed over JTAG or SPI.
#include "../harness/iw_top_harness.h"

namespace {

using namespace iw::reg;

struct Stats {
  uint64_t fires_by_action[4] = {}, fires_by_mode[4] = {};
  uint64_t range_fires[2] = {}, chain_fires = 0, pass_decrements = 0;
  uint64_t ext_samples = 0, ext_while_halted = 0, monitor_events = 0, writes_while_running = 0;
};

}  // namespace

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_wp2_random");
  const int nwp = h.model.config().num_wp;
  const uint64_t want_cycles = h.args.num("bus_cycles", 10000);
  const double hit_bias = h.args.real("hit_bias", 0.4);
  Stats st;

  auto host_write = [&](uint32_t addr, uint32_t data) {
    if (h.rng.chance(0.5)) h.jtag_write(addr, data);
    else h.spi_write(addr, data);
  };
  auto host_read = [&](uint32_t addr) { return h.rng.chance(0.5) ? h.jtag_read(addr) : h.spi_read(addr); };

  // ---- random register values -----------------------------------------------------
  auto rand_addr_value = [&]() -> uint32_t {
    switch (h.rng.range(0, 9)) {
      case 0: return 0;
      case 1: return 0xFFFFFFFFu;
      case 2: return (uint32_t)h.rng.range(0, 3);
      case 3: return 0xFFFFFFFFu - (uint32_t)h.rng.range(0, 3);
      default: return (uint32_t)h.rng.bits(32);
    }
  };
  auto rand_addr_mask = [&]() -> uint32_t {
    uint64_t r = h.rng.range(0, 99);
    if (r < 50) return 0;
    if (r < 70) return (1u << h.rng.range(1, 12)) - 1u;  // an aligned block
    if (r < 85) return 1u << h.rng.range(0, 31);
    if (r < 90) return 0xFFFFFFFFu;
    return (uint32_t)h.rng.bits(32);
  };
  auto rand_ctrl_value = [&]() -> uint32_t {
    uint32_t v = (uint32_t)h.rng.bits(8);  // C, EXTERN, CHAIN, RANGE
    if (h.rng.chance(0.85)) v |= kWpcEnable;
    v |= addr_mode((uint32_t)h.rng.range(0, 3));
    uint64_t a = h.rng.range(0, 99);
    v |= action(a < 35 ? kActHalt : a < 55 ? kActMonitor : a < 80 ? kActTrigger : kActHaltAlways);
    if (h.rng.chance(0.1)) v |= (uint32_t)h.rng.bits(32) & ~kWpcValueBits;  // ignored bits
    return v;
  };
  auto rand_ctrl_mask = [&]() -> uint32_t {
    uint32_t m = 0x3Fu & ~(h.rng.chance(0.5) ? (1u << h.rng.range(0, 5)) : 0u);
    if (h.rng.chance(0.2)) m = (uint32_t)h.rng.bits(6);
    if (h.rng.chance(0.5)) m |= kWpcRange;  // else RANGE compared
    if (h.rng.chance(0.5)) m |= kWpcChain;  // else CHAIN compared
    if (h.rng.chance(0.1)) m |= (uint32_t)h.rng.bits(32) & ~kWpcMaskBits;
    return m;
  };
  auto rand_pass = [&]() -> uint32_t {
    uint64_t r = h.rng.range(0, 99);
    if (r < 60) return 0;
    if (r < 90) return (uint32_t)h.rng.range(1, 3);
    if (r < 97) return (uint32_t)h.rng.range(4, 20);
    return (uint32_t)h.rng.bits(32);  // bits 31:16 ignored
  };
  auto rand_reg = [&](int index) -> uint32_t {
    switch (index) {
      case kAddrValue: return rand_addr_value();
      case kAddrMask: return rand_addr_mask();
      case kDataValue: return (uint32_t)h.rng.bits(32);
      case kDataMask: return h.rng.chance(0.6) ? 0xFFFFFFFFu : h.rng.chance(0.3) ? 0u : (uint32_t)h.rng.bits(32);
      case kCtrlValue: return rand_ctrl_value();
      case kCtrlMask: return rand_ctrl_mask();
      default: return rand_pass();
    }
  };
  auto set_wp = [&](int n, uint32_t av, uint32_t cv, uint32_t cm) {
    host_write(wp(n, kCtrlValue), 0);
    host_write(wp(n, kAddrValue), av);
    host_write(wp(n, kAddrMask), h.rng.chance(0.7) ? 0u : (1u << h.rng.range(1, 6)) - 1u);
    host_write(wp(n, kDataMask), 0xFFFFFFFFu);
    host_write(wp(n, kCtrlMask), cm);
    host_write(wp(n, kPass), h.rng.chance(0.7) ? 0u : (uint32_t)h.rng.range(1, 3));
    host_write(wp(n, kCtrlValue), cv);
  };
  // A neighbour pair set up as the specification's examples, with random bounds and
  // actions: a range (or an exclusion) from n+1's "< hi" and n's ">= lo", or "B only
  // after A" with A on n+1.
  auto structured_pair = [&](int n) {
    uint32_t lo = (uint32_t)h.rng.bits(32) & 0xFFFFF000u, hi = lo + (uint32_t)h.rng.range(16, 4000);
    uint32_t act_n = (uint32_t)h.rng.range(0, 3);
    if (h.rng.chance(0.5)) {
      set_wp(n + 1, hi, kWpcEnable | addr_mode(kModeLt) | action(h.rng.chance(0.7) ? kActTrigger : (uint32_t)h.rng.range(0, 3)), 0xFF);
      set_wp(n, lo, kWpcEnable | addr_mode(kModeGe) | action(act_n) | (h.rng.chance(0.7) ? kWpcRange : 0u), 0x7F);
    } else {
      set_wp(n + 1, lo, kWpcEnable | action(h.rng.chance(0.7) ? kActTrigger : kActMonitor), 0xFF);
      set_wp(n, hi, kWpcEnable | kWpcChain | action(act_n), 0xBF);
    }
  };
  auto configure_all = [&]() {
    for (int n = 0; n < nwp; ++n) {
      host_write(wp(n, kCtrlValue), 0);
      for (int i : {kAddrValue, kAddrMask, kDataValue, kDataMask, kCtrlMask, kPass}) host_write(wp(n, i), rand_reg(i));
      host_write(wp(n, kCtrlValue), rand_ctrl_value());
    }
    for (int n = 0; n + 1 < nwp; ++n)
      if (h.rng.chance(0.5)) structured_pair(n);
  };
  uint32_t ctrl_bits = 0;  // MON_EN and DISABLE as last written
  auto rand_ctrl = [&]() {
    ctrl_bits = (h.rng.chance(0.3) ? kCtrlMonEn : 0u) | (h.rng.chance(0.08) ? kCtrlDisable : 0u);
    if (h.rng.chance(0.2)) ctrl_bits |= kCtrlIntdis;
    return ctrl_bits;
  };

  // ---- the bus ----------------------------------------------------------------------
  // An address near watchpoint n's bound: on either side of V with masked bits cleared,
  // the masked bits then random.
  auto near_bound = [&](int n) -> uint32_t {
    uint32_t v = h.model.peek(wp(n, kAddrValue)), m = h.model.peek(wp(n, kAddrMask));
    uint32_t base = v & ~m;
    uint32_t a;
    switch (h.rng.range(0, 5)) {
      case 0: a = base - 1u; break;
      case 1: a = base; break;
      case 2: a = base + 1u; break;
      case 3: a = base + (uint32_t)h.rng.range(2, 1000); break;
      case 4: a = base - (uint32_t)h.rng.range(2, 1000); break;
      default: a = (uint32_t)h.rng.bits(32); break;
    }
    if (h.rng.chance(0.2)) a ^= 1u << h.rng.range(0, 31);
    return (a & ~m) | ((uint32_t)h.rng.bits(32) & m);
  };
  // The sequencer runs in bursts (75% of the clocks carry a cycle) between long quiet
  // stretches (1%), so that the run's 10,000 cycles meet many configurations: the hosts
  // rewrite registers in both phases.
  uint64_t sent = 0, last_sent_cycle = 0, phase_end = 0;
  bool burst = false;
  int ext_left = 0;
  h.bus_gen = [&](iw::BusPins& b) {
    if (h.cycle() >= phase_end) {
      burst = !burst;
      phase_end = h.cycle() + (burst ? h.rng.range(30, 150) : h.rng.range(500, 3000));
    }
    // ext_halt_i: short pulses, whatever the halt state.
    if (ext_left > 0) --ext_left;
    else if (h.rng.chance(0.0004)) ext_left = (int)h.rng.range(1, 3);
    b.ext_halt = ext_left > 0;
    b.addr = (uint32_t)h.rng.bits(32);
    b.data = (uint32_t)h.rng.bits(32);
    b.ctrl = (uint32_t)h.rng.bits(5);
    b.ext = (uint32_t)h.rng.bits(3);
    b.valid = false;
    if (h.dut()->break_o || sent >= want_cycles) return;  // the sequencer is stalled
    if (!h.rng.chance(burst ? 0.75 : 0.01)) return;
    b.valid = true;
    ++sent;
    last_sent_cycle = h.cycle();
    if (!h.rng.chance(hit_bias)) return;
    int n = (int)h.rng.range(0, nwp - 1);
    // A watchpoint that waits on its neighbour's chain latch: mostly aim at the
    // neighbour first, so that sequences happen.
    if (n + 1 < nwp && !(h.model.peek(wp(n, kCtrlMask)) & kWpcChain) &&
        (h.model.peek(wp(n, kCtrlValue)) & kWpcChain) && !h.model.chain_latch(n + 1) && h.rng.chance(0.7))
      n = n + 1;
    uint32_t cm = h.model.peek(wp(n, kCtrlMask)), cv = h.model.peek(wp(n, kCtrlValue));
    // A RANGE-compared watchpoint: half of the time the partner's bound instead.
    if (n + 1 < nwp && !(cm & kWpcRange) && h.rng.chance(0.5)) b.addr = near_bound(n + 1);
    else b.addr = near_bound(n);
    uint32_t dm = h.model.peek(wp(n, kDataMask));
    if (h.rng.chance(0.85)) b.data = (h.model.peek(wp(n, kDataValue)) & ~dm) | (b.data & dm);
    if (h.rng.chance(0.85)) {
      uint32_t c = ((cv & kWpcCmpMask) & ~cm) | ((uint32_t)h.rng.bits(6) & cm);
      b.ctrl = c & 31;
      b.ext = (b.ext & ~(1u << n)) | (((c >> 5) & 1u) << n);
    }
  };

  // ---- per-clock figures, from the model's view of each edge -------------------------
  uint32_t pass_before[3] = {};
  bool halted_before = false;
  h.on_cycle = [&]() {
    const iw::HaltEdge& e = h.model.last_edge();
    for (int n = 0; n < nwp; ++n) {
      const iw::WpUnitModel& u = h.model.wpu(n);
      if ((e.fired >> n) & 1u) {
        ++st.fires_by_action[u.action()];
        ++st.fires_by_mode[u.addr_mode()];
        uint32_t cm = u.read(kCtrlMask), cv = u.read(kCtrlValue);
        if (n + 1 < nwp && !(cm & kWpcRange)) ++st.range_fires[(cv & kWpcRange) ? 1 : 0];
        if (n + 1 < nwp && !(cm & kWpcChain) && (cv & kWpcChain)) ++st.chain_fires;
      }
      if (u.pass() + 1 == pass_before[n]) ++st.pass_decrements;
      pass_before[n] = u.pass();
    }
    if (e.hit & (h.model.peek(kCause) >> kCauseMonLsb)) ++st.monitor_events;
    if (h.model.sample_ext_halt()) {
      ++st.ext_samples;
      if (h.model.halted() && halted_before) ++st.ext_while_halted;
    }
    halted_before = h.model.halted();
  };

  // ---- the run ------------------------------------------------------------------------
  h.jtag_init();
  host_write(kCtrl, 0);
  configure_all();
  uint64_t halts = 0, resumes = 0, reconfigs = 0, reads = 0;
  auto bus_done = [&] { return sent >= want_cycles && h.cycle() > last_sent_cycle + 4; };
  while (h.alive() && !bus_done()) {
    uint64_t chunk = h.rng.range(10, 300);
    uint64_t until = h.cycle() + chunk;
    h.run_until([&] { return h.dut()->break_o || bus_done() || h.cycle() >= until; }, 2000000, "a halt");
    if (h.dut()->break_o) {
      ++halts;
      h.run_cycles(h.rng.range(2, 20));
      if (h.rng.chance(0.3)) {
        for (uint32_t a : {kCause, kHitCtrl, kHitAddr, kStatus}) host_read(a);
        reads += 4;
      }
      if (h.rng.chance(0.2)) host_write(kCtrl, rand_ctrl());
      else host_write(kCtrl, ctrl_bits);  // DBGRQ 0, the mode bits kept
      host_write(kCause, 0xFFFFFFFFu);
      ++resumes;
      continue;
    }
    uint64_t r = h.rng.range(0, 99);
    if (r < 45) {
      // One register of one watchpoint rewritten with the bus running.
      int n = (int)h.rng.range(0, nwp - 1);
      int i = h.rng.chance(0.3) ? (int)kCtrlValue : (int)h.rng.range(0, 6);
      host_write(wp(n, i), rand_reg(i));
      ++reconfigs;
      ++st.writes_while_running;
    } else if (r < 55) {
      host_write(kCtrl, rand_ctrl());
    } else if (r < 65) {
      host_write(kCause, h.rng.chance(0.5) ? 0xFFFFFFFFu : (uint32_t)h.rng.bits(11));  // MON bits
    } else if (r < 75) {
      int n = (int)h.rng.range(0, nwp - 1);
      host_read(wp(n, h.rng.chance(0.6) ? kPass : (int)h.rng.range(0, 5)));
      ++reads;
    } else if (r < 80) {
      configure_all();
    }
  }
  // Quiet at the end: watchpoints off, halts resumed.
  ext_left = 0;
  for (int n = 0; n < nwp; ++n) host_write(wp(n, kCtrlValue), 0);
  host_write(kCtrl, 0);
  host_write(kCause, 0xFFFFFFFFu);
  h.run_cycles(20);

  IW_CHECK(h.chk, sent >= want_cycles, "only %llu bus cycles sent", (unsigned long long)sent);
  std::printf("MEASURE bus_cycles=%llu halts=%llu resumes=%llu reconfigs=%llu reads=%llu\n",
              (unsigned long long)sent, (unsigned long long)halts, (unsigned long long)resumes,
              (unsigned long long)reconfigs, (unsigned long long)reads);
  std::printf("MEASURE fires_by_action=%llu/%llu/%llu/%llu fires_by_addr_mode=%llu/%llu/%llu/%llu\n",
              (unsigned long long)st.fires_by_action[0], (unsigned long long)st.fires_by_action[1],
              (unsigned long long)st.fires_by_action[2], (unsigned long long)st.fires_by_action[3],
              (unsigned long long)st.fires_by_mode[0], (unsigned long long)st.fires_by_mode[1],
              (unsigned long long)st.fires_by_mode[2], (unsigned long long)st.fires_by_mode[3]);
  std::printf("MEASURE range_fires_value0=%llu range_fires_value1=%llu chain_fires=%llu pass_decrements=%llu\n",
              (unsigned long long)st.range_fires[0], (unsigned long long)st.range_fires[1],
              (unsigned long long)st.chain_fires, (unsigned long long)st.pass_decrements);
  std::printf("MEASURE ext_samples=%llu ext_while_halted=%llu monitor_events=%llu\n",
              (unsigned long long)st.ext_samples, (unsigned long long)st.ext_while_halted,
              (unsigned long long)st.monitor_events);
  // What a run of this length must have exercised: halts, each action and each address
  // mode fired, pass counts moved, external halts; with neighbours, RANGE and CHAIN.
  IW_CHECK(h.chk, halts >= 10, "only %llu halts", (unsigned long long)halts);
  for (int a = 0; a < 4; ++a)
    IW_CHECK(h.chk, st.fires_by_action[a] > 0, "no fire with ACTION %d", a);
  for (int m = 0; m < 4; ++m)
    IW_CHECK(h.chk, st.fires_by_mode[m] > 0, "no fire with ADDR_MODE %d", m);
  IW_CHECK(h.chk, st.pass_decrements > 0, "no PASS decrement");
  IW_CHECK(h.chk, st.ext_samples > 0, "no ext_halt_i sample");
  if (nwp > 1) {
    IW_CHECK(h.chk, st.range_fires[0] > 0 && st.range_fires[1] > 0, "RANGE-compared fires %llu/%llu",
             (unsigned long long)st.range_fires[0], (unsigned long long)st.range_fires[1]);
    IW_CHECK(h.chk, st.chain_fires > 0, "no fire with CHAIN value 1 compared");
  }
  return h.finish();
}
