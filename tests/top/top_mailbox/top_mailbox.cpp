// Mailbox words both ways, over JTAG and SPI at random, with a chip side that takes
// host words and offers its own on a valid/ready handshake at random moments. The
// host writes only after reading H2C_FULL clear and reads only after reading C2H_FULL
// set, so every word must arrive once and in order; then the two sticky flags
// (H2C_OVERFLOW, C2H_EMPTY_READ) are provoked, read and cleared.
// With +scenario=reset_offer: chip words offered across a system reset ("Top-level
// ports": mbox_c2h_ready_o is 0 while rst_ni is low and until the reset synchronizer
// releases the system side, and rises on the first clk_i edge after; a word passes on
// a clock with valid and ready). Each round resets the block with a chip word offered
// from the first clk_i edge after the rise, from the first edge in reset, from the edge
// before the assertion (C2H empty), or held against a full C2H; the word must be taken
// after the release and read back over the round's host, and no handshake may complete
// on an edge that the reset holds.
#include "../harness/iw_top_harness.h"

namespace {

// The chip offers a word from the first clk_i edge after rst_ni rises, from the first
// edge with rst_ni low, from the edge just before rst_ni falls (C2H empty, so the word
// meets the reset), or while a word it passed before fills C2H.
enum OfferKind { kAfterRise, kInReset, kAtAssert, kHeldFull, kOfferKinds };
const char* const kOfferName[kOfferKinds] = {"after_rise", "in_reset", "at_assert", "held_full"};
// Reset lengths in clk_i periods, when the run does not fix one.
const uint64_t kResetClocks[] = {4, 1, 2, 3, 5, 8, 13, 20};

int reset_offer(iwtop::Harness& h) {
  using namespace iw::reg;
  Vtb_top* dut = h.dut();
  const int rounds = (int)h.args.num("rounds", 8);
  const uint64_t fixed_clocks = h.args.num("rst_clocks", 0);
  const std::string host = h.args.str("host", "both");
  const uint64_t period = h.sched.period(h.clk_id);
  const uint32_t first_word = 0xBEEF0000u;
  // Edges from the rise of rst_ni to the take of a word held across the reset: two for
  // the reset synchronizer, one on which mbox_c2h_ready_o rises, the take on the next.
  const int kTakeEdge = 4;

  // Chip side: one word at a time, valid held from the edge the chip starts until an
  // edge with mbox_c2h_ready_o, then 0.
  bool offering = false;
  uint32_t word = 0;
  int start_kind = -1;     // what starts the pending offer (an OfferKind), -1 none
  bool assert_on_start = false;  // kAtAssert: rst_ni falls before the next edge
  uint64_t assert_clocks = 0;     // and is held this many clk_i periods
  std::vector<uint32_t> offered, passed, read_back, cleared_by_reset;
  int take_edge = -1;  // edge after the rise of the last take, -1 if none
  int edges_since_rise = -1;
  bool prev_rst_before = true, prev_edge_in_reset = false;
  size_t prev_resets = 0;
  uint64_t ready_in_reset = 0, takes_in_reset = 0, reset_edges = 0;
  h.on_cycle = [&]() {
    const bool rst_low = !h.rst_n_before_edge;
    // The first edge after a rise of rst_ni: rst_ni high on it, and low on the edge before
    // or pulsed between the two (with clock jitter a short pulse can miss every edge).
    const bool first_after_rise =
        !rst_low && (!prev_rst_before || h.reset_log.size() != prev_resets);
    if (rst_low) {
      edges_since_rise = 0;
    } else if (first_after_rise) {
      edges_since_rise = 1;
    } else if (edges_since_rise >= 0) {
      ++edges_since_rise;
    }
    // mbox_c2h_ready_o is 0 while rst_ni is low (before and after each edge) and on every
    // edge that the reset synchronizer still holds.
    if (h.last_edge_in_reset) {
      ++reset_edges;
      if ((rst_low && h.c2h_ready_before_edge) || dut->mbox_c2h_ready_o) ++ready_in_reset;
      if (rst_low)
        IW_CHECK(h.chk, !h.c2h_ready_before_edge,
                 "mbox_c2h_ready_o=1 before a clk_i edge with rst_ni low");
      IW_CHECK(h.chk, !dut->mbox_c2h_ready_o,
               "mbox_c2h_ready_o=1 after a clk_i edge with the system side in reset (rst_ni %d)",
               (int)h.rst_n());
    } else if (prev_edge_in_reset) {
      // The first edge after the synchronizer's release: C2H is empty and no word can be
      // taken on it (ready was 0 before it), so ready rises.
      IW_CHECK(h.chk, dut->mbox_c2h_ready_o,
               "mbox_c2h_ready_o=0 after the first clk_i edge out of reset (C2H empty)");
    }
    // The handshake on this edge: valid and ready as they stood before it.
    if (h.chip.c2h_valid && h.c2h_ready_before_edge) {
      passed.push_back(h.chip.c2h_data);
      if (h.last_edge_in_reset) {
        ++takes_in_reset;
        h.chk.fail("chip word 0x%08X passed the handshake on a clk_i edge with the system side in "
                   "reset (%d edges after the rise of rst_ni): the mailbox cannot store it",
                   h.chip.c2h_data, edges_since_rise);
      } else {
        const bool model_full = (h.model.peek(kMboxCtrl) & kMbC2hFull) != 0;
        IW_CHECK(h.chk, model_full && h.model.peek(kMboxData) == h.chip.c2h_data,
                 "chip word 0x%08X passed the handshake, but the model did not take it",
                 h.chip.c2h_data);
      }
      if (offering && h.chip.c2h_data == word) {
        offering = false;
        take_edge = edges_since_rise;
      }
    }
    // Start a pending offer.
    bool start = false;
    if (start_kind == kAfterRise) start = first_after_rise;
    if (start_kind == kInReset) start = rst_low || first_after_rise;
    if (start_kind == kAtAssert || start_kind == kHeldFull) start = true;
    if (start) {
      start_kind = -1;
      offering = true;
      offered.push_back(word);
      if (assert_on_start) {
        // Falls after this edge and before the next (away from both), so the word is
        // offered to a mailbox that meets the reset before its edge.
        assert_on_start = false;
        h.reset_pulse(h.rng.range(period / 8, period - period / 8), assert_clocks * period);
      }
    }
    prev_rst_before = h.rst_n_before_edge;
    prev_resets = h.reset_log.size();
    prev_edge_in_reset = h.last_edge_in_reset;
  };
  h.chip_gen = [&](iw::ChipPins& c) {
    c.h2c_ready = false;
    c.c2h_valid = offering;
    c.c2h_data = offering ? word : (uint32_t)h.rng.bits(32);
  };

  h.jtag_init();
  int per_kind[kOfferKinds] = {};
  int wrong_rounds = 0;
  std::vector<uint64_t> lengths_used;
  for (int round = 0; round < rounds && h.alive(); ++round) {
    const int kind = round % kOfferKinds;
    bool over_spi = host == "spi" || (host == "both" && (round + round / kOfferKinds) % 2 == 1);
    auto rd = [&](uint32_t addr) { return over_spi ? h.spi_read(addr) : h.jtag_read(addr); };
    const uint64_t clocks = fixed_clocks ? fixed_clocks : kResetClocks[h.rng.range(0, 7)];
    lengths_used.push_back(clocks);
    const uint64_t resets_before = h.reset_log.size();
    const size_t cleared_before = cleared_by_reset.size();
    word = round == 0 ? first_word : first_word + (uint32_t)round;
    take_edge = -1;

    if (kind == kHeldFull) {
      // A first word fills C2H; the chip then offers the round's word, held off (ready 0).
      uint32_t round_word = word;
      word = (uint32_t)h.rng.bits(32) | 1u;
      start_kind = kHeldFull;
      h.run_until([&] { return !offering && start_kind < 0; }, 200, "the first chip word");
      cleared_by_reset.push_back(word);
      word = round_word;
      start_kind = kHeldFull;
      h.run_cycles(2 + h.rng.range(0, 4));
      IW_CHECK(h.chk, offering && !dut->mbox_c2h_ready_o,
               "round %d: second chip word not held off by a full C2H", round);
    } else if (kind == kAtAssert) {
      start_kind = kAtAssert;
      assert_on_start = true;
      assert_clocks = clocks;
    } else {
      start_kind = kind;
    }
    if (kind != kAtAssert) {
      // rst_ni low for `clocks` periods, at a random phase to clk_i.
      h.reset_pulse(h.rng.range(period / 8, period - period / 8) + h.rng.range(0, 3) * period,
                    clocks * period);
    }
    h.run_until([&] { return h.reset_log.size() > resets_before; }, 400, "the reset");
    h.run_until([&] { return h.rst_n() && !h.in_reset(); }, 400, "the reset's release");
    // The chip holds its word until an edge with ready.
    bool taken = h.run_until([&] { return !offering; }, 200, "the chip word to be taken");
    if (!taken) offering = false;
    h.run_cycles(20);
    uint32_t mctrl = rd(kMboxCtrl);
    uint32_t data = rd(kMboxData);
    uint32_t mctrl_after = rd(kMboxCtrl);
    read_back.push_back(data);
    bool ok = (mctrl & 0xF) == kMbC2hFull && data == word && (mctrl_after & 0xF) == 0 &&
              take_edge == kTakeEdge;
    if (!ok) ++wrong_rounds;
    ++per_kind[kind];
    std::printf("INFO round %d %s over %s, rst_ni low %llu clocks: mailbox control 0x%X, data "
                "0x%08X (offered 0x%08X), then control 0x%X; taken %d edges after the rise\n",
                round, kOfferName[kind], over_spi ? "SPI" : "JTAG", (unsigned long long)clocks,
                mctrl, data, word, mctrl_after, take_edge);
    IW_CHECK(h.chk, (mctrl & 0xF) == kMbC2hFull,
             "round %d (%s): mailbox control 0x%X after the reset, expected C2H_FULL only (0x2)",
             round, kOfferName[kind], mctrl);
    IW_CHECK(h.chk, data == word, "round %d (%s): mailbox data 0x%08X, offered 0x%08X", round,
             kOfferName[kind], data, word);
    IW_CHECK(h.chk, (mctrl_after & 0xF) == 0, "round %d (%s): mailbox control 0x%X after the read",
             round, kOfferName[kind], mctrl_after);
    IW_CHECK(h.chk, take_edge == kTakeEdge,
             "round %d (%s): word taken %d edges after the rise of rst_ni, expected %d", round,
             kOfferName[kind], take_edge, kTakeEdge);
    IW_CHECK(h.chk, h.reset_log.size() == resets_before + 1 &&
                        cleared_by_reset.size() == cleared_before + (kind == kHeldFull),
             "round %d: %zu resets", round, h.reset_log.size() - resets_before);
    h.run_cycles(4);
  }

  // The handshake rule across every reset: each word offered passed once, in order, and
  // was read back by the host, except the words a reset found stored in C2H (the reset
  // clears mailbox control, so those are lost by the specification).
  std::vector<uint32_t> must_arrive;
  for (uint32_t w : offered)
    if (std::find(cleared_by_reset.begin(), cleared_by_reset.end(), w) == cleared_by_reset.end())
      must_arrive.push_back(w);
  IW_CHECK(h.chk, passed == offered, "%zu chip words offered, %zu passed the handshake",
           offered.size(), passed.size());
  IW_CHECK(h.chk, read_back == must_arrive,
           "%zu chip words offered across a reset, %zu read back, or out of order or changed",
           must_arrive.size(), read_back.size());
  IW_CHECK(h.chk, (int)must_arrive.size() == rounds, "%zu words for %d rounds",
           must_arrive.size(), rounds);
  for (int k = 0; k < kOfferKinds; ++k)
    IW_CHECK(h.chk, per_kind[k] > 0 || rounds < kOfferKinds, "no round of kind %s", kOfferName[k]);
  IW_CHECK(h.chk, reset_edges > 0, "no clk_i edge in reset was checked");
  std::string lengths;
  for (uint64_t c : lengths_used) lengths += (lengths.empty() ? "" : ",") + std::to_string(c);
  std::printf("MEASURE reset_offer_rounds=%d wrong=%d rst_clocks=%s\n", rounds, wrong_rounds,
              lengths.c_str());
  std::printf("MEASURE reset_edges_checked=%llu ready_high_in_reset=%llu takes_in_reset=%llu\n",
              (unsigned long long)reset_edges, (unsigned long long)ready_in_reset,
              (unsigned long long)takes_in_reset);
  return h.finish();
}

}  // namespace

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_mailbox");
  using namespace iw::reg;
  if (h.args.str("scenario", "exchange") == "reset_offer") return reset_offer(h);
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
