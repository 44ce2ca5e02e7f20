// Bad input on the main path, from the specification's "Bad input" table: debug-chain
// Update-DRs after 0, 1, 37, 39, 64 and 102 bits and select Update-DRs after 3 and 5
// bits are dropped with JTAG_LEN; five TMS-high edges reach Test-Logic-Reset from each
// of the sixteen states; TRST_n in Shift-IR and in Shift-DR of each register abandons
// the frame, while a request already launched completes once; with the system clock at
// 1/4 and 1/32 of TCK a 38-bit scan that captured READY=0 is not executed, only the first
// drop of a run sets JTAG_OVERRUN, and the repeated scan is executed once; SPI frames
// of 0 to 39 bits (cut short by CS_n), of 41, 48 and 104 bits, and with a leading 1 are
// dropped with ERROR in the next response and SPI_FRAME; an SPI frame overlapping a JTAG
// access window is refused with BUSY and SPI_BUSY; every 4-bit opcode selects its
// register with the table's length (unassigned ones BYPASS); every chain number but 2
// is a one-bit chain that captures 0; reserved addresses read 0 and ignore writes.
// Every flag is read from the status register over both hosts, a 0 write leaves it and
// a 1 write clears it. The harness compares every access, capture and response with the
// reference model; the test adds the specification's constants.
#include "../harness/iw_top_harness.h"

