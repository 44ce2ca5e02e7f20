// The worked example of "JTAG Debugging Principles", section 2.6, over the TAP: IR
// SCAN_N, select the debug chain, IR INTEST, the 38-bit frame 1, 00000, 0x0000003F;
// the control register then reads 0x37 (SBZ reads 0). The same write is then made over
// SPI after a resume, and read back there.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_worked_example");
  using namespace iw::reg;
  using iwtop::lsb_bits;

  h.jtag.tms_bits(std::vector<bool>(5, true));
  h.jtag.idle_cycles(1 + (int)h.rng.range(0, 3));
  int ir1 = h.jtag.ir_scan(iw::jtag::kIrScanN, 4);
  int sel = h.jtag.dr_scan(lsb_bits(iw::jtag::kChainDebug, 4));
  int ir2 = h.jtag.ir_scan(iw::jtag::kIrIntest, 4);
  // Bit 37 = 1 (write), bits 36:32 = 00000, bits 31:0 = 0x0000003F; data bit 0 first.
  std::vector<bool> frame = lsb_bits(0x3F, 32);
  for (int i = 0; i < 5; ++i) frame.push_back(false);
  frame.push_back(true);
  int wr = h.jtag.dr_scan(frame);
  h.wait_jtag();
  IW_CHECK(h.chk, iwtop::lsb_value(h.jtag.scan(ir1).tdo) == iw::jtag::kIrCapture,
           "IR capture 0x%llX", (unsigned long long)iwtop::lsb_value(h.jtag.scan(ir1).tdo));
  IW_CHECK(h.chk, iwtop::lsb_value(h.jtag.scan(ir2).tdo) == iw::jtag::kIrCapture, "IR capture");
  IW_CHECK(h.chk, iwtop::lsb_value(h.jtag.scan(sel).tdo) == iw::jtag::kSelCapture,
           "select capture 0x%llX", (unsigned long long)iwtop::lsb_value(h.jtag.scan(sel).tdo));
  IW_CHECK(h.chk, h.jtag.scan(wr).tdo.size() == 38 && h.jtag.scan(wr).tdo[37] &&
                      iwtop::lsb_value(h.jtag.scan(wr).tdo, 0, 37) == 0,
           "first debug-chain capture is not READY with zero address and data");

  uint32_t ctrl = h.jtag_read(kCtrl);
  IW_CHECK(h.chk, ctrl == 0x37, "control reads 0x%08X after the worked example, expected 0x37", ctrl);
  // DBGRQ is set: halted with cause REQ; DBGACK and INTDIS drive their pins.
  h.run_cycles(4);
  IW_CHECK(h.chk, h.dut()->break_o && h.dut()->dbgack_o && h.dut()->intdis_o,
           "break_o %d dbgack_o %d intdis_o %d after DBGRQ|DBGACK|INTDIS", h.dut()->break_o,
           h.dut()->dbgack_o, h.dut()->intdis_o);
  uint32_t cause = h.jtag_read(kCause);
  IW_CHECK(h.chk, cause == (1u << kCauseReqBit), "cause 0x%08X, expected REQ", cause);
  uint32_t status = h.jtag_read(kStatus);
  IW_CHECK(h.chk, (status & 0xF) == (kStatDbgack | kStatDbgrq | kStatHalted),
           "status 0x%08X, expected DBGACK|DBGRQ|HALTED, IFEN 0", status);

  // Resume: DBGRQ 0, then ones to the cause.
  h.jtag_write(kCtrl, 0);
  h.jtag_write(kCause, 0xFFFFFFFFu);
  h.run_cycles(4);
  IW_CHECK(h.chk, !h.dut()->break_o && !h.dut()->dbgack_o && !h.dut()->intdis_o,
           "outputs not released after resume");
  IW_CHECK(h.chk, h.jtag_read(kCtrl) == 0, "control not 0 after resume");

  // The same frame over SPI: leading bits 00, then the 38-bit record.
  h.spi_write(kCtrl, 0x3F);
  uint32_t spi_ctrl = h.spi_read(kCtrl);
  IW_CHECK(h.chk, spi_ctrl == 0x37, "control reads 0x%08X over SPI, expected 0x37", spi_ctrl);
  IW_CHECK(h.chk, h.jtag_read(kCtrl) == 0x37, "control reads differently over JTAG");
  h.spi_write(kCtrl, 0);
  h.spi_write(kCause, 0xFFFFFFFFu);
  uint32_t ident = h.spi_read(kIdent);
  IW_CHECK(h.chk, ident == (kIdentVersion | (uint32_t(h.dut()->obs_num_wp_o) << kIdentNumWpLsb)),
           "identification 0x%08X", ident);
  h.run_cycles(20);
  IW_CHECK(h.chk, !h.dut()->break_o, "break_o after the SPI resume");
  return h.finish();
}
