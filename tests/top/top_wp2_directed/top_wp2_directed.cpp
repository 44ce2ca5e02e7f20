// Directed release 2.0 watchpoint tests through the pins (+test= selects one): range
// boundaries and exclusion, RANGE and CHAIN on the highest watchpoint and against a
// disabled neighbour, magnitude compares at 0, 0xFFFFFFFF and with masks, CHAIN
// sequences and every latch clear, the pass counter, new fields and PASS written in the
// cycle of a match, trig_o timing for every action, and ext_halt_i. Each case states the
// specification's expected outcome written out here; the harness also compares every
// output with the model on every clock, so a case whose outcome depends on the exact
// landing edge of a host write (a race) is decided by the model, and the test counts
// the races that met the edge they aim at.
#include "../harness/iw_top_harness.h"

namespace {

using namespace iw::reg;

class Directed {
 public:
  explicit Directed(iwtop::Harness& harness) : h(harness), nwp(harness.model.config().num_wp) {
    h.bus_gen = [this](iw::BusPins& b) { gen(b); };
    h.on_cycle = [this]() { observe(); };
  }

  int run(const std::string& test) {
    h.jtag_init();
    if (test == "range") test_range();
    else if (test == "magnitude") test_magnitude();
    else if (test == "chain") test_chain();
    else if (test == "pass") test_pass();
    else if (test == "fields") test_fields();
    else if (test == "trig") test_trig();
    else if (test == "ext") test_ext();
    else h.chk.fail("unknown +test=%s", test.c_str());
    // Plan points made of parts: reached when every part is.
    auto all_of = [&](const char* point, std::initializer_list<const char*> parts) {
      bool any = false;
      uint64_t least = ~0ull;
      for (const char* p : parts)
        if (covers_.count(p)) {
          any = true;
          least = std::min(least, covers_[p]);
        }
      if (any) covers_[point] = least;
    };
    all_of("chain_same_edge", {"chain_same_edge_halt", "chain_same_edge_dep", "chain_ctrl_race"});
    all_of("pass_write_same_edge", {"pass_write_decrement_edge", "pass_write_sampling_edge"});
    for (const auto& c : covers_) std::printf("INFO cover %s=%llu\n", c.first.c_str(), (unsigned long long)c.second);
    for (const auto& c : required_)
      IW_CHECK(h.chk, covers_[c] > 0, "cover point not reached: %s", c.c_str());
    return h.finish();
  }

 private:
  iwtop::Harness& h;
  const int nwp;
  std::map<std::string, uint64_t> covers_;
  std::vector<std::string> required_;

  void cover(const std::string& name, bool reached = true) {
    covers_[name] += reached ? 1 : 0;
  }
  void require(const std::string& name) {
    covers_[name] += 0;
    required_.push_back(name);
  }

  // ---- the bus: a queue of single cycles, or a stream called every clock -------------
  std::deque<iw::BusPins> queue_;
  std::function<iw::BusPins(uint64_t)> stream_;  // argument: clocks since the stream began
  uint64_t stream_start_ = 0;
  bool ext_hold_ = false;
  uint64_t last_driven_ = 0;

  void gen(iw::BusPins& b) {
    b = iw::BusPins{false, 0, 0, 0, 0};
    bool stalled = h.dut()->break_o && !h.bus_may_run_while_halted;
    if (!queue_.empty() && !(queue_.front().valid && stalled)) {
      b = queue_.front();
      queue_.pop_front();
      last_driven_ = h.cycle();
    } else if (stream_) {
      b = stream_(h.cycle() - stream_start_);
      if (b.valid && stalled) b.valid = false;
      last_driven_ = h.cycle();
    }
    if (ext_hold_) b.ext_halt = true;
  }
  static iw::BusPins cyc(uint32_t addr, uint32_t ctrl = 0x09, uint32_t data = 0, uint32_t ext = 0) {
    return iw::BusPins{true, addr, data, ctrl, ext};
  }
  static iw::BusPins ext_pulse() {
    iw::BusPins b{false, 0, 0, 0, 0};
    b.ext_halt = true;
    return b;
  }
  // Drives one cycle and returns just after the edge N that samples it.
  uint64_t present(const iw::BusPins& b) {
    queue_.push_back(b);
    h.run_until([&] { return queue_.empty() && h.cycle() > last_driven_; }, 200000, "a directed bus cycle");
    return h.cycle();
  }
  struct Outcome {
    bool brk, irq;
    uint32_t trig;
  };
  // One cycle; the pins after N+1.
  Outcome probe(const iw::BusPins& b) {
    present(b);
    h.run_cycles(1);
    Outcome o{(bool)h.dut()->break_o, (bool)h.dut()->monitor_irq_o, (uint32_t)h.dut()->trig_o};
    // trig_o is a one-clock pulse: low again after N+2 unless the next cycle fires.
    h.run_cycles(1);
    IW_CHECK(h.chk, h.dut()->trig_o == 0, "trig_o=0x%X one clock after a single fire", h.dut()->trig_o);
    return o;
  }

