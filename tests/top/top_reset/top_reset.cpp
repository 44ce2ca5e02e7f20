// System reset mid-traffic: rst_ni asserted, asynchronously to every clock, while JTAG
// scans, SPI frames and bus cycles run, at moments chosen to catch a JTAG request just
// launched with an SPI frame mid-shift, an SPI frame just ended (commit pending) with a
// JTAG scan running, both hosts mid-shift, and the next SPI frame's CS_n fall inside the
// reset with all its bits after the release. By the specification the system side and
// both channel halves reset and a request in flight is dropped, never repeated: the
// harness clears its expectations at the assertion, so a dropped record executed after
// the release, a repeat or a torn record fails, and an SPI frame in progress at the
// reset or at its release must be dropped with SPI_FRAME. Watchpoints come out disabled:
// the bus keeps presenting the cycle watchpoint 0 was armed for, and no halt may follow
// until it is armed again.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_reset");
  using namespace iw::reg;
  const int rounds = (int)h.args.num("resets", 12);

  uint32_t armed_addr = 0;
  bool armed = false;
  h.bus_gen = [&](iw::BusPins& b) {
    h.random_bus(b);
    if (armed && b.valid && h.rng.chance(0.25)) b.addr = armed_addr;
  };

  // Random traffic: watchpoint registers, resumes (ones to the cause), control and
  // status writes, and reads of any address. Writes carry random data, so that every
  // record in flight is distinct.
  auto random_access = [&](bool& write, uint32_t& addr, uint32_t& data) {
    uint64_t r = h.rng.range(0, 99);
    data = (uint32_t)h.rng.bits(32);
    write = true;
    if (r < 30) {
      addr = wp((int)h.rng.range(0, 1), (int)h.rng.range(0, 5));
    } else if (r < 42) {
      addr = kCause;
      data |= 0xF;
    } else if (r < 50) {
      addr = kCtrl;
    } else if (r < 55) {
      addr = kStatus;
    } else {
      write = false;
      addr = (uint32_t)h.rng.range(0, 31);
      data = 0;
    }
  };
  auto queue_traffic = [&](int jtag_frames, int spi_frames) {
    bool write;
    uint32_t addr, data;
    for (int i = 0; i < jtag_frames; ++i) {
      random_access(write, addr, data);
      h.jtag_frame(write, addr, data, (int)h.rng.range(1, 6));
    }
    for (int i = 0; i < spi_frames; ++i) {
      random_access(write, addr, data);
      h.spi_frame(write, addr, data);
    }
  };

  // The reset trigger for this round, checked after every clock.
  int trigger = -1;
  bool fired = false;
  int spi_before = -1;  // trigger 3: the frame whose CS_n rise starts the reset
  h.on_cycle = [&]() {
    if (trigger < 0 || fired || h.in_reset()) return;
    int active = h.spi.active();
    bool spi_room = active >= 0 && h.spi.frame(active).mosi.size() >= h.spi.edges_in_frame() + 8;
    bool go = false;
    switch (trigger) {
      case 0:  // a JTAG request just launched, an SPI frame mid-shift
        go = h.cycle() == h.last_jtag_update_cyc + 1 && spi_room;
        break;
      case 1:  // an SPI frame just ended, its commit pending; a JTAG scan running
        go = h.cycle() == h.last_spi_rise_cyc + 1 && !h.jtag.idle();
        break;
      case 2:  // both hosts mid-shift
        go = spi_room && h.jtag.state() == iw::tap::kShiftDr && h.rng.chance(0.05);
        break;
      default:  // the frame after spi_before falls 60 ns after its rise, inside the reset
        if (spi_before >= 0 && h.spi.frame(spi_before).done &&
            h.cycle() == h.last_spi_rise_cyc + 1) {
          fired = true;
          uint64_t since = h.sched.now() - h.spi.frame(spi_before).cs_rise_ps;
          // Asserted 40 ns after the rise, released 75 ns after it: before the next
          // frame's first SCLK edge at 100 ns.
          h.reset_pulse(40000 - since, 35000);
        }
        return;
    }
    if (!go) return;
    fired = true;
    // Asserted mostly before the access that is 3 or 4 clocks away, sometimes after it;
    // held well short of the frame's remaining 8 bits, so that CS_n rises after release.
    h.reset_pulse(h.rng.range(0, trigger == 0 ? 4000 : 7000), h.rng.range(2000, 80000));
  };

  h.jtag_init();
  for (int round = 0; round < rounds && h.alive(); ++round) {
    // Arm watchpoint 0 for one address (any data, control and EXTERN) over one host.
    bool over_spi = round % 2 == 1;
    auto wr = [&](uint32_t addr, uint32_t data) {
      if (over_spi)
        h.spi_write(addr, data);
      else
        h.jtag_write(addr, data);
    };
    trigger = -1;
    wr(kCtrl, 0);
    wr(kCause, 0xFFFFFFFFu);
    armed_addr = (uint32_t)h.rng.bits(32);
    wr(wp(0, kAddrValue), armed_addr);
    wr(wp(0, kAddrMask), 0);
    wr(wp(0, kDataMask), 0xFFFFFFFFu);
    wr(wp(0, kCtrlMask), 0x3F);
    wr(wp(0, kCtrlValue), kWpcEnable);
    armed = true;

    trigger = round % 4;
    fired = false;
    spi_before = -1;
    if (trigger == 3) {
      // JTAG traffic, one SPI frame, and a frame 60 ns after it with a 40 ns lead.
      queue_traffic(6, 0);
      spi_before = h.spi_frame(true, wp(1, kDataValue), (uint32_t)h.rng.bits(32));
      iw::SpiDriver::Timing late = h.spi_timing();
      late.gap_ps = 60000;
      late.lead_ps = 40000;
      h.spi.send_word(iwtop::record(true, wp(1, kAddrValue), (uint32_t)h.rng.bits(32)), 40, late);
    }
    for (int burst = 0; burst < 40 && !fired && h.alive(); ++burst) {
      queue_traffic(6, 4);
      h.run_until([&] { return fired || (h.jtag.idle() && h.spi.idle()); }, 400000, "traffic");
    }
    IW_CHECK(h.chk, fired, "round %d: reset trigger %d never met", round, trigger);
    trigger = -1;
    // Traffic goes on through the reset and after the release.
    queue_traffic(4, 3);
    h.run_until([&] { return h.jtag.idle() && h.spi.idle(); }, 400000, "traffic");
    h.wait_jtag();
    h.wait_spi();
    // Every watchpoint register, over both hosts (the harness compares the reads with
    // the model, which was reset and then saw every access after the release).
    for (int n = 0; n < 2; ++n)
      for (int index = 0; index < 6; ++index) {
        h.jtag_read(wp(n, index));
        h.spi_read(wp(n, index));
      }
    h.jtag_read(kStatus);
    h.spi_read(kCause);
  }
  h.run_cycles(20);

  // Coverage of the rule: resets that found requests of both hosts in flight.
  int both = 0, jtag_only = 0, spi_only = 0;
  for (const auto& r : h.reset_log) {
    if (r.jtag_in_flight && r.spi_in_flight) ++both;
    else if (r.jtag_in_flight) ++jtag_only;
    else if (r.spi_in_flight) ++spi_only;
  }
  IW_CHECK(h.chk, (int)h.reset_log.size() == rounds, "%zu resets, expected %d", h.reset_log.size(),
           rounds);
  IW_CHECK(h.chk, both > 0, "no reset found a JTAG request and an SPI frame in flight together");
  std::printf("MEASURE resets_jtag_and_spi_in_flight=%d jtag_only=%d spi_only=%d\n", both,
              jtag_only, spi_only);
  std::printf("MEASURE jtag_updates_dropped_in_channel_reset=%llu\n",
              (unsigned long long)h.jtag_updates_in_reset);
  return h.finish();
}