namespace {

using iwtop::Harness;
using iwtop::lsb_bits;
using iwtop::lsb_value;
using iwtop::record;
using namespace iw::reg;
namespace tap = iw::tap;
namespace jtag = iw::jtag;

// Bits for a debug-chain scan of `count` bits: for 38 or more, random bits first and
// the record last, so that the chain holds a well-formed record at Update-DR; for fewer,
// the record's low bits.
std::vector<bool> debug_bits(Harness& h, uint64_t rec, int count) {
  std::vector<bool> bits;
  if (count < jtag::kDebugLen) return lsb_bits(rec, count);
  for (int i = 0; i < count - jtag::kDebugLen; ++i) bits.push_back(h.rng.chance(0.5));
  std::vector<bool> tail = lsb_bits(rec, jtag::kDebugLen);
  bits.insert(bits.end(), tail.begin(), tail.end());
  return bits;
}
std::vector<bool> random_bits(Harness& h, int n) {
  std::vector<bool> bits;
  for (int i = 0; i < n; ++i) bits.push_back(h.rng.chance(0.5));
  return bits;
}

// Register length seen on TDO: the capture, then TDI delayed by the length. Returns the
// smallest delay that fits every bit after it, or -1.
int measured_length(const iw::JtagDriver::Scan& s) {
  for (int len = 1; len < (int)s.tdi.size(); ++len) {
    bool fits = true;
    for (size_t k = len; k < s.tdo.size() && fits; ++k) fits = s.tdo[k] == s.tdi[k - len];
    if (fits) return len;
  }
  return -1;
}

uint32_t host_read(Harness& h, bool spi, uint32_t addr) {
  return spi ? h.spi_read(addr) : h.jtag_read(addr);
}
void host_write(Harness& h, bool spi, uint32_t addr, uint32_t data) {
  if (spi)
    h.spi_write(addr, data);
  else
    h.jtag_write(addr, data);
}

// No sticky status flag is set: a case's flag must come from that case.
void expect_no_flags(Harness& h, const char* where) {
  uint32_t status = h.jtag_read(kStatus);
  IW_CHECK(h.chk, (status & 0xF0u) == 0, "%s: status 0x%08X has a sticky flag set", where, status);
}
// The flag reads 1 over one host; a write of 0 (and of ones to the read-only bits) over
// the other leaves it; a write of 1 clears it and no other flag.
void check_flag(Harness& h, uint32_t bit, const char* name, bool read_over_spi) {
  uint32_t status = host_read(h, read_over_spi, kStatus);
  IW_CHECK(h.chk, (status & 0xF0u) == bit, "%s: status 0x%08X, expected the flag alone", name,
           status);
  host_write(h, !read_over_spi, kStatus, 0x0Fu);
  status = host_read(h, !read_over_spi, kStatus);
  IW_CHECK(h.chk, (status & 0xF0u) == bit, "%s: status 0x%08X after a write of 0", name, status);
  host_write(h, read_over_spi, kStatus, bit);
  status = host_read(h, read_over_spi, kStatus);
  IW_CHECK(h.chk, (status & 0xF0u) == 0, "%s: status 0x%08X after W1C", name, status);
}

void select_chain(Harness& h, uint32_t chain) {
  h.jtag.ir_scan(jtag::kIrScanN, 4);
  h.jtag.dr_scan(lsb_bits(chain, 4));
  h.jtag.ir_scan(jtag::kIrIntest, 4);
  h.wait_jtag();
  IW_CHECK(h.chk, h.jtag.select() == chain, "select register tracked as %u", h.jtag.select());
}

// ---- JTAG lengths ----------------------------------------------------------------------
void debug_chain_lengths(Harness& h) {
  const int counts[] = {0, 1, 37, 39, 64, 102};
  for (int count : counts) {
    // A write that would halt (DBGRQ) or change watchpoint 1's address value.
    bool to_ctrl = h.rng.chance(0.5);
    uint32_t addr = to_ctrl ? kCtrl : wp(1, kAddrValue);
    uint32_t data = to_ctrl ? (kCtrlDbgrq | kCtrlDbgack | kCtrlIntdis) : (uint32_t)h.rng.bits(32);
    uint32_t before = h.jtag_read(addr);
    int id = h.jtag.dr_scan(debug_bits(h, record(true, addr, data), count));
    // TCK runs on in Run-Test/Idle, so that a length event held while the channel is
    // busy leaves before TCK stops.
    h.jtag.idle_cycles(6);
    h.wait_jtag();
    IW_CHECK(h.chk, h.jtag.scan(id).tdi.size() == (size_t)count, "scan of %d bits", count);
    IW_CHECK(h.chk, !h.dut()->break_o && !h.dut()->dbgack_o, "%d-bit scan executed", count);
    uint32_t after = h.jtag_read(addr);
    IW_CHECK(h.chk, after == before, "%d-bit scan changed register 0x%02X: 0x%08X to 0x%08X",
             count, addr, before, after);
    check_flag(h, kStatJtagLen, "JTAG_LEN after a debug-chain Update-DR", count % 2 == 1);
  }
  // The same kind of record at 38 bits is executed.
  uint32_t data = (uint32_t)h.rng.bits(32);
  h.jtag.dr_scan(debug_bits(h, record(true, wp(1, kAddrValue), data), 38));
  h.wait_jtag();
  IW_CHECK(h.chk, h.jtag_read(wp(1, kAddrValue)) == data, "38-bit write not executed");
  expect_no_flags(h, "38-bit scan");
}

void select_lengths(Harness& h) {
  // From chain 2, select scans of 3 and 5 bits whose bits would load chain 5 into a
  // shift register that took them (after 5 bits it holds the last 4; after 3 it holds
  // them above the capture's bit 3); from chain 5, scans that would load chain 2. The
  // select must stay.
  const uint32_t from[] = {jtag::kChainDebug, 5};
  for (uint32_t chain : from) {
    uint32_t other = chain == jtag::kChainDebug ? 5 : jtag::kChainDebug;
    for (int len : {3, 5}) {
      select_chain(h, chain);
      std::vector<bool> bits;
      if (len == 3) {
        bits = lsb_bits(other >> 1, 3);
      } else {
        bits.push_back(h.rng.chance(0.5));
        std::vector<bool> low = lsb_bits(other, 4);
        bits.insert(bits.end(), low.begin(), low.end());
      }
      h.jtag.ir_scan(jtag::kIrScanN, 4);
      int id = h.jtag.dr_scan(bits);
      h.jtag.ir_scan(jtag::kIrIntest, 4);
      // A 38-bit INTEST scan: the harness checks its capture against the chain that the
      // specification leaves selected (the debug chain's READY and echo, or a one-bit 0).
      int probe = h.jtag.dr_scan(lsb_bits(record(false, kIdent, 0), 38));
      h.jtag.idle_cycles(1);
      h.wait_jtag();
      IW_CHECK(h.chk, h.jtag.scan(id).tdi.size() == (size_t)len, "select scan length");
      IW_CHECK(h.chk, h.jtag.select() == chain, "select tracked as %u", h.jtag.select());
      int got = measured_length(h.jtag.scan(probe));
      int want = chain == jtag::kChainDebug ? jtag::kDebugLen : 1;
      // For the debug chain a 38-bit scan can't show its length; its capture is checked.
      if (want == 1)
        IW_CHECK(h.chk, got == 1, "select %u after a %d-bit select scan: length %d, expected 1",
                 chain, len, got);
      if (chain == jtag::kChainDebug) {
        // The probe reached the debug chain: a flush scan shows the identification.
        uint32_t ident = h.jtag_read(kIdent);
        IW_CHECK(h.chk, (ident & 0xFF) == kIdentVersion, "identification 0x%08X", ident);
      }
      select_chain(h, jtag::kChainDebug);
      check_flag(h, kStatJtagLen, "JTAG_LEN after a select Update-DR", len == 5);
    }
  }
}

// ---- TMS reset from every state ---------------------------------------------------------
void tms_reset_every_state(Harness& h) {
  for (int pass = 0; pass < 2; ++pass) {
    for (int state = 0; state < 16; ++state) {
      // Pass 0 with BYPASS in the IR, pass 1 with the debug chain selected. Either way
      // the IR is not IDCODE before the walk, so the IDCODE capture after it shows that
      // Test-Logic-Reset was reached.
      if (pass == 0) {
        h.jtag.ir_scan(jtag::kIrBypass, 4);
      } else {
        h.jtag.ir_scan(jtag::kIrScanN, 4);
        h.jtag.dr_scan(lsb_bits(jtag::kChainDebug, 4));
        h.jtag.ir_scan(jtag::kIrIntest, 4);
      }
      h.jtag.goto_state(state);
      if (state == tap::kShiftDr || state == tap::kShiftIr) h.jtag.shift(random_bits(h, 3), false);
      h.wait_jtag();
      IW_CHECK(h.chk, h.jtag.state() == state, "driver not in state %X", state);
      IW_CHECK(h.chk, h.dut()->obs_tap_state_o == state, "TAP in state %X, walked to %X",
               h.dut()->obs_tap_state_o, state);
      h.jtag.tms_bits(std::vector<bool>(5, true));
      h.wait_jtag();
      IW_CHECK(h.chk, h.dut()->obs_tap_state_o == tap::kReset,
               "five TMS-high edges from state %X left the TAP in %X", state,
               h.dut()->obs_tap_state_o);
      IW_CHECK(h.chk, h.jtag.ir() == jtag::kIrIdcode && h.jtag.select() == 0, "driver tracking");
      int id = h.jtag.dr_scan(random_bits(h, 40));
      h.wait_jtag();
      IW_CHECK(h.chk, lsb_value(h.jtag.scan(id).tdo, 0, 32) == iwtop::kIdcode,
               "no IDCODE capture after the TMS reset from state %X", state);
    }
  }
  // The walks through the debug chain's Update-DR flagged length events.
  select_chain(h, jtag::kChainDebug);
  check_flag(h, kStatJtagLen, "JTAG_LEN after the TMS walks", false);
}

// ---- TRST_n mid-shift -------------------------------------------------------------------
void trst(Harness& h) { h.jtag.trst_pulse(h.rng.range(100, 5000), h.rng.range(5000, 40000)); }

void trst_mid_shift(Harness& h) {
  // Debug chain, at 1, 20, 37 and 38 bits of a write that would halt or change a value.
  for (int bits : {1, 20, 37, 38}) {
    bool to_ctrl = bits % 2 == 1;
    uint32_t addr = to_ctrl ? kCtrl : wp(0, kDataValue);
    uint32_t data = to_ctrl ? (kCtrlDbgrq | kCtrlDbgack) : (uint32_t)h.rng.bits(32);
    uint32_t before = h.jtag_read(addr);
    h.jtag.goto_state(tap::kShiftDr);
    h.jtag.shift(lsb_bits(record(true, addr, data), bits), false);
    trst(h);
    h.wait_jtag();
    IW_CHECK(h.chk, h.dut()->obs_tap_state_o == tap::kReset, "TAP not reset by TRST_n");
    IW_CHECK(h.chk, !h.dut()->break_o, "abandoned frame executed");
    h.jtag_init();
    uint32_t after = h.jtag_read(addr);
    IW_CHECK(h.chk, after == before, "TRST_n after %d bits: register 0x%02X 0x%08X, was 0x%08X",
             bits, addr, after, before);
  }
  // Shift-IR: the IR is IDCODE afterwards.
  h.jtag.goto_state(tap::kShiftIr);
  h.jtag.shift(lsb_bits(jtag::kIrBypass, 2), false);
  trst(h);
  int id = h.jtag.dr_scan(random_bits(h, 40));
  h.wait_jtag();
  IW_CHECK(h.chk, lsb_value(h.jtag.scan(id).tdo, 0, 32) == iwtop::kIdcode,
           "IR not IDCODE after TRST_n in Shift-IR");
  // Select register: TRST_n resets it to 0, so INTEST then gives the one-bit chain.
  select_chain(h, jtag::kChainDebug);
  h.jtag.ir_scan(jtag::kIrScanN, 4);
  h.jtag.goto_state(tap::kShiftDr);
  h.jtag.shift(lsb_bits(jtag::kChainDebug, 3), false);
  trst(h);
  h.jtag.ir_scan(jtag::kIrIntest, 4);
  id = h.jtag.dr_scan(random_bits(h, 40));
  h.wait_jtag();
  IW_CHECK(h.chk, h.jtag.select() == 0 && measured_length(h.jtag.scan(id)) == 1 &&
                      !h.jtag.scan(id).tdo[0],
           "INTEST after TRST_n in the select scan is not the one-bit chain");
  // IDCODE and BYPASS registers.
  for (uint32_t ir : {jtag::kIrIdcode, jtag::kIrBypass}) {
    h.jtag.ir_scan(ir, 4);
    h.jtag.goto_state(tap::kShiftDr);
    h.jtag.shift(random_bits(h, 7), false);
    trst(h);
    h.wait_jtag();
    IW_CHECK(h.chk, h.dut()->obs_tap_state_o == tap::kReset && !h.dut()->tdo_oe_o,
             "TRST_n in Shift-DR of IR 0x%X", ir);
  }
  h.jtag_init();
  expect_no_flags(h, "TRST_n mid-shift");
}

// ---- READY=0, overrun, TRST_n with a request in flight (system clock 1/4 and 1/32 of
// TCK) -----------------------------------------------------------------------------------
void overrun_and_trst_in_flight(Harness& h, int& overruns) {
  // Slow enough that a request's ack is not yet seen when the second 38-bit scan after
  // its launch captures (3 or 4 system clocks against 46 TCK), and a handshake takes
  // about 250 TCK.
  const uint64_t slow_ps = 32 * iwtop::kTckPs;
  const int handshake_tck = 300;
  // At the rated clocks, straight from Update-DR to the next capture.
  uint32_t x = (uint32_t)h.rng.bits(32);
  h.jtag.dr_scan(lsb_bits(record(true, wp(1, kAddrValue), x), 38), tap::kSelectDr);
  int rated = h.jtag.dr_scan(lsb_bits(record(false, kIdent, 0), 38));
  h.jtag.idle_cycles(4);
  h.wait_jtag();
  bool rated_ready = h.jtag.scan(rated).tdo.size() == 38 && h.jtag.scan(rated).tdo[37];
  // The specification says this path may capture READY=0; the capture is printed, and
  // the harness checks the outcome either way.
  std::printf("MEASURE rated_back_to_back_ready=%d\n", (int)rated_ready);
  if (!rated_ready) {
    ++overruns;
    check_flag(h, kStatJtagOverrun, "JTAG_OVERRUN at the rated clocks", false);
  } else {
    expect_no_flags(h, "back-to-back scans at the rated clocks");
  }

  // System clock at 1/4 of TCK: a scan straight after a launch captures READY=0, while
  // the handshake is over before its Update-DR; it must still be dropped, and flagged.
  h.sched.set_period(h.clk_id, 4 * iwtop::kTckPs);
  h.jtag.idle_cycles(60);
  h.wait_jtag();
  uint32_t v = (uint32_t)h.rng.bits(32);
  h.jtag.dr_scan(lsb_bits(record(true, wp(1, kDataValue), v), 38), tap::kSelectDr);
  int quarter = h.jtag.dr_scan(lsb_bits(record(true, wp(1, kDataValue), ~v), 38));
  h.jtag.idle_cycles(60);
  h.wait_jtag();
  IW_CHECK(h.chk, h.jtag.scan(quarter).tdo.size() == 38 && !h.jtag.scan(quarter).tdo[37],
           "scan straight after Update-DR captured READY=1 with the system clock at 1/4 TCK");
  ++overruns;
  h.sched.set_period(h.clk_id, iwtop::kClkPs);
  h.jtag.idle_cycles(4);
  h.wait_jtag();
  IW_CHECK(h.chk, h.jtag_read(wp(1, kDataValue)) == v, "a scan that captured READY=0 was executed");
  check_flag(h, kStatJtagOverrun, "JTAG_OVERRUN at 1/4", false);

  h.sched.set_period(h.clk_id, slow_ps);
  h.event_window = 64;
  // TCK runs until the last handshake has returned to idle.
  h.jtag.idle_cycles(handshake_tck);
  h.wait_jtag();
  uint32_t y = x ^ (uint32_t)h.rng.range(1, 0xFFFFFFFFu);
  uint32_t z = (uint32_t)h.rng.bits(32);
  // A launch, then two scans straight after it that capture READY=0: both are dropped,
  // and only the first raises the overrun event (the harness fails a second one).
  h.jtag.dr_scan(lsb_bits(record(true, wp(1, kAddrValue), x ^ 0x5A5A5A5Au), 38), tap::kSelectDr);
  int second = h.jtag.dr_scan(lsb_bits(record(true, wp(1, kAddrValue), y), 38), tap::kSelectDr);
  int third = h.jtag.dr_scan(lsb_bits(record(true, wp(1, kAddrValue), y ^ 1u), 38));
  h.jtag.idle_cycles(handshake_tck);
  h.wait_jtag();
  for (int id : {second, third})
    IW_CHECK(h.chk, h.jtag.scan(id).tdo.size() == 38 && !h.jtag.scan(id).tdo[37],
             "scan straight after Update-DR captured READY=1 with the system clock at 1/32 TCK");
  overruns += 2;
  // The debugger repeats the scan until the next capture shows it executed (READY=1 and
  // its address echoed): at this clock ratio a scan that captures READY=1 can still meet
  // the tail of a handshake at its Update-DR and be dropped, with JTAG_OVERRUN already
  // set by the first drop. It is executed once. The first repeat comes straight after a
  // launch, the next ones after a full handshake.
  h.jtag.dr_scan(lsb_bits(record(true, wp(1, kDataMask), z ^ 0xFFu), 38), tap::kSelectDr);
  bool done = false;
  for (int attempt = 0; attempt < 6 && !done && h.alive(); ++attempt) {
    int id = h.jtag.dr_scan(lsb_bits(record(true, wp(1, kAddrValue), y), 38));
    h.jtag.idle_cycles(handshake_tck);
    int flush = h.jtag.dr_scan(lsb_bits(record(false, kIdent, 0), 38));
    h.jtag.idle_cycles(handshake_tck);
    h.wait_jtag();
    const auto& f = h.jtag.scan(flush);
    done = f.tdo[37] && lsb_value(f.tdo, 32, 5) == wp(1, kAddrValue);
    if (!h.jtag.scan(id).tdo[37]) ++overruns;
  }
  IW_CHECK(h.chk, done, "the repeated scan was never executed");
  // TRST_n in Shift-DR of the next scan while this write is in flight: it completes once
  // with its whole record.
  int launch = h.jtag.dr_scan(lsb_bits(record(true, wp(1, kDataValue), z), 38), tap::kShiftDr);
  h.jtag.shift(random_bits(h, 1), false);
  uint64_t update_cyc = 0;
  h.run_until([&] { return h.jtag.scan(launch).done() && h.jtag.state() == tap::kShiftDr; },
              1000, "the launch");
  update_cyc = h.last_jtag_update_cyc;
  h.jtag.trst_pulse(500, 30000);
  h.run_until([&] { return !h.jtag.trst_n(); }, 100, "TRST_n");
  IW_CHECK(h.chk, h.cycle() - update_cyc < 3, "TRST_n came %llu clocks after the launch",
           (unsigned long long)(h.cycle() - update_cyc));
  IW_CHECK(h.chk, h.jtag.scan(launch).tdo[37], "launch scan did not capture READY=1");
  h.wait_jtag();
  h.run_cycles(8);
  h.sched.set_period(h.clk_id, iwtop::kClkPs);
  h.jtag.idle_cycles(20);
  h.wait_jtag();
  h.event_window = iwtop::kEventWindow;
  h.jtag_init();
  IW_CHECK(h.chk, h.jtag_read(wp(1, kAddrValue)) == y, "repeated write not executed once");
  IW_CHECK(h.chk, h.jtag_read(wp(1, kDataMask)) == (z ^ 0xFFu), "write before the repeats lost");
  IW_CHECK(h.chk, h.jtag_read(wp(1, kDataValue)) == z, "write in flight at TRST_n lost or torn");
  check_flag(h, kStatJtagOverrun, "JTAG_OVERRUN", true);
}

// ---- Opcodes and chain numbers ----------------------------------------------------------
void opcodes_and_chains(Harness& h) {
  select_chain(h, jtag::kChainDebug);
  for (uint32_t op = 0; op < 16; ++op) {
    h.jtag.ir_scan(op, 4);
    // SCAN_N with its own length keeps the select at 2; every other register gets 100
    // random bits, which show its length on TDO beyond doubt.
    int n = op == jtag::kIrScanN ? 4 : 100;
    std::vector<bool> bits = op == jtag::kIrScanN ? lsb_bits(jtag::kChainDebug, 4) : random_bits(h, n);
    int id = h.jtag.dr_scan(bits);
    h.wait_jtag();
    int want = op == jtag::kIrIdcode ? 32 : op == jtag::kIrIntest ? jtag::kDebugLen : 1;
    if (op == jtag::kIrScanN) {
      IW_CHECK(h.chk, lsb_value(h.jtag.scan(id).tdo, 0, 4) == jtag::kSelCapture, "select capture");
    } else {
      int got = measured_length(h.jtag.scan(id));
      IW_CHECK(h.chk, got == want, "opcode 0x%X: register length %d, expected %d", op, got, want);
      if (want == 1) IW_CHECK(h.chk, !h.jtag.scan(id).tdo[0], "opcode 0x%X: capture not 0", op);
    }
  }
  // INTEST at 100 bits was a debug-chain Update-DR after a wrong count.
  select_chain(h, jtag::kChainDebug);
  check_flag(h, kStatJtagLen, "JTAG_LEN after the opcode sweep", true);
  for (uint32_t chain = 0; chain < 16; ++chain) {
    if (chain == jtag::kChainDebug) continue;
    select_chain(h, chain);
    // A 38-bit record on a one-bit chain: no access, no event.
    int id38 = h.jtag.dr_scan(lsb_bits(record(true, kCtrl, kCtrlDbgrq), 38));
    int id = h.jtag.dr_scan(random_bits(h, 40));
    h.wait_jtag();
    IW_CHECK(h.chk, measured_length(h.jtag.scan(id)) == 1 && !h.jtag.scan(id).tdo[0] &&
                        !h.jtag.scan(id38).tdo[0],
             "chain %u is not a one-bit chain capturing 0", chain);
  }
  select_chain(h, jtag::kChainDebug);
  IW_CHECK(h.chk, !h.dut()->break_o, "a one-bit chain scan was executed");
  expect_no_flags(h, "one-bit chains");
}

// ---- Reserved addresses -----------------------------------------------------------------
void reserved_addresses(Harness& h) {
  const int num_wp = h.dut()->obs_num_wp_o;
  int count = 0;
  for (uint32_t addr = kWpBase; addr < kIdent; ++addr) {
    int n = int((addr - kWpBase) / 8), index = int(addr & 7);
    // Index 7 of every group is a global register (AUX_ADDR, AUX_DATA, identification);
    // indices 0 to 6 of an implemented watchpoint are its registers.
    if ((n < num_wp && index < kWpRegs) || index == 7) continue;
    bool spi = (addr & 1) != 0;
    host_write(h, spi, addr, (uint32_t)h.rng.bits(32) | 1u);
    uint32_t got = host_read(h, !spi, addr);
    IW_CHECK(h.chk, got == 0, "reserved address 0x%02X reads 0x%08X", addr, got);
    ++count;
  }
  IW_CHECK(h.chk, count >= 4, "only %d reserved addresses", count);
  // The implemented registers kept their values (the harness compares each read with the
  // model, which ignored the writes).
  for (int n = 0; n < num_wp; ++n)
    for (int index = 0; index < kWpRegs; ++index) h.jtag_read(wp(n, index));
  std::printf("MEASURE reserved_addresses=%d\n", count);
}

// ---- SPI frames -------------------------------------------------------------------------
// Sends `bits`, then a status read and an identification read; checks the status read's
// response word (the bad frame's response) is ERROR alone and returns it.
void spi_bad_frame(Harness& h, const std::vector<bool>& bits, const char* what) {
  int bad = h.spi.send(bits, h.spi_timing());
  int rsp = h.spi_frame(false, kStatus, 0);
  h.wait_spi();
  (void)bad;
  uint64_t word = iw::SpiDriver::word(h.spi.frame(rsp).miso);
  IW_CHECK(h.chk, word == (uint64_t(1) << iwtop::kSpiErrorBit),
           "%s: next response 0x%010llX, expected ERROR alone", what, (unsigned long long)word);
  IW_CHECK(h.chk, !h.dut()->break_o, "%s: dropped frame executed", what);
  check_flag(h, kStatSpiFrame, what, true);
}

std::vector<bool> msb_bits(uint64_t value, int n) {
  std::vector<bool> bits;
  for (int i = n - 1; i >= 0; --i) bits.push_back(i < 64 && ((value >> i) & 1));
  return bits;
}

void spi_frames(Harness& h) {
  // A valid frame's bits: DBGRQ|DBGACK to the control register, which would halt.
  const uint64_t frame = record(true, kCtrl, kCtrlDbgrq | kCtrlDbgack);
  char what[64];
  for (int len : {0, 1, 20, 38, 39}) {  // cut short by CS_n
    std::vector<bool> full = msb_bits(frame, 40);
    std::snprintf(what, sizeof what, "SPI frame cut at %d bits", len);
    spi_bad_frame(h, std::vector<bool>(full.begin(), full.begin() + len), what);
  }
  // The 38-bit record alone, without the leading bits.
  spi_bad_frame(h, msb_bits(frame, 38), "SPI frame of the 38 record bits");
  for (int len : {41, 48, 104}) {  // longer, with a valid frame as the last 40 bits
    std::vector<bool> bits = random_bits(h, len - 40);
    std::vector<bool> tail = msb_bits(frame, 40);
    bits.insert(bits.end(), tail.begin(), tail.end());
    std::snprintf(what, sizeof what, "SPI frame of %d bits", len);
    spi_bad_frame(h, bits, what);
  }
  for (uint64_t lead : {1u, 2u, 3u}) {
    std::snprintf(what, sizeof what, "SPI frame with leading bits %llu%llu",
                  (unsigned long long)(lead >> 1), (unsigned long long)(lead & 1));
    spi_bad_frame(h, msb_bits(frame | (lead << 38), 40), what);
  }
  IW_CHECK(h.chk, h.spi_read(kCtrl) == 0, "control changed by a dropped frame");
}

// An SPI frame while a JTAG debug-chain scan holds its access window open in Pause-DR,
// and one that starts before a scan and ends after its capture: both are refused.
void spi_busy(Harness& h) {
  for (int variant = 0; variant < 2; ++variant) {
    int scan;
    if (variant == 0) {
      scan = h.jtag.dr_scan(lsb_bits(record(false, kIdent, 0), 38), tap::kRunIdle, 12, 4000000);
      h.run_until([&] { return h.jtag.state() == tap::kPauseDr && !h.sched.running(h.jtag.clock()); },
                  2000, "Pause-DR");
      h.run_cycles(h.rng.range(10, 40));
      h.spi_frame(true, kCtrl, kCtrlDbgrq | kCtrlDbgack, iwtop::kTagExpectBusy);
      h.run_until([&] { return h.spi.idle(); }, 10000, "the SPI frame");
      IW_CHECK(h.chk, h.jtag.state() == tap::kPauseDr, "the scan left Pause-DR before the frame ended");
    } else {
      h.spi_frame(true, kCtrl, kCtrlDbgrq | kCtrlDbgack, iwtop::kTagExpectBusy);
      h.run_until([&] { return h.spi.in_frame(); }, 100, "CS_n fall");
      h.run_cycles(h.rng.range(5, 30));
      scan = h.jtag.dr_scan(lsb_bits(record(false, kIdent, 0), 38));
    }
    h.wait_jtag();
    h.wait_spi();
    IW_CHECK(h.chk, h.jtag.scan(scan).done(), "JTAG scan not finished");
    int rsp = h.spi_frame(false, kStatus, 0);
    h.wait_spi();
    uint64_t word = iw::SpiDriver::word(h.spi.frame(rsp).miso);
    IW_CHECK(h.chk, word == (uint64_t(1) << iwtop::kSpiBusyBit),
             "refused frame: next response 0x%010llX, expected BUSY alone", (unsigned long long)word);
    IW_CHECK(h.chk, !h.dut()->break_o, "the refused frame was executed");
    check_flag(h, kStatSpiBusy, "SPI_BUSY", variant == 0);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv, "top_bad_input");
  int overruns = 0;
  h.jtag_init();
  expect_no_flags(h, "start");
  debug_chain_lengths(h);
  select_lengths(h);
  tms_reset_every_state(h);
  trst_mid_shift(h);
  opcodes_and_chains(h);
  reserved_addresses(h);
  spi_frames(h);
  spi_busy(h);
  IW_CHECK(h.chk, h.jtag_read(kCtrl) == 0 && !h.dut()->break_o, "control or halt after the run");
  // Last: it slows the system clock to 1/32 of TCK for a while.
  overrun_and_trst_in_flight(h, overruns);
  std::printf("MEASURE overrun_scans=%d\n", overruns);
  return h.finish();
}