  // ---- per-clock observation ----------------------------------------------------------
  // A watched host write: its landing edge and what the compare ended there matched.
  uint32_t watch_addr_ = 0xFFFFFFFFu, watch_data_ = 0;
  uint64_t landed_ = 0;
  uint32_t landed_match_old_ = 0, landed_match_new_ = 0, landed_fired_ = 0;
  uint64_t trig_count_[3] = {}, trig_run_[3] = {}, trig_run_max_[3] = {};
  uint64_t break_falls_ = 0;
  bool prev_break_ = false;
  void observe() {
    const iw::HostAccess& a = h.last_acc;
    if (a.valid && a.write && a.addr == watch_addr_ && a.wdata == watch_data_ && !landed_) {
      landed_ = h.cycle();
      landed_match_old_ = h.model.last_matches();
      landed_fired_ = h.model.last_edge().fired;
      landed_match_new_ = h.model.matches();
    }
    for (int n = 0; n < nwp; ++n) {
      bool t = (h.dut()->trig_o >> n) & 1u;
      if (t) ++trig_count_[n];
      trig_run_[n] = t ? trig_run_[n] + 1 : 0;
      trig_run_max_[n] = std::max(trig_run_max_[n], trig_run_[n]);
    }
    if (prev_break_ && !h.dut()->break_o) ++break_falls_;
    prev_break_ = h.dut()->break_o;
  }

  // A host write posted over JTAG or SPI; `gen(k)` drives the bus k clocks after the
  // host's event (Update-DR fall or CS_n rise) until `tail` clocks after the landing.
  uint64_t race(bool spi, uint32_t addr, uint32_t data, const std::function<iw::BusPins(uint64_t)>& bus,
                uint64_t tail = 3) {
    watch_addr_ = addr;
    watch_data_ = data;
    landed_ = 0;
    uint64_t ev0 = spi ? h.last_spi_rise_cyc : h.last_jtag_update_cyc;
    if (spi) h.spi_frame(true, addr, data);
    else h.jtag_frame(true, addr, data);
    h.run_until([&] { return (spi ? h.last_spi_rise_cyc : h.last_jtag_update_cyc) != ev0; }, 400000,
                "the host event of a race");
    stream_start_ = h.cycle();
    stream_ = bus;
    h.run_until([&] { return landed_ && h.cycle() >= landed_ + tail; }, 200, "the landing of a race");
    stream_ = nullptr;
    if (spi) h.wait_spi();
    else h.wait_jtag();
    watch_addr_ = 0xFFFFFFFFu;
    return landed_;
  }

  // ---- host helpers -------------------------------------------------------------------
  bool use_spi_ = false;
  void wr(uint32_t addr, uint32_t data) {
    if (use_spi_) h.spi_write(addr, data);
    else h.jtag_write(addr, data);
    use_spi_ = !use_spi_;
  }
  uint32_t rd(uint32_t addr) {
    uint32_t v = use_spi_ ? h.spi_read(addr) : h.jtag_read(addr);
    use_spi_ = !use_spi_;
    return v;
  }
  uint32_t mode_bits_ = 0;  // MON_EN and DISABLE kept across resumes
  void resume() {
    wr(kCtrl, mode_bits_);
    wr(kCause, 0xFFFFFFFFu);
    IW_CHECK(h.chk, !h.dut()->break_o && !h.dut()->monitor_irq_o, "not resumed: break %d irq %d",
             h.dut()->break_o, h.dut()->monitor_irq_o);
  }
  void set_mode(uint32_t bits) {
    mode_bits_ = bits;
    wr(kCtrl, bits);
  }
  void all_off() {
    for (int n = 0; n < nwp; ++n) wr(wp(n, kCtrlValue), 0);
  }
  // Every register of watchpoint n, control value last.
  void set_wp(int n, uint32_t av, uint32_t am, uint32_t cv, uint32_t cm, uint32_t pass = 0,
              uint32_t dv = 0, uint32_t dm = 0xFFFFFFFFu) {
    wr(wp(n, kCtrlValue), 0);
    wr(wp(n, kAddrValue), av);
    wr(wp(n, kAddrMask), am);
    wr(wp(n, kDataValue), dv);
    wr(wp(n, kDataMask), dm);
    wr(wp(n, kCtrlMask), cm);
    wr(wp(n, kPass), pass);
    wr(wp(n, kCtrlValue), cv);
  }
  // A free-standing watchpoint: every control bit ignored, so only address and data
  // decide; ACTION and ADDR_MODE as given.
  static uint32_t cv_of(uint32_t act, uint32_t mode = kModeEq, uint32_t extra = 0) {
    return kWpcEnable | action(act) | addr_mode(mode) | extra;
  }
  uint32_t rand_addr() { return (uint32_t)h.rng.range(0x1000, 0xFFFF0000u); }
  bool need(int n, const char* test) {
    if (nwp >= n) return true;
    h.chk.fail("%s needs NUM_WP >= %d (this build has %d)", test, n, nwp);
    return false;
  }

