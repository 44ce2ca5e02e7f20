// Scan test mode: with test_mode_i = 1, rst_ni pulsed low and high with no edge of clk_i,
// TCK or SCLK in between must reset the block by the specification ("Clocks and resets":
// the system reset synchronizer's output, the TCK channel's reset and the SPI frame reset
// are rst_ni itself; TRST_n and the TAP stay as they are). The first pulse finds every
// flop at its random initial value; then, in scan test mode, the TAP is reset, a monitor
// event, a DBGRQ halt and both mailbox words set every control output off its reset value,
// and a pulse lands with JTAG requests and an SPI frame in flight. Each pulse checks the
// control outputs, the derived resets, the SCLK frame state and both halves of the JTAG
// channel against the specification's reset values, with rst_ni low and after its rise;
// the registers are read back at their reset values, and then a normal reset with
// test_mode_i = 0 must give a block that writes and reads back over both hosts. In scan
// test mode the post-commit frame reset is rst_ni, so only the first SPI frame after a
// reset starts from a cleared bit count: the test sends one frame per scan-mode round.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_test_mode", true);
  using namespace iw::reg;
  const int rounds = (int)h.args.num("rounds", 3);
  Vtb_top* dut = h.dut();

  // The reset values of the specification: the halt cause, control and mailbox registers
  // are 0, so every control output is 0; mbox_c2h_ready_o is 0 too, with rst_ni low and
  // after its rise until the first clk_i edge ("Top-level ports"); spi_miso_oe_o is !CS_n.
  // The frame state (bit count, MISO bit index), the channel's req, ack synchronizer,
  // pending events and overrun-raised flag, the system side's ack and both responses are
  // 0; READY is 0 while the channel is held in reset and, the channel out of reset with
  // req low, 1 after. The derived resets follow rst_ni.
  uint64_t scan_checks = 0;
  auto check_reset_state = [&](const char* phase, bool released, bool tdo_oe_before) {
    ++scan_checks;
    const int rst = released ? 1 : 0;
    IW_CHECK(h.chk, dut->break_o == 0, "%s: break_o=%d, reset value 0", phase, dut->break_o);
    IW_CHECK(h.chk, dut->freeze_o == 0, "%s: freeze_o=%d, reset value 0", phase, dut->freeze_o);
    IW_CHECK(h.chk, dut->dbgack_o == 0, "%s: dbgack_o=%d, reset value 0", phase, dut->dbgack_o);
    IW_CHECK(h.chk, dut->intdis_o == 0, "%s: intdis_o=%d, reset value 0", phase, dut->intdis_o);
    IW_CHECK(h.chk, dut->monitor_irq_o == 0, "%s: monitor_irq_o=%d, reset value 0", phase,
             dut->monitor_irq_o);
    IW_CHECK(h.chk, dut->mbox_h2c_valid_o == 0, "%s: mbox_h2c_valid_o=%d, reset value 0", phase,
             dut->mbox_h2c_valid_o);
    IW_CHECK(h.chk, dut->mbox_c2h_ready_o == 0, "%s: mbox_c2h_ready_o=%d, reset value 0", phase,
             dut->mbox_c2h_ready_o);
    IW_CHECK(h.chk, dut->spi_miso_oe_o == !dut->spi_cs_ni, "%s: spi_miso_oe_o=%d with CS_n=%d",
             phase, dut->spi_miso_oe_o, dut->spi_cs_ni);
    IW_CHECK(h.chk, dut->tdo_oe_o == tdo_oe_before,
             "%s: tdo_oe_o=%d, %d before the pulse (rst_ni does not reset the TAP)", phase,
             dut->tdo_oe_o, (int)tdo_oe_before);
    IW_CHECK(h.chk, dut->obs_sys_rst_n_o == rst && dut->obs_jc_rst_n_o == rst &&
                        dut->obs_frame_rst_n_o == rst,
             "%s: system, TCK channel and frame resets %d%d%d, rst_ni %d", phase,
             dut->obs_sys_rst_n_o, dut->obs_jc_rst_n_o, dut->obs_frame_rst_n_o, rst);
    IW_CHECK(h.chk, dut->obs_ss_count_o == 0 && dut->obs_ss_index_o == 0,
             "%s: SPI bit count %d, MISO bit index %d, reset value 0", phase, dut->obs_ss_count_o,
             dut->obs_ss_index_o);
    IW_CHECK(h.chk, dut->obs_jc_req_o == 0 && dut->obs_jc_ack_sync_o == 0 &&
                        dut->obs_jc_pending_o == 0 && dut->obs_jc_ovr_raised_o == 0,
             "%s: channel TCK half req %d, ack sync %d, pending %d, overrun raised %d", phase,
             dut->obs_jc_req_o, dut->obs_jc_ack_sync_o, dut->obs_jc_pending_o,
             dut->obs_jc_ovr_raised_o);
    IW_CHECK(h.chk, dut->obs_jc_ready_o == rst, "%s: channel READY %d, expected %d", phase,
             dut->obs_jc_ready_o, rst);
    IW_CHECK(h.chk, dut->obs_js_ack_o == 0 && dut->obs_js_rsp_o == 0,
             "%s: system half ack %d, JTAG response 0x%010llX", phase, dut->obs_js_ack_o,
             (unsigned long long)dut->obs_js_rsp_o);
    IW_CHECK(h.chk, dut->obs_sp_rsp_o == 0, "%s: SPI response 0x%010llX, reset value 0", phase,
             (unsigned long long)dut->obs_sp_rsp_o);
  };
  // One scan-mode pulse with its checks; returns how many of the frame and channel values
  // were off their reset values before it.
  auto pulse = [&](const char* phase) {
    bool tdo_oe = dut->tdo_oe_o;
    uint64_t clk_edges = h.cycle();
    int moved = (dut->obs_ss_count_o != 0) + (dut->obs_ss_index_o != 0) +
                (dut->obs_jc_req_o != 0) + (dut->obs_jc_ack_sync_o != 0) +
                (dut->obs_jc_pending_o != 0) + (dut->obs_js_ack_o != 0) +
                (dut->obs_js_rsp_o != 0) + (dut->obs_sp_rsp_o != 0);
    h.scan_pulse([&](bool released) { check_reset_state(phase, released, tdo_oe); });
    IW_CHECK(h.chk, h.cycle() == clk_edges, "%s: a clk_i edge inside the pulse", phase);
    return moved;
  };

  // 1. From the random initial state, before any clock edge.
  int from_random = 0;
  pulse("scan pulse from random state");
  ++from_random;
  h.scan_power_up_tap();

  // The chip offers one word while offer_c2h is set (C2H_FULL then clears ready) and never
  // takes a host word, so both mailbox outputs leave their reset values.
  bool offer_c2h = false, prev_c2h_ready = false;
  uint32_t c2h_word = 0;
  h.on_cycle = [&]() {
    if (h.chip.c2h_valid && prev_c2h_ready) offer_c2h = false;
    prev_c2h_ready = dut->mbox_c2h_ready_o;
  };
  h.chip_gen = [&](iw::ChipPins& c) {
    c.h2c_ready = false;
    c.c2h_valid = offer_c2h;
    c.c2h_data = c2h_word;
  };
  // The sequencer presents the armed address a quarter of the time.
  uint32_t armed_addr = 0;
  h.bus_gen = [&](iw::BusPins& b) {
    h.random_bus(b);
    if (b.valid && h.rng.chance(0.25)) b.addr = armed_addr;
  };

  int traffic_pulses = 0, both_in_flight = 0, moved_total = 0, moved_min = 99;
  uint64_t scan_frames_dropped = 0;
  h.jtag_init();
  for (int round = 0; round < rounds && h.alive(); ++round) {
    if (round > 0) {
      // Into scan test mode through a reset, as a scan test enters it.
      h.reset_into_mode(true, h.rng.range(2000, 20000));
      IW_CHECK(h.chk, dut->obs_sys_rst_n_o && dut->obs_jc_rst_n_o && dut->obs_frame_rst_n_o,
               "round %d: derived resets still low after the release in scan test mode", round);
    }
    // 2. State: a monitor event on watchpoint 0, then a DBGRQ halt, then a host word
    // waiting for the chip and a chip word waiting for the host.
    armed_addr = (uint32_t)h.rng.bits(32);
    h.jtag_write(kCtrl, kCtrlMonEn);  // first, so that the first hit is a monitor event
    h.jtag_write(wp(0, kAddrValue), armed_addr);
    h.jtag_write(wp(0, kAddrMask), 0);
    h.jtag_write(wp(0, kDataMask), 0xFFFFFFFFu);
    h.jtag_write(wp(0, kCtrlMask), 0x3F);
    h.jtag_write(wp(0, kCtrlValue), kWpcEnable);
    h.run_until([&] { return dut->monitor_irq_o; }, 20000, "a monitor event");
    h.jtag_write(kCtrl, kCtrlMonEn | kCtrlDbgrq | kCtrlDbgack | kCtrlIntdis);
    h.jtag_write(kMboxData, (uint32_t)h.rng.bits(32));
    c2h_word = (uint32_t)h.rng.bits(32);
    offer_c2h = true;
    h.run_until([&] { return !dut->mbox_c2h_ready_o; }, 2000, "the chip word");
    IW_CHECK(h.chk, dut->break_o && dut->freeze_o && dut->dbgack_o && dut->intdis_o &&
                        dut->monitor_irq_o && dut->mbox_h2c_valid_o && !dut->mbox_c2h_ready_o,
             "round %d: control outputs %d%d%d%d%d%d%d before the traffic, expected 1111110", round,
             dut->break_o, dut->freeze_o, dut->dbgack_o, dut->intdis_o, dut->monitor_irq_o,
             dut->mbox_h2c_valid_o, dut->mbox_c2h_ready_o);

    // 3. Traffic: JTAG writes to watchpoint 1's value and mask registers back to back
    // (never its control value, so it stays disabled) and one SPI frame (the first since
    // this round's reset); the pulse lands one clock after a debug-chain Update-DR (a
    // request launched, not yet served) while the SPI frame is mid-shift.
    uint64_t start_cyc = h.cycle();
    const int wp1_regs[] = {kAddrValue, kAddrMask, kDataValue, kDataMask, kCtrlMask};
    for (int i = 0; i < 8; ++i)
      h.jtag_frame(true, wp(1, wp1_regs[h.rng.range(0, 4)]), (uint32_t)h.rng.bits(32));
    h.spi_frame(true, wp(1, kDataValue), (uint32_t)h.rng.bits(32));
    bool met = h.run_until(
        [&] {
          size_t edges = h.spi.edges_in_frame();
          return h.spi.in_frame() && edges >= 4 && edges <= 34 &&
                 h.last_jtag_update_cyc > start_cyc && h.cycle() == h.last_jtag_update_cyc + 1 &&
                 dut->obs_jc_req_o;
        },
        200000, "a JTAG request launched with the SPI frame mid-shift");
    if (!met) break;
    bool spi_mid = h.spi.in_frame();
    bool jtag_req = dut->obs_jc_req_o;
    int moved = pulse("scan pulse in traffic");
    moved_total += moved;
    moved_min = std::min(moved_min, moved);
    ++traffic_pulses;
    if (spi_mid && jtag_req) ++both_in_flight;

    // 4. Still in scan test mode: the traffic runs out (the cut SPI frame is dropped with
    // SPI_FRAME, the scans after the pulse are executed), then the registers read back at
    // their reset values; outputs are compared with the reset model on every clock.
    uint64_t frame_errors = h.events_seen_[iwtop::kEvSpiFrame];
    h.wait_jtag();
    h.wait_spi();
    scan_frames_dropped += h.events_seen_[iwtop::kEvSpiFrame] - frame_errors;
    uint32_t ctrl = h.jtag_read(kCtrl), cause = h.jtag_read(kCause);
    uint32_t mctrl = h.jtag_read(kMboxCtrl), wp0_ctrl = h.jtag_read(wp(0, kCtrlValue));
    uint32_t wp0_addr = h.jtag_read(wp(0, kAddrValue));
    IW_CHECK(h.chk, ctrl == 0 && cause == 0 && mctrl == 0 && wp0_ctrl == 0 && wp0_addr == 0,
             "round %d: after the pulse control 0x%X, cause 0x%X, mailbox 0x%X, watchpoint 0 "
             "control 0x%X, address 0x%X; reset values 0",
             round, ctrl, cause, mctrl, wp0_ctrl, wp0_addr);

    // 5. Back to function: rst_ni low, test_mode_i = 0, a normal release; a write and a
    // read back over each host, and the other host's write read back.
    h.reset_into_mode(false, h.rng.range(4000, 40000));
    IW_CHECK(h.chk, !h.test_mode() && !dut->test_mode_i, "test_mode_i still 1");
    uint32_t jtag_value = (uint32_t)h.rng.bits(32), spi_value = (uint32_t)h.rng.bits(32);
    h.jtag_write(wp(1, kAddrValue), jtag_value);
    h.spi_write(wp(1, kAddrMask), spi_value);
    uint32_t jtag_back = h.jtag_read(wp(1, kAddrValue));
    uint32_t spi_back = h.spi_read(wp(1, kAddrMask));
    uint32_t cross_back = h.spi_read(wp(1, kAddrValue));
    IW_CHECK(h.chk, jtag_back == jtag_value && spi_back == spi_value && cross_back == jtag_value,
             "round %d: in function, JTAG wrote 0x%08X read 0x%08X, SPI wrote 0x%08X read "
             "0x%08X, SPI read of the JTAG word 0x%08X",
             round, jtag_value, jtag_back, spi_value, spi_back, cross_back);
  }
  IW_CHECK(h.chk, traffic_pulses == rounds, "%d traffic pulses, expected %d", traffic_pulses,
           rounds);
  IW_CHECK(h.chk, scan_frames_dropped >= (uint64_t)traffic_pulses,
           "%llu SPI frames dropped after %d pulses mid-frame",
           (unsigned long long)scan_frames_dropped, traffic_pulses);
  // Each traffic pulse found the SPI bit count and the channel's req off their reset
  // values at least (the trigger's conditions).
  IW_CHECK(h.chk, traffic_pulses == 0 || moved_min >= 2,
           "a traffic pulse found only %d frame or channel values off reset", moved_min);
  std::printf("MEASURE scan_resets_from_random=%d in_traffic_jtag_and_spi=%d "
              "state_values_reset=%d reset_checks=%llu\n",
              from_random, both_in_flight, moved_total, (unsigned long long)scan_checks);
  return h.finish();
}
