// Watchpoint registers rewritten over SPI while the bus runs. Each round changes one
// value register (address, data or control value of watchpoint 0) in two bits, and
// the bus presents, on every clock, one of the two values that mix old and new bits
// in that register, with every other field matching exactly: a compare that saw a
// mixed value would hit, while neither the old nor the new value hits. No halt may
// ever happen, and the model, which sees each write land whole, must agree.
#include "../harness/iw_top_harness.h"

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_spi_reconfig");
  using namespace iw::reg;
  const uint64_t rounds = h.args.num("rounds", 150);

  // Compared fields: address, data, {EXTERN pin 0, C[4:0]}; every mask 0.
  uint32_t value[3] = {(uint32_t)h.rng.bits(32), (uint32_t)h.rng.bits(32),
                       (uint32_t)h.rng.bits(6)};
  const int width[3] = {32, 32, 6};
  const uint32_t reg_of[3] = {wp(0, kAddrValue), wp(0, kDataValue), wp(0, kCtrlValue)};
  auto reg_word = [&](int field, uint32_t v) { return field == 2 ? (kWpcEnable | v) : v; };

  h.jtag_init();
  h.spi_write(kCtrl, kCtrlDisable);  // no compare while the set-up is incomplete
  h.spi_write(wp(0, kAddrMask), 0);
  h.spi_write(wp(0, kDataMask), 0);
  h.spi_write(wp(0, kCtrlMask), 0);
  for (int f = 0; f < 3; ++f) h.spi_write(reg_of[f], reg_word(f, value[f]));
  for (int f = 0; f < 3; ++f)
    IW_CHECK(h.chk, h.spi_read(reg_of[f]) == reg_word(f, value[f]), "read-back of register 0x%02X",
             reg_of[f]);

  // The bus: field `target` shows old ^ bit a or old ^ bit b; the others match.
  int target = 0;
  uint32_t mix[2] = {value[0] ^ 1u, value[0] ^ 2u};
  h.bus_gen = [&](iw::BusPins& b) {
    b.valid = !h.dut()->break_o && h.rng.chance(0.9);
    uint32_t f[3] = {value[0], value[1], value[2]};
    f[target] = mix[h.rng.range(0, 1)];
    b.addr = f[0];
    b.data = f[1];
    b.ctrl = f[2] & 31;
    b.ext = ((f[2] >> 5) & 1) | (uint32_t(h.rng.bits(2)) << 1);  // pin 0 is watchpoint 0's
  };
  uint64_t halts = 0;
  h.on_cycle = [&]() {
    if (h.dut()->break_o || h.dut()->freeze_o) ++halts;
  };

  h.spi_write(kCtrl, 0);  // compare on
  h.run_cycles(50);
  for (uint64_t r = 0; r < rounds && h.alive(); ++r) {
    int field = (int)h.rng.range(0, 2);
    int a = (int)h.rng.range(0, width[field] - 1);
    int b = (int)h.rng.range(0, width[field] - 2);
    if (b >= a) ++b;
    uint32_t old_value = value[field];
    uint32_t new_value = old_value ^ (1u << a) ^ (1u << b);
    // Present the mixes of old and new before the write is sent, and keep them until
    // the next round: neither old nor new matches them.
    target = field;
    mix[0] = old_value ^ (1u << a);
    mix[1] = old_value ^ (1u << b);
    h.run_cycles(h.rng.range(2, 20));
    h.spi_frame(true, reg_of[field], reg_word(field, new_value));
    h.wait_spi();
    value[field] = new_value;
    if (r % 16 == 15)
      IW_CHECK(h.chk, h.spi_read(reg_of[field]) == reg_word(field, new_value),
               "read-back of register 0x%02X", reg_of[field]);
  }
  h.run_cycles(20);
  IW_CHECK(h.chk, halts == 0, "break_o or freeze_o high on %llu clocks: a mixed value was compared",
           (unsigned long long)halts);
  IW_CHECK(h.chk, h.jtag_read(kCause) == 0, "halt cause not 0");
  IW_CHECK(h.chk, (h.jtag_read(kHitCtrl) >> kHitValidBit) == 0, "hit capture VALID");
  std::printf("MEASURE rounds=%llu halted_clocks=%llu\n", (unsigned long long)rounds,
              (unsigned long long)halts);
  return h.finish();
}