  // ---- range: pairs, exclusion, disabled partner, the highest watchpoint --------------
  void test_range() {
    require("range_pair");
    require("range_exclude");
    require("range_partner_disabled");
    require("range_chain_highest");
    if (!need(2, "range")) return;
    for (int lo_wp = 0; lo_wp + 1 < nwp; ++lo_wp) {
      const int hi_wp = lo_wp + 1;
      for (int rep = 0; rep < 2; ++rep) {
        const uint32_t lo = rand_addr(), hi = lo + (uint32_t)h.rng.range(1, 2000);
        all_off();
        // The specification's example: the upper bound on watchpoint n+1, ADDR_MODE 10,
        // trigger only, its own control bits ignored; the lower bound on n, ADDR_MODE
        // 01, RANGE compared with value 1.
        set_wp(hi_wp, hi, 0, 0x1500, 0xFF);
        for (int exclude = 0; exclude < 2; ++exclude) {
          set_wp(lo_wp, lo, 0, exclude ? 0x300 : 0x380, 0x7F);
          for (uint32_t a : {lo - 1, lo, hi - 1, hi, hi + 1, lo + (uint32_t)h.rng.range(0, hi - lo - 1)}) {
            Outcome o = probe(cyc(a, (uint32_t)h.rng.bits(5)));
            bool in = lo <= a && a < hi;
            bool want = exclude ? (a >= lo && !(a < hi)) : in;
            IW_CHECK(h.chk, o.brk == want, "%s lo 0x%08X hi 0x%08X: A 0x%08X halt %d, expected %d",
                     exclude ? "exclusion" : "range", lo, hi, a, o.brk, want);
            IW_CHECK(h.chk, ((o.trig >> hi_wp) & 1u) == (a < hi), "range partner trig_o %d for A 0x%08X",
                     (o.trig >> hi_wp) & 1u, a);
            if (o.brk) {
              IW_CHECK(h.chk, rd(kCause) == (1u << lo_wp), "cause after a range halt");
              resume();
            }
            if (want) cover(exclude ? "range_exclude" : "range_pair");
          }
        }
        // RANGE value 1 with the partner disabled: never matches.
        wr(wp(hi_wp, kCtrlValue), 0x1500 & ~kWpcEnable);
        wr(wp(lo_wp, kCtrlValue), 0x380);
        bool any = false;
        for (uint32_t a : {lo, hi - 1, lo + (hi - lo) / 2}) any |= probe(cyc(a)).brk;
        IW_CHECK(h.chk, !any, "RANGE value 1 fired with watchpoint %d disabled", hi_wp);
        if (any) resume();
        else cover("range_partner_disabled");
      }
    }
    // The highest watchpoint: RANGE or CHAIN value 1 with mask 0 never matches; value 0
    // matches (the inputs are 0), so the set-up itself can fire.
    const int top = nwp - 1;
    all_off();
    const uint32_t x = rand_addr();
    for (uint32_t bits : {kWpcRange, kWpcChain, 0u}) {
      set_wp(top, x, 0xFFFFFFFFu, cv_of(kActHalt, kModeEq, bits), bits ? (0xFFu & ~bits) : 0x3Fu);
      bool brk = false;
      uint32_t trig = 0;
      for (int i = 0; i < 4; ++i) {
        Outcome o = probe(cyc((uint32_t)h.rng.bits(32), (uint32_t)h.rng.bits(5)));
        brk |= o.brk;
        trig |= o.trig;
        if (o.brk) resume();
      }
      IW_CHECK(h.chk, brk == (bits == 0) && ((trig >> top) & 1u) == (bits == 0),
               "highest watchpoint %d with %s value %d, mask 0: halt %d trig 0x%X", top,
               bits == kWpcChain ? "CHAIN" : "RANGE", bits != 0, brk, trig);
      if (bits && !brk) cover("range_chain_highest");
    }
  }

