// Mailbox words both ways, over JTAG and SPI at random, with a chip side that takes
// host words and offers its own on a valid/ready handshake at random moments. The
// host writes only after reading H2C_FULL clear and reads only after reading C2H_FULL
// set, so every word must arrive once and in order; then the two sticky flags
// (H2C_OVERFLOW, C2H_EMPTY_READ) are provoked, read and cleared.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_mailbox");
  using namespace iw::reg;
  const uint64_t words = h.args.num("words", 24);

  // Chip side.
  std::deque<uint32_t> chip_out;             // words the chip still has to offer
  std::vector<uint32_t> chip_sent, chip_got;  // taken by the mailbox / taken from it
  bool chip_takes = true;
  bool prev_h2c_valid = false, prev_c2h_ready = false;
  uint32_t prev_h2c_data = 0;
  h.on_cycle = [&]() {
    // h.chip is still what was driven before this edge; prev_* the outputs before it.
    if (prev_h2c_valid && h.chip.h2c_ready) chip_got.push_back(prev_h2c_data);
    if (h.chip.c2h_valid && prev_c2h_ready) {
      chip_sent.push_back(h.chip.c2h_data);
      chip_out.pop_front();
    }
    prev_h2c_valid = h.dut()->mbox_h2c_valid_o;
    prev_h2c_data = h.dut()->mbox_h2c_data_o;
    prev_c2h_ready = h.dut()->mbox_c2h_ready_o;
  };
  h.chip_gen = [&](iw::ChipPins& c) {
    c.h2c_ready = chip_takes && h.rng.chance(0.05);
    if (c.c2h_valid && !chip_out.empty() && c.c2h_data == chip_out.front()) return;  // held
    c.c2h_valid = !chip_out.empty() && h.rng.chance(0.05);
    c.c2h_data = c.c2h_valid ? chip_out.front() : (uint32_t)h.rng.bits(32);
  };

  h.jtag_init();
  std::vector<uint32_t> host_sent, host_got;
  for (uint64_t i = 0; i < words; ++i) chip_out.push_back((uint32_t)h.rng.bits(32));
  uint64_t guard = 0;
  while ((host_sent.size() < words || host_got.size() < words) && h.alive() && ++guard < 2000) {
    bool over_spi = h.rng.chance(0.5);
    auto rd = [&](uint32_t addr) { return over_spi ? h.spi_read(addr) : h.jtag_read(addr); };
    uint32_t mctrl = rd(kMboxCtrl);
    if (host_sent.size() < words && !(mctrl & kMbH2cFull) && h.rng.chance(0.6)) {
      uint32_t w = (uint32_t)h.rng.bits(32);
      if (over_spi)
        h.spi_write(kMboxData, w);
      else
        h.jtag_write(kMboxData, w);
      host_sent.push_back(w);
    } else if (mctrl & kMbC2hFull) {
      host_got.push_back(rd(kMboxData));
    }
  }
  // Let the chip drain the last host word.
  h.run_until([&] { return chip_got.size() >= host_sent.size(); }, 20000, "the chip to take");
  IW_CHECK(h.chk, chip_got == host_sent, "host-to-chip words: %zu sent, %zu arrived or out of order",
           host_sent.size(), chip_got.size());
  IW_CHECK(h.chk, host_got == chip_sent && host_got.size() == words,
           "chip-to-host words: %zu offered and taken, %zu read or out of order", chip_sent.size(),
           host_got.size());
  uint32_t mctrl = h.jtag_read(kMboxCtrl);
  IW_CHECK(h.chk, (mctrl & 0xF) == 0, "mailbox control 0x%X after the exchange", mctrl);

  // H2C_OVERFLOW: the chip stops taking; a second write finds H2C_FULL.
  chip_takes = false;
  h.run_cycles(4);
  uint32_t first = (uint32_t)h.rng.bits(32);
  h.jtag_write(kMboxData, first);
  h.spi_write(kMboxData, first ^ 0xFFFFFFFFu);
  mctrl = h.spi_read(kMboxCtrl);
  IW_CHECK(h.chk, (mctrl & (kMbH2cFull | kMbH2cOverflow)) == (kMbH2cFull | kMbH2cOverflow),
           "mailbox control 0x%X after a write to a full mailbox", mctrl);
  IW_CHECK(h.chk, h.dut()->mbox_h2c_valid_o && h.dut()->mbox_h2c_data_o == first,
           "the dropped word replaced the waiting one");
  h.jtag_write(kMboxCtrl, kMbH2cOverflow);
  IW_CHECK(h.chk, !(h.jtag_read(kMboxCtrl) & kMbH2cOverflow), "H2C_OVERFLOW not cleared by W1C");
  chip_takes = true;
  h.run_until([&] { return !h.dut()->mbox_h2c_valid_o; }, 20000, "the chip to take");
  IW_CHECK(h.chk, !chip_got.empty() && chip_got.back() == first, "the waiting word not delivered");

  // C2H_EMPTY_READ: a read with nothing waiting returns 0.
  uint32_t empty = h.spi_read(kMboxData);
  IW_CHECK(h.chk, empty == 0, "empty mailbox read 0x%08X", empty);
  mctrl = h.jtag_read(kMboxCtrl);
  IW_CHECK(h.chk, mctrl & kMbC2hEmptyRead, "C2H_EMPTY_READ not set: 0x%X", mctrl);
  h.spi_write(kMboxCtrl, kMbC2hEmptyRead);
  IW_CHECK(h.chk, (h.spi_read(kMboxCtrl) & 0xF) == 0, "mailbox flags not clear");
  std::printf("MEASURE h2c_words=%zu c2h_words=%zu\n", host_sent.size(), host_got.size());
  return h.finish();
}
