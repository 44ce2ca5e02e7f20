// Debug request over JTAG and over SPI: dbgack_o must rise within 4 system clocks of the
// Update-DR fall or CS_n rise that carries the control write setting DBGRQ (in halt and
// in monitor mode); the cause then reads REQ, which stays set while DBGRQ is 1 even
// against a write of ones; resume with DBGRQ 0 and ones to the cause. A random bus
// runs throughout (no watchpoint enabled).
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_dbgrq");
  using namespace iw::reg;
  const uint64_t iterations = h.args.num("iterations", 24);
  int ack_worst = 0;

  h.jtag_init();
  for (uint64_t i = 0; i < iterations && h.alive(); ++i) {
    bool over_spi = i % 2 == 1;
    uint32_t extra = h.rng.chance(0.5) ? kCtrlMonEn : 0;
    if (h.rng.chance(0.3)) extra |= kCtrlIntdis;
    // Settle the other bits first, so that only the DBGRQ write is timed.
    if (over_spi)
      h.spi_write(kCtrl, extra);
    else
      h.jtag_write(kCtrl, extra);
    IW_CHECK(h.chk, !h.dut()->dbgack_o && !h.dut()->break_o, "dbgack_o or break_o before DBGRQ");
    if (over_spi)
      h.spi_frame(true, kCtrl, extra | kCtrlDbgrq);
    else
      h.jtag_frame(true, kCtrl, extra | kCtrlDbgrq);
    bool acked = h.run_until([&] { return (bool)h.dut()->dbgack_o; }, 20000, "dbgack_o");
    uint64_t event = over_spi ? h.last_spi_rise_cyc : h.last_jtag_update_cyc;
    int clocks = (int)(h.cycle() - event);
    if (acked) {
      ack_worst = std::max(ack_worst, clocks);
      IW_CHECK(h.chk, clocks >= 1 && clocks <= 4, "DBGACK %d clocks after the %s event", clocks,
               over_spi ? "CS_n rise" : "Update-DR fall");
      IW_CHECK(h.chk, h.dut()->break_o, "break_o not high with DBGACK from DBGRQ");
    }
    if (over_spi)
      h.wait_spi();
    else
      h.wait_jtag();
    auto rd = [&](uint32_t addr) { return over_spi ? h.spi_read(addr) : h.jtag_read(addr); };
    auto wr = [&](uint32_t addr, uint32_t data) {
      if (over_spi)
        h.spi_write(addr, data);
      else
        h.jtag_write(addr, data);
    };
    uint32_t cause = rd(kCause);
    IW_CHECK(h.chk, cause == (1u << kCauseReqBit), "cause 0x%08X, expected REQ", cause);
    uint32_t status = rd(kStatus);
    IW_CHECK(h.chk, (status & (kStatDbgack | kStatDbgrq | kStatHalted)) ==
                        (kStatDbgack | kStatDbgrq | kStatHalted) && !(status & kStatIfen),
             "status 0x%08X while halted by DBGRQ", status);
    if (h.rng.chance(0.5)) {  // REQ stays set while DBGRQ is 1
      wr(kCause, 0xFFFFFFFFu);
      cause = rd(kCause);
      IW_CHECK(h.chk, cause == (1u << kCauseReqBit), "cause 0x%08X after W1C with DBGRQ 1", cause);
      IW_CHECK(h.chk, h.dut()->break_o, "break_o fell with DBGRQ still 1");
    }
    wr(kCtrl, extra);  // DBGRQ 0: still halted until the cause is cleared
    IW_CHECK(h.chk, h.dut()->break_o && h.dut()->dbgack_o, "halt released by DBGRQ 0 alone");
    wr(kCause, 0xFFFFFFFFu);
    IW_CHECK(h.chk, !h.dut()->break_o && !h.dut()->dbgack_o, "not resumed after the cause W1C");
    IW_CHECK(h.chk, rd(kCause) == 0, "cause not clear after resume");
    // A DBGRQ halt captures nothing.
    IW_CHECK(h.chk, (rd(kHitCtrl) >> kHitValidBit) == 0, "hit capture VALID after a DBGRQ halt");
  }
  // DBGACK and INTDIS bits drive their pins without a halt.
  h.jtag_write(kCtrl, kCtrlDbgack);
  IW_CHECK(h.chk, h.dut()->dbgack_o && !h.dut()->break_o, "DBGACK bit alone");
  h.spi_write(kCtrl, kCtrlIntdis);
  IW_CHECK(h.chk, !h.dut()->dbgack_o && h.dut()->intdis_o && !h.dut()->break_o, "INTDIS bit alone");
  h.spi_write(kCtrl, 0);
  std::printf("MEASURE dbgrq_ack_worst=%d\n", ack_worst);
  return h.finish();
}