  // ---- magnitude compares ---------------------------------------------------------------
  void test_magnitude() {
    for (const char* c : {"addr_mode_eq", "addr_mode_ge", "addr_mode_lt", "addr_mode_ne", "addr_mode_masked"})
      require(c);
    struct Case {
      int mode;
      uint32_t v, m, a;
      bool want;
      const char* point;  // counted when the case passes
    };
    const uint32_t mid = rand_addr();
    const Case cases[] = {
        {kModeEq, mid, 0, mid, true, "addr_mode_eq"},
        {kModeEq, mid, 0, mid - 1, false, "addr_mode_eq"},
        {kModeEq, mid, 0, mid + 1, false, "addr_mode_eq"},
        {kModeEq, mid, 0xFF, mid ^ 0x5A, true, "addr_mode_eq"},
        {kModeGe, 0, 0, 0, true, "addr_mode_ge"},
        {kModeGe, 0, 0, 0xFFFFFFFFu, true, "addr_mode_ge"},
        {kModeGe, 0xFFFFFFFFu, 0, 0xFFFFFFFFu, true, "addr_mode_ge"},
        {kModeGe, 0xFFFFFFFFu, 0, 0xFFFFFFFEu, false, "addr_mode_ge"},
        {kModeGe, mid, 0, mid - 1, false, "addr_mode_ge"},
        {kModeGe, mid, 0, mid, true, "addr_mode_ge"},
        {kModeGe, mid, 0, mid + 1, true, "addr_mode_ge"},
        {kModeLt, 0, 0, 0, false, "addr_mode_lt"},
        {kModeLt, 0, 0, 0xFFFFFFFFu, false, "addr_mode_lt"},
        {kModeLt, 0xFFFFFFFFu, 0, 0xFFFFFFFEu, true, "addr_mode_lt"},
        {kModeLt, 0xFFFFFFFFu, 0, 0xFFFFFFFFu, false, "addr_mode_lt"},
        {kModeLt, mid, 0, mid - 1, true, "addr_mode_lt"},
        {kModeLt, mid, 0, mid, false, "addr_mode_lt"},
        {kModeLt, mid, 0, mid + 1, false, "addr_mode_lt"},
        {kModeNe, mid, 0, mid, false, "addr_mode_ne"},
        {kModeNe, mid, 0, mid - 1, true, "addr_mode_ne"},
        {kModeNe, mid, 0, mid + 1, true, "addr_mode_ne"},
        {kModeNe, 0, 0, 0, false, "addr_mode_ne"},
        {kModeNe, 0, 0, 0xFFFFFFFFu, true, "addr_mode_ne"},
        // Masked bits cleared on both sides: the outcome differs from an unmasked compare.
        {kModeGe, 0x000001FFu, 0xFF, 0x00000150u, true, "addr_mode_masked"},
        {kModeGe, 0x000001FFu, 0xFF, 0x000000FFu, false, "addr_mode_masked"},
        {kModeLt, 0x000001FFu, 0xFF, 0x00000180u, false, "addr_mode_masked"},
        {kModeLt, 0x00000100u, 0xFF, 0x000000FFu, true, "addr_mode_masked"},
        {kModeLt, 0xFFFFFF00u, 0xFF, 0xFFFFFEFFu, true, "addr_mode_masked"},
        {kModeNe, 0x12345600u, 0xFF, 0x123456FFu, false, "addr_mode_masked"},
        // Address mask all ones: 01 always holds, 10 and 11 never do.
        {kModeGe, mid, 0xFFFFFFFFu, (uint32_t)h.rng.bits(32), true, "addr_mode_masked"},
        {kModeLt, mid, 0xFFFFFFFFu, (uint32_t)h.rng.bits(32), false, "addr_mode_masked"},
        {kModeNe, mid, 0xFFFFFFFFu, (uint32_t)h.rng.bits(32), false, "addr_mode_masked"},
    };
    all_off();
    for (int rep = 0; rep < 2; ++rep)
      for (const Case& c : cases) {
        set_wp(0, c.v, c.m, cv_of(rep ? kActHaltAlways : kActHalt, (uint32_t)c.mode), 0xFF);
        Outcome o = probe(cyc(c.a, (uint32_t)h.rng.bits(5), (uint32_t)h.rng.bits(32)));
        IW_CHECK(h.chk, o.brk == c.want && (o.trig & 1u) == c.want,
                 "ADDR_MODE %d V 0x%08X M 0x%08X A 0x%08X: halt %d trig %d, expected %d", c.mode, c.v, c.m,
                 c.a, o.brk, o.trig & 1u, c.want);
        if (o.brk) resume();
        if (o.brk == c.want) cover(c.point);
      }
  }

