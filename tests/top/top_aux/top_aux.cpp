// The auxiliary register port through the pins: AUX_ADDR and AUX_DATA over JTAG and
// over SPI, AUTOINC across INDEX 0xFF, one aux_valid_o cycle per access, read data
// sampled on the access edge from a stand-in companion that pops a stream on that edge,
// and the identification register. The harness compares the port's strobes with the
// decode of every access and aux_addr_o on every clock; the expected words here come
// from the stand-in's definition (iw::AuxCompanion), typed out per case.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_aux");
  using namespace iw::reg;
  const int nwp = h.model.config().num_wp;
  const bool bscan = h.model.config().ext_bscan;
  const uint64_t reps = h.args.num("reps", 12);
  uint64_t cov_read = 0, cov_write = 0, cov_wrap = 0, cov_pop = 0, cov_ident = 0, host_aux = 0;
  bool spi = false;
  auto wr = [&](uint32_t a, uint32_t d) {
    if (spi) h.spi_write(a, d);
    else h.jtag_write(a, d);
    if (a == kAuxData) ++host_aux;
  };
  auto rd = [&](uint32_t a) {
    if (a == kAuxData) ++host_aux;
    return spi ? h.spi_read(a) : h.jtag_read(a);
  };
  h.bus_gen = [&](iw::BusPins& b) { h.random_bus(b); };

  h.jtag_init();
  for (int port = 0; port < 2; ++port) {
    spi = port == 1;
    const char* via = spi ? "SPI" : "JTAG";
    uint32_t ident = rd(kIdent);
    uint32_t want = 0x02u | (uint32_t(nwp) << 8) | (bscan ? 1u << 16 : 0u);
    IW_CHECK(h.chk, ident == want, "%s: identification 0x%08X, expected 0x%08X", via, ident, want);
    if (ident == want) ++cov_ident;
  }
  spi = false;
  IW_CHECK(h.chk, rd(kAuxAddr) == 0, "AUX_ADDR reset value");
  wr(kAuxAddr, 0xFFFFFFFFu);
  IW_CHECK(h.chk, rd(kAuxAddr) == 0x800000FFu, "AUX_ADDR after all ones reads 0x%08X, expected 0x800000FF",
           h.model.peek(kAuxAddr));

  for (uint64_t r = 0; r < reps && h.alive(); ++r) {
    for (int port = 0; port < 2; ++port) {
      spi = port == 1;
      const char* via = spi ? "SPI" : "JTAG";
      // A plain register of the companion: one write, one read, one port cycle each.
      const uint32_t idx = (uint32_t)h.rng.range(0, 0xEF), data = (uint32_t)h.rng.bits(32);
      wr(kAuxAddr, idx);
      uint64_t before = h.aux_accesses_;
      wr(kAuxData, data);
      IW_CHECK(h.chk, h.aux_accesses_ - before == 1, "%s: AUX_DATA write gave %llu aux_valid_o cycles", via,
               (unsigned long long)(h.aux_accesses_ - before));
      IW_CHECK(h.chk, h.aux_pins_.rdata(idx) == data, "%s: companion register 0x%02X holds 0x%08X, written 0x%08X",
               via, idx, h.aux_pins_.rdata(idx), data);
      if (h.aux_pins_.rdata(idx) == data) ++cov_write;
      before = h.aux_accesses_;
      uint32_t got = rd(kAuxData);
      IW_CHECK(h.chk, h.aux_accesses_ - before == 1, "%s: AUX_DATA read gave %llu aux_valid_o cycles", via,
               (unsigned long long)(h.aux_accesses_ - before));
      IW_CHECK(h.chk, got == data, "%s: AUX_DATA read of 0x%02X: 0x%08X, expected 0x%08X", via, idx, got, data);
      if (got == data) ++cov_read;
      IW_CHECK(h.chk, rd(kAuxAddr) == idx, "%s: INDEX moved without AUTOINC", via);

      // AUTOINC across 0xFF: writes at 0xFD, 0xFE, 0xFF (streams: they set the position)
      // and 0x00, then reads back from 0xFF and 0x00.
      const uint32_t start = 0xFD;
      uint32_t words[4];
      wr(kAuxAddr, kAuxAutoinc | start);
      for (int k = 0; k < 4; ++k) {
        words[k] = (uint32_t)h.rng.bits(32);
        wr(kAuxData, words[k]);
      }
      uint32_t after = rd(kAuxAddr);
      IW_CHECK(h.chk, after == (kAuxAutoinc | 0x01u), "%s: AUX_ADDR after four AUTOINC writes from 0xFD: 0x%08X", via,
               after);
      IW_CHECK(h.chk, h.aux_pins_.rdata(0x00) == words[3], "%s: companion register 0x00 after the wrap", via);
      if (after == (kAuxAutoinc | 0x01u) && h.aux_pins_.rdata(0x00) == words[3]) ++cov_wrap;
      // Stream 0xFF was set to position words[2]: reads pop words in order from it.
      wr(kAuxAddr, 0xFF);
      bool in_order = true;
      for (uint32_t k = 0; k < 5; ++k) {
        uint32_t want = iw::AuxCompanion::stream_word(0x0F, words[2] + k);
        uint32_t w = rd(kAuxData);
        IW_CHECK(h.chk, w == want, "%s: pop %u of stream 0xFF read 0x%08X, expected 0x%08X", via, k, w, want);
        in_order &= w == want;
      }
      if (in_order) ++cov_pop;
      // A stream read with AUTOINC: one pop of each of 0xF0..0xF3, then INDEX 0xF4.
      wr(kAuxAddr, kAuxAutoinc | 0xF0);
      for (uint32_t s = 0; s < 4; ++s) {
        uint32_t pin = h.aux_pins_.rdata(0xF0 + s);
        uint32_t w = rd(kAuxData);
        IW_CHECK(h.chk, w == pin, "%s: AUTOINC stream read at 0x%02X: 0x%08X, the companion showed 0x%08X", via,
                 0xF0 + s, w, pin);
      }
      IW_CHECK(h.chk, (rd(kAuxAddr) & 0xFFu) == 0xF4u, "%s: INDEX after four AUTOINC reads from 0xF0", via);
      // Random traffic: AUX and other registers, while the bus runs.
      for (int k = 0; k < 6; ++k) {
        uint64_t pick = h.rng.range(0, 3);
        if (pick == 0) wr(kAuxAddr, (uint32_t)h.rng.bits(32));
        else if (pick == 1) wr(kAuxData, (uint32_t)h.rng.bits(32));
        else if (pick == 2) rd(kAuxData);
        else {
          uint32_t a = (uint32_t)h.rng.bits(5);
          rd(a == kMboxData ? kAuxAddr : a);  // the mailbox pop is left to its own tests
        }
      }
    }
  }
  // Every host access to AUX_DATA was one aux_valid_o cycle.
  IW_CHECK(h.chk, h.aux_accesses_ == host_aux, "%llu AUX_DATA accesses sent, %llu aux_valid_o cycles seen",
           (unsigned long long)host_aux, (unsigned long long)h.aux_accesses_);
  std::printf("INFO cover aux_read=%llu\nINFO cover aux_write=%llu\nINFO cover aux_autoinc_wrap=%llu\n"
              "INFO cover aux_pop_on_edge=%llu\nINFO cover ident_v2=%llu\n",
              (unsigned long long)cov_read, (unsigned long long)cov_write, (unsigned long long)cov_wrap,
              (unsigned long long)cov_pop, (unsigned long long)cov_ident);
  IW_CHECK(h.chk, cov_read && cov_write && cov_wrap && cov_pop && cov_ident == 2,
           "cover points not all reached: read %llu write %llu wrap %llu pop %llu ident %llu",
           (unsigned long long)cov_read, (unsigned long long)cov_write, (unsigned long long)cov_wrap,
           (unsigned long long)cov_pop, (unsigned long long)cov_ident);
  return h.finish();
}