  // ---- CHAIN --------------------------------------------------------------------------
  // Watchpoint 1 on A, trigger only; watchpoint 0 on B with CHAIN value 1 compared
  // (mask 0xBF), halting. Returns the halts of the sequence.
  std::string run_seq(const std::string& seq, uint32_t a_addr, uint32_t b_addr, uint32_t c_addr = 0) {
    std::string out;
    for (char ch : seq) {
      uint32_t addr = ch == 'A' ? a_addr : ch == 'B' ? b_addr : c_addr;
      Outcome o = probe(cyc(addr));
      out += o.brk ? 'H' : '.';
      if (o.brk) resume();
    }
    return out;
  }
  void expect_seq(const char* what, const std::string& seq, const std::string& want, uint32_t a, uint32_t b,
                  uint32_t c = 0) {
    std::string got = run_seq(seq, a, b, c);
    IW_CHECK(h.chk, got == want, "%s: sequence %s halts %s, expected %s", what, seq.c_str(), got.c_str(),
             want.c_str());
  }
  void test_chain() {
    for (const char* c : {"chain_sequence", "chain_clear_ctrl", "chain_clear_halt", "chain_clear_dep",
                          "chain_same_edge_halt", "chain_same_edge_dep", "chain_ctrl_race"})
      require(c);
    if (nwp >= 3) require("chain_three");
    if (!need(2, "chain")) return;
    const uint32_t a = rand_addr(), b = a + 0x40;
    all_off();
    set_wp(1, a, 0, 0x1100, 0xFF);  // ENABLE, trigger only
    set_wp(0, b, 0, 0x140, 0xBF);   // ENABLE, CHAIN value 1; only CHAIN compared
    expect_seq("B before A", "B", ".", a, b);
    expect_seq("A then B", "AB", ".H", a, b);
    cover("chain_sequence");
    // With the dependent trigger only (no halt start), its fire alone clears the latch:
    // the next B needs a new A.
    wr(wp(0, kCtrlValue), 0x1140);
    {
      Outcome o1 = probe(cyc(a)), o2 = probe(cyc(b)), o3 = probe(cyc(b));
      IW_CHECK(h.chk, (o1.trig & 3u) == 2u && (o2.trig & 3u) == 1u && (o3.trig & 3u) == 0u,
               "A, B, B with a trigger-only dependent: trig_o 0x%X 0x%X 0x%X, expected 2 1 0", o1.trig, o2.trig,
               o3.trig);
      if ((o2.trig & 1u) && !(o3.trig & 1u)) cover("chain_clear_dep");
    }
    wr(wp(0, kCtrlValue), 0x140);
    expect_seq("A, A, B", "AAB", "..H", a, b);
    // A write of watchpoint 1's control value clears the latch.
    probe(cyc(a));
    IW_CHECK(h.chk, h.model.chain_latch(1), "model: latch not set by A");
    wr(wp(1, kCtrlValue), 0x1100);
    expect_seq("A, control write, B", "B", ".", a, b);
    cover("chain_clear_ctrl");
    // A halt start (DBGRQ) clears it.
    probe(cyc(a));
    wr(kCtrl, kCtrlDbgrq);
    IW_CHECK(h.chk, h.dut()->break_o, "DBGRQ did not halt");
    resume();
    expect_seq("A, DBGRQ halt, B", "B", ".", a, b);
    // A halt start by ext_halt_i clears it.
    probe(cyc(a));
    probe(ext_pulse());
    IW_CHECK(h.chk, h.dut()->break_o, "ext_halt_i did not halt");
    resume();
    expect_seq("A, external halt, B", "B", ".", a, b);
    cover("chain_clear_halt");
    // A set meeting a halt start on the same edge: the clear wins.
    {
      iw::BusPins both = cyc(a);
      both.ext_halt = true;
      Outcome o = probe(both);
      IW_CHECK(h.chk, o.brk && (o.trig & 2u), "A with ext_halt_i: halt %d trig 0x%X", o.brk, o.trig);
      resume();
      expect_seq("A on the edge of a halt start, B", "B", ".", a, b);
      cover("chain_same_edge_halt");
    }
    // A set meeting the dependent's fire on the same edge: the set wins. Both
    // watchpoints on one address X, the dependent trigger only.
    {
      const uint32_t x = rand_addr();
      all_off();
      set_wp(1, x, 0, 0x1100, 0xFF);
      set_wp(0, x, 0, 0x1140, 0xBF);
      Outcome o1 = probe(cyc(x));
      Outcome o2 = probe(cyc(x));
      Outcome o3 = probe(cyc(x));
      IW_CHECK(h.chk, (o1.trig & 3u) == 2u && (o2.trig & 3u) == 3u && (o3.trig & 3u) == 3u,
               "X, X, X with both on X: trig_o 0x%X 0x%X 0x%X, expected 2 3 3", o1.trig, o2.trig, o3.trig);
      if ((o3.trig & 3u) == 3u) cover("chain_same_edge_dep");
    }
    // The chain source's control value written on the edge it fires: A presented at a
    // random offset from the host event, B well after the landing. The clear wins when
    // the write lands on A's fire edge; a fire after the landing sets the latch again.
    all_off();
    set_wp(1, a, 0, 0x1100, 0xFF);
    set_wp(0, b, 0, 0x140, 0xBF);
    const uint64_t reps = h.args.num("reps", 24);
    for (uint64_t r = 0; r < reps; ++r) {
      const uint64_t at = h.rng.range(1, 3);
      uint64_t a_edge = 0;
      race(r & 1, wp(1, kCtrlValue), 0x1100, [&](uint64_t k) {
        if (k == at) {
          a_edge = h.cycle() + 2;  // sampled at the next edge, fires on the one after
          return cyc(a);
        }
        return iw::BusPins{false, 0, 0, 0, 0};
      }, 6);
      Outcome o = probe(cyc(b));
      bool want = a_edge > landed_;  // A's fire after the landing sets the latch
      IW_CHECK(h.chk, o.brk == want, "control write landing at %llu, A fired at %llu: B halt %d, expected %d",
               (unsigned long long)landed_, (unsigned long long)a_edge, o.brk, want);
      if (a_edge == landed_) cover("chain_ctrl_race");
      if (o.brk) resume();
    }
    if (nwp >= 3) {
      // A three-step sequence: 2 watches A (trigger), 1 watches B after A (trigger), 0
      // watches C after B (halt).
      const uint32_t c = a + 0x80;
      all_off();
      set_wp(2, a, 0, 0x1100, 0xFF);
      set_wp(1, b, 0, 0x1140, 0xBF);
      set_wp(0, c, 0, 0x140, 0xBF);
      expect_seq("three steps A B C", "ABC", "..H", a, b, c);
      expect_seq("three steps B A C", "BAC", "...", a, b, c);
      expect_seq("three steps A C B C", "ACBC", "...H", a, b, c);
      cover("chain_three");
    }
  }

  // ---- pass counter -------------------------------------------------------------------
  void test_pass() {
    for (const char* c : {"pass_count_0", "pass_count_1", "pass_count_many", "pass_readback", "pass_ffff",
                          "pass_halted", "pass_write_decrement_edge", "pass_write_sampling_edge"})
      require(c);
    const uint32_t x = rand_addr();
    all_off();
    set_wp(0, x, 0, cv_of(kActTrigger), 0xFF);
    for (uint32_t pass : {0u, 1u, (uint32_t)h.rng.range(2, 6)}) {
      wr(wp(0, kPass), pass);
      bool ok = true;
      for (uint32_t k = 0; k < pass; ++k) {
        Outcome o = probe(cyc(x));
        ok &= (o.trig & 1u) == 0;
        uint32_t left = rd(wp(0, kPass));
        IW_CHECK(h.chk, left == pass - k - 1, "PASS %u: after %u matches reads %u, expected %u", pass, k + 1, left,
                 pass - k - 1);
        cover("pass_readback", left == pass - k - 1);
      }
      Outcome o = probe(cyc(x));
      Outcome again = probe(cyc(x));
      ok &= (o.trig & 1u) && (again.trig & 1u);
      IW_CHECK(h.chk, ok, "PASS %u: the fire did not come on match %u alone (then on every match)", pass, pass + 1);
      IW_CHECK(h.chk, rd(wp(0, kPass)) == 0, "PASS not 0 after the fire");
      if (ok) cover(pass == 0 ? "pass_count_0" : pass == 1 ? "pass_count_1" : "pass_count_many");
    }
    // PASS = 0xFFFF: 65535 matches pass, the 65536th fires.
    {
      wr(wp(0, kPass), 0xFFFFFFFFu);  // bits 31:16 ignored
      IW_CHECK(h.chk, rd(wp(0, kPass)) == 0xFFFF, "PASS written with all ones reads 0x%X", h.model.peek(wp(0, kPass)));
      uint64_t sent = 0;
      const uint64_t t0 = trig_count_[0];
      stream_ = [&](uint64_t) {
        if (sent >= 65535) return iw::BusPins{false, 0, 0, 0, 0};
        ++sent;
        return cyc(x, (uint32_t)h.rng.bits(5));
      };
      stream_start_ = h.cycle();
      h.run_until([&] { return sent >= 65535; }, 200000, "65535 matches");
      h.run_cycles(3);
      stream_ = nullptr;
      const uint64_t passed = trig_count_[0] - t0;
      uint32_t left = rd(wp(0, kPass));
      Outcome o = probe(cyc(x));
      IW_CHECK(h.chk, passed == 0 && left == 0 && (o.trig & 1u), "PASS 0xFFFF: %llu fires in 65535 matches, "
               "%u left, fire on the 65536th %d", (unsigned long long)passed, left, o.trig & 1u);
      if (passed == 0 && (o.trig & 1u)) cover("pass_ffff");
    }
    // Matches while halted do not count (the bus is driven against a halted block here).
    {
      wr(wp(0, kPass), 3);
      wr(kCtrl, kCtrlDbgrq);
      h.bus_may_run_while_halted = true;
      uint32_t trig = 0;
      for (int i = 0; i < 5; ++i) trig |= probe(cyc(x)).trig;
      h.bus_may_run_while_halted = false;
      uint32_t left = rd(wp(0, kPass));
      IW_CHECK(h.chk, left == 3 && !(trig & 1u), "matches while halted: PASS %u, trig 0x%X; expected 3, none", left,
               trig);
      if (left == 3 && !(trig & 1u)) cover("pass_halted");
      resume();
    }
    // PASS written while matches arrive every clock: the written count is loaded on the
    // landing edge and the decrement of that edge is lost; the count then falls by one
    // per later counted match, and fires once it is 0.
    const uint64_t reps = h.args.num("reps", 24);
    for (uint64_t r = 0; r < reps; ++r) {
      wr(wp(0, kPass), (uint32_t)h.rng.range(0, 40));
      const uint32_t k = (uint32_t)h.rng.range(1, 12);
      uint64_t matches_after = 0, fires_after = 0;
      const uint64_t t0 = trig_count_[0];
      (void)t0;
      bool gap = h.rng.chance(0.3);
      std::vector<uint64_t> sampled;  // sampling edges of the driven matches
      race(r & 1, wp(0, kPass), k, [&](uint64_t i) {
        if (gap && (i & 1)) return iw::BusPins{false, 0, 0, 0, 0};
        sampled.push_back(h.cycle() + 1);
        return cyc(x);
      }, 8);
      // Matches sampled at or after the landing edge are compared against the new count.
      for (uint64_t s : sampled)
        if (s >= landed_) ++matches_after;
      fires_after = matches_after > k ? matches_after - k : 0;
      uint32_t left = rd(wp(0, kPass));
      uint32_t want = matches_after >= k ? 0 : k - (uint32_t)matches_after;
      IW_CHECK(h.chk, left == want, "PASS %u written at edge %llu with %llu matches after it: reads %u, expected %u",
               k, (unsigned long long)landed_, (unsigned long long)matches_after, left, want);
      (void)fires_after;
      if (landed_match_old_ & 1u) cover("pass_write_decrement_edge");
      if (landed_match_new_ & 1u) cover("pass_write_sampling_edge");
    }
  }

  // ---- new fields written in the cycle of a match ---------------------------------------
  // Old and new control values such that a mix of their bits would halt where neither
  // does: the bus shows the same matching cycle every clock while the write lands.
  void test_fields() {
    for (const char* c : {"field_addr_mode_same_edge", "field_range_same_edge", "field_chain_same_edge",
                          "field_action_same_edge", "field_ctrl_mask_same_edge"})
      require(c);
    if (!need(2, "fields")) return;
    const uint64_t reps = h.args.num("reps", 8);
    struct Variant {
      const char* point;
      uint32_t old_cv, new_cv;
      uint32_t cm;
      bool partner;  // watchpoint 1 enabled on the same address (trigger only)
      int reg = kCtrlValue;
      uint32_t old_cm = 0, new_cm = 0;
    };
    const Variant variants[] = {
        // mode 00 trigger (matches) -> mode 11 halt (no match); new action with old mode halts.
        {"field_addr_mode_same_edge", cv_of(kActTrigger, kModeEq), cv_of(kActHalt, kModeNe), 0x3F, false},
        // RANGE value 1 with the partner matching, trigger -> RANGE value 0, halt.
        {"field_range_same_edge", cv_of(kActTrigger, kModeEq, kWpcRange), cv_of(kActHalt, kModeEq), 0x7F, true},
        // CHAIN value 0 with latch 0, trigger -> CHAIN value 1, halt.
        {"field_chain_same_edge", cv_of(kActTrigger), cv_of(kActHaltAlways, kModeEq, kWpcChain), 0xBF, false},
        // ACTION trigger -> ACTION monitor (old mode); ENABLE dropped with it.
        {"field_action_same_edge", cv_of(kActTrigger), action(kActHaltAlways), 0xFF, false},
        // Control mask: RANGE ignored (matches) -> RANGE compared with value 0 against a
        // matching partner (no match).
        {"field_ctrl_mask_same_edge", cv_of(kActTrigger), 0, 0, true, kCtrlMask, 0xFF, 0x7F},
    };
    for (const Variant& v : variants) {
      for (uint64_t r = 0; r < reps; ++r) {
        const uint32_t x = rand_addr();
        all_off();
        if (v.partner) set_wp(1, x, 0, 0x1100, 0xFF);
        if (v.reg == kCtrlValue) set_wp(0, x, 0, v.old_cv, v.cm);
        else set_wp(0, x, 0, v.old_cv, v.old_cm);
        uint32_t new_value = v.reg == kCtrlValue ? v.new_cv : v.new_cm;
        race(r & 1, wp(0, v.reg), new_value, [&](uint64_t) { return cyc(x, (uint32_t)h.rng.bits(5)); }, 3);
        // Old compare before the landing (trigger only), new compare after it (no
        // match): a halt could only come from a mix of old and new bits.
        IW_CHECK(h.chk, !h.dut()->break_o, "%s: halted after the write landed at edge %llu", v.point,
                 (unsigned long long)landed_);
        if (h.dut()->break_o) resume();
        if (landed_match_old_ & 1u) cover(v.point);
      }
    }
  }

  // ---- trig_o and the actions -----------------------------------------------------------
  void test_trig() {
    for (const char* c : {"action_00", "action_01", "action_10", "action_11", "trig_pulse", "trig_consecutive"})
      require(c);
    const uint32_t x = rand_addr();
    all_off();
    for (int mon = 0; mon < 2; ++mon) {
      set_mode(mon ? kCtrlMonEn : 0);
      for (uint32_t act = 0; act < 4; ++act) {
        for (int n = 0; n < nwp; ++n) {
          all_off();
          set_wp(n, x, 0, cv_of(act), 0xFF);
          iw::BusPins c = cyc(x, (uint32_t)h.rng.bits(5), (uint32_t)h.rng.bits(32), (uint32_t)h.rng.bits(3));
          Outcome o = probe(c);
          bool halt = act == kActHaltAlways || (act == kActHalt && !mon);
          bool event = act == kActMonitor || (act == kActHalt && mon);
          IW_CHECK(h.chk, o.trig == (1u << n) && o.brk == halt && o.irq == event,
                   "watchpoint %d ACTION %u MON_EN %d: trig 0x%X halt %d irq %d, expected 0x%X %d %d", n, act, mon,
                   o.trig, o.brk, o.irq, 1u << n, halt, event);
          uint32_t cause = rd(kCause), cap = rd(kHitCtrl);
          uint32_t want_cause = halt ? 1u << n : event ? 1u << (kCauseMonLsb + n) : 0u;
          // A trigger-only fire captures nothing: VALID stays 0 (the other fields keep
          // the last capture's values).
          uint32_t want_cap = (1u << kHitValidBit) | (1u << (kHitWpLsb + n)) |
                              ((c.ext & ((1u << nwp) - 1u)) << kHitExternLsb) | c.ctrl;
          bool cap_ok = (halt || event) ? cap == want_cap : (cap >> kHitValidBit) == 0;
          IW_CHECK(h.chk, cause == want_cause && cap_ok,
                   "watchpoint %d ACTION %u MON_EN %d: cause 0x%X capture 0x%08X, expected 0x%X 0x%08X", n, act, mon,
                   cause, cap, want_cause, want_cap);
          if (o.trig == (1u << n)) {
            cover("trig_pulse");
            cover(std::string("action_") + (act & 2 ? "1" : "0") + (act & 1 ? "1" : "0"));
          }
          if (halt || event) resume();
        }
      }
    }
    set_mode(0);
    // Consecutive fires (trigger only): trig_o high on each of the clocks.
    all_off();
    set_wp(0, x, 0, cv_of(kActTrigger), 0xFF);
    const uint64_t t0 = trig_count_[0];
    trig_run_max_[0] = 0;
    for (int i = 0; i < 5; ++i) queue_.push_back(cyc(x));
    h.run_until([&] { return queue_.empty(); }, 1000, "five cycles");
    h.run_cycles(6);
    IW_CHECK(h.chk, trig_count_[0] - t0 == 5 && trig_run_max_[0] == 5,
             "five fires on consecutive cycles: %llu trig_o clocks, longest run %llu",
             (unsigned long long)(trig_count_[0] - t0), (unsigned long long)trig_run_max_[0]);
    if (trig_count_[0] - t0 == 5 && trig_run_max_[0] == 5) cover("trig_consecutive");
  }

  // ---- ext_halt_i -----------------------------------------------------------------------
  void test_ext() {
    for (const char* c : {"ext_halt", "ext_while_halted", "ext_clear_loses", "ext_with_disable_mon", "ext_with_fire"})
      require(c);
    all_off();
    for (uint32_t mode : {0u, kCtrlDisable, kCtrlMonEn, kCtrlDisable | kCtrlMonEn}) {
      set_mode(mode);
      uint64_t n = present(ext_pulse());
      IW_CHECK(h.chk, !h.dut()->break_o, "break_o at the edge that samples ext_halt_i");
      h.run_cycles(1);
      IW_CHECK(h.chk, h.dut()->break_o && h.dut()->freeze_o, "ext_halt_i sampled at %llu: no halt at N+1",
               (unsigned long long)n);
      uint32_t cause = rd(kCause), cap = rd(kHitCtrl);
      IW_CHECK(h.chk, cause == (1u << kCauseExtBit), "cause 0x%X after ext_halt_i", cause);
      IW_CHECK(h.chk, (cap >> kHitValidBit) && ((cap >> kHitExtBit) & 1u) && ((cap >> kHitWpLsb) & 7u) == 0,
               "capture 0x%08X after ext_halt_i", cap);
      if (h.dut()->break_o && cause == (1u << kCauseExtBit)) cover(mode ? "ext_with_disable_mon" : "ext_halt");
      resume();
    }
    set_mode(0);
    // While halted by a watchpoint and by REQ: EXT set, no second halt start, the
    // capture unchanged.
    const uint32_t x = rand_addr();
    set_wp(0, x, 0, cv_of(kActHalt), 0xFF);
    for (int by_req = 0; by_req < 2; ++by_req) {
      if (by_req) wr(kCtrl, kCtrlDbgrq);
      else probe(cyc(x));
      IW_CHECK(h.chk, h.dut()->break_o, "not halted before the ext_halt_i pulse");
      uint32_t cap_before = rd(kHitCtrl);
      uint64_t falls = break_falls_;
      present(ext_pulse());
      h.run_cycles(2);
      uint32_t cause = rd(kCause), cap = rd(kHitCtrl);
      uint32_t want = (by_req ? 1u << kCauseReqBit : 1u) | (1u << kCauseExtBit);
      IW_CHECK(h.chk, cause == want && cap == cap_before && break_falls_ == falls && h.dut()->break_o,
               "ext_halt_i while halted by %s: cause 0x%X (expected 0x%X), capture 0x%08X (was 0x%08X), break fell %llu",
               by_req ? "REQ" : "WP0", cause, want, cap, cap_before, (unsigned long long)(break_falls_ - falls));
      if (cause == want && cap == cap_before) cover("ext_while_halted");
      resume();
    }
    // Held high across a resume: the EXT clear loses, the block stays halted until the
    // pin falls and EXT is cleared.
    {
      ext_hold_ = true;
      h.run_cycles(3);
      IW_CHECK(h.chk, h.dut()->break_o, "ext_halt_i held: not halted");
      wr(kCtrl, 0);
      wr(kCause, 0xFFFFFFFFu);
      uint32_t cause = rd(kCause);
      IW_CHECK(h.chk, h.dut()->break_o && cause == (1u << kCauseExtBit),
               "EXT clear while ext_halt_i is high: break %d cause 0x%X", h.dut()->break_o, cause);
      if (h.dut()->break_o) cover("ext_clear_loses");
      ext_hold_ = false;
      h.run_cycles(2);
      IW_CHECK(h.chk, h.dut()->break_o, "break_o fell with the pin alone, EXT not cleared");
      resume();
    }
    // ext_halt_i meeting a monitor event on the same cycle: both in the capture.
    {
      set_wp(0, x, 0, cv_of(kActMonitor), 0xFF);
      iw::BusPins both = cyc(x, 0x0B);
      both.ext_halt = true;
      Outcome o = probe(both);
      uint32_t cause = rd(kCause), cap = rd(kHitCtrl);
      uint32_t want_cap = (1u << kHitValidBit) | (1u << kHitExtBit) | (1u << kHitWpLsb) | 0x0Bu;
      IW_CHECK(h.chk, o.brk && cause == ((1u << kCauseExtBit) | (1u << kCauseMonLsb)) && cap == want_cap,
               "ext_halt_i with a monitor fire: halt %d cause 0x%X capture 0x%08X (expected 0x%08X)", o.brk, cause,
               cap, want_cap);
      if (cap == want_cap) cover("ext_with_fire");
      resume();
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  iwtop::Harness h(argc, argv, "top_wp2_directed");
  Directed d(h);
  return d.run(h.args.str("test", "range"));
}
