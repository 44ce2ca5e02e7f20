// Unit test of iw_mailbox against a C++ model written from the specification
// ("Register map", mailbox control and data; "Units and their interfaces", iw_mailbox;
// "Top-level ports", mbox_c2h_ready_o): one host-to-chip and one chip-to-host word, their
// full bits, the sticky W1C flags, and mbox_c2h_ready_o at 0 while rst_ni is low, rising
// on the first clk_i edge after the release, so that a chip word offered across a reset
// is taken on the edge after that one.
#include <cstdio>
#include <memory>

#include "Viw_mailbox.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

// Inputs of one clock edge.
struct Inputs {
  bool push = false;
  bool pop = false;
  uint32_t wdata = 0;
  unsigned flag_clr = 0;  // bit 0 H2C_OVERFLOW, bit 1 C2H_EMPTY_READ
  bool h2c_ready = false;
  uint32_t c2h_data = 0;
  bool c2h_valid = false;
};

enum Cover {
  kPushOk,
  kTake,
  kOverflow,
  kOverflowWithTake,
  kChipPush,
  kChipHeldOff,
  kPopOk,
  kEmptyRead,
  kEmptyReadWithChipPush,
  kOverflowClear,
  kEmptyReadClear,
  kOverflowSetWins,
  kEmptyReadSetWins,
  kRstMidTraffic,
  kOfferInReset,
  kOfferOnReleaseEdge,
  kTakeAfterRelease,
  kCoverCount
};
const char* kCoverName[kCoverCount] = {
    "push_ok",        "take",           "overflow",           "overflow_with_take",
    "chip_push",      "chip_held_off",  "pop_ok",             "empty_read",
    "empty_read_with_chip_push",        "overflow_clear",     "empty_read_clear",
    "overflow_set_wins", "empty_read_set_wins", "rst_mid_traffic",
    "offer_in_reset",    "offer_on_release_edge",            "take_after_release"};

// Reference model: the state after each rising edge.
struct Model {
  bool h2c_full = false;
  bool c2h_full = false;
  bool overflow = false;
  bool empty_read = false;
  uint32_t h2c_data = 0;
  uint32_t c2h_data = 0;
  // mbox_c2h_ready_o, a flop: 0 in reset ("Top-level ports": 0 while the mailbox cannot
  // store a word), then NOT C2H_FULL as after each edge, so it rises on the first edge
  // after the release.
  bool c2h_ready = false;
  // Edges since the last release (1 on the first edge after it), and whether the chip
  // offered a word on that first edge.
  uint64_t edges_since_release = 0;
  bool offered_on_release_edge = false;
  bool hit[kCoverCount] = {};
  // Words passed each way (their data is compared on every clock while held).
  uint64_t n_push = 0, n_take = 0, n_chip_in = 0, n_pop = 0, n_overflow = 0, n_empty_read = 0;

  void reset() {
    h2c_full = c2h_full = overflow = empty_read = false;
    c2h_ready = false;
    edges_since_release = 0;
    offered_on_release_edge = false;
  }

  void edge(const Inputs& in) {
    // Host-to-chip: a write is taken only when H2C_FULL is clear before the edge; the
    // chip takes the word on an edge with valid (= H2C_FULL) and ready.
    bool take = h2c_full && in.h2c_ready;
    bool push_ok = in.push && !h2c_full;
    bool overflow_set = in.push && h2c_full;
    // Chip-to-host: a chip word is taken with valid and ready as it stood before the
    // edge; a host read pops a full word, or finds it empty.
    bool chip_in = in.c2h_valid && c2h_ready;
    bool pop_ok = in.pop && c2h_full;
    bool empty_set = in.pop && !c2h_full;

    n_push += push_ok;
    n_take += take;
    n_chip_in += chip_in;
    n_pop += pop_ok;
    n_overflow += overflow_set;
    n_empty_read += empty_set;
    if (push_ok) hit[kPushOk] = true;
    if (take) hit[kTake] = true;
    if (overflow_set) hit[kOverflow] = true;
    if (overflow_set && take) hit[kOverflowWithTake] = true;
    if (chip_in) hit[kChipPush] = true;
    if (in.c2h_valid && c2h_full) hit[kChipHeldOff] = true;
    ++edges_since_release;
    if (in.c2h_valid && edges_since_release == 1) {
      hit[kOfferOnReleaseEdge] = true;
      offered_on_release_edge = true;
    }
    if (chip_in && edges_since_release == 2 && offered_on_release_edge)
      hit[kTakeAfterRelease] = true;
    if (pop_ok) hit[kPopOk] = true;
    if (empty_set) hit[kEmptyRead] = true;
    if (empty_set && chip_in) hit[kEmptyReadWithChipPush] = true;
    if ((in.flag_clr & 1) && overflow && !overflow_set) hit[kOverflowClear] = true;
    if ((in.flag_clr & 2) && empty_read && !empty_set) hit[kEmptyReadClear] = true;
    if ((in.flag_clr & 1) && overflow_set) hit[kOverflowSetWins] = true;
    if ((in.flag_clr & 2) && empty_set) hit[kEmptyReadSetWins] = true;

    if (push_ok) {
      h2c_data = in.wdata;
      h2c_full = true;
    } else if (take) {
      h2c_full = false;
    }
    if (chip_in) {
      c2h_data = in.c2h_data;
      c2h_full = true;
    } else if (pop_ok) {
      c2h_full = false;
    }
    // W1C: an event on the same edge wins over the clear.
    overflow = overflow_set ? true : ((in.flag_clr & 1) ? false : overflow);
    empty_read = empty_set ? true : ((in.flag_clr & 2) ? false : empty_read);
    c2h_ready = !c2h_full;
  }
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        checker_("mailbox"),
        watchdog_(checker_, args_.num("watchdog", 10000000)),
        sched_(rng_),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    top_.reset(new Viw_mailbox(ctx_.get()));
    uint64_t period = args_.num("clk_ps", 2000);
    clk_ = sched_.add_clock(period, rng_.range(1, period - 1));
    top_->clk_i = 0;
    top_->rst_ni = 1;
    apply(Inputs{});
    eval();
  }
  ~Bench() { top_->final(); }

  void eval() {
    ctx_->time(sched_.now());
    top_->eval();
  }

  void apply(const Inputs& in) {
    top_->dr_mb_push_i = in.push;
    top_->dr_mb_pop_i = in.pop;
    top_->dr_mb_wdata_i = in.wdata;
    top_->dr_mb_flag_clr_i = in.flag_clr;
    top_->mbox_h2c_ready_i = in.h2c_ready;
    top_->mbox_c2h_data_i = in.c2h_data;
    top_->mbox_c2h_valid_i = in.c2h_valid;
  }

  struct Outs {
    uint32_t h2c_data, c2h_rdata;
    int h2c_valid, c2h_ready, h2c_full, c2h_full, overflow, empty_read;
    bool operator==(const Outs& o) const {
      return h2c_data == o.h2c_data && c2h_rdata == o.c2h_rdata && h2c_valid == o.h2c_valid &&
             c2h_ready == o.c2h_ready && h2c_full == o.h2c_full && c2h_full == o.c2h_full &&
             overflow == o.overflow && empty_read == o.empty_read;
    }
  };
  Outs outs() const {
    return {top_->mbox_h2c_data_o, top_->mb_c2h_data_o,     top_->mbox_h2c_valid_o,
            top_->mbox_c2h_ready_o, top_->mb_h2c_full_o,    top_->mb_c2h_full_o,
            top_->mb_h2c_overflow_o, top_->mb_c2h_empty_read_o};
  }

  void check(const char* where) {
    checker_.set_time(sched_.now());
    ctx_->time(sched_.now());
    if (!known_) return;  // random initial state until the first reset
    const Model& m = model_;
    IW_CHECK(checker_, top_->mb_h2c_full_o == m.h2c_full, "%s: mb_h2c_full_o %d, model %d", where,
             top_->mb_h2c_full_o, m.h2c_full);
    IW_CHECK(checker_, top_->mbox_h2c_valid_o == m.h2c_full, "%s: mbox_h2c_valid_o %d, model H2C_FULL %d",
             where, top_->mbox_h2c_valid_o, m.h2c_full);
    if (m.h2c_full)
      IW_CHECK(checker_, top_->mbox_h2c_data_o == m.h2c_data, "%s: mbox_h2c_data_o 0x%08x, model 0x%08x",
               where, top_->mbox_h2c_data_o, m.h2c_data);
    IW_CHECK(checker_, top_->mb_c2h_full_o == m.c2h_full, "%s: mb_c2h_full_o %d, model %d", where,
             top_->mb_c2h_full_o, m.c2h_full);
    IW_CHECK(checker_, top_->mbox_c2h_ready_o == m.c2h_ready,
             "%s: mbox_c2h_ready_o %d, model %d (C2H_FULL %d, rst_ni %d)", where,
             top_->mbox_c2h_ready_o, m.c2h_ready, m.c2h_full, top_->rst_ni);
    if (!top_->rst_ni)
      IW_CHECK(checker_, !top_->mbox_c2h_ready_o, "%s: mbox_c2h_ready_o 1 with rst_ni low", where);
    uint32_t rdata = m.c2h_full ? m.c2h_data : 0;
    IW_CHECK(checker_, top_->mb_c2h_data_o == rdata, "%s: mb_c2h_data_o 0x%08x, model 0x%08x", where,
             top_->mb_c2h_data_o, rdata);
    IW_CHECK(checker_, top_->mb_h2c_overflow_o == m.overflow, "%s: mb_h2c_overflow_o %d, model %d",
             where, top_->mb_h2c_overflow_o, m.overflow);
    IW_CHECK(checker_, top_->mb_c2h_empty_read_o == m.empty_read,
             "%s: mb_c2h_empty_read_o %d, model %d", where, top_->mb_c2h_empty_read_o, m.empty_read);
  }

  iw::Scheduler::Edge next_edge() {
    iw::Scheduler::Edge edge;
    if (!sched_.next(edge)) checker_.fail("clock stopped");
    return edge;
  }

  // Asynchronous reset assertion between edges: takes effect without a clock edge.
  void assert_reset() {
    top_->rst_ni = 0;
    eval();
    model_.reset();
    in_reset_ = true;
    known_ = true;
    check("rst_ni asserted");
  }

  // One clock with the clock low on entry and exit: inputs change after the falling
  // edge, the rising edge takes them. rst_at: 0 none, 1 before the rising edge, 2 after.
  // release: rst_ni is released just after the rising edge, as the system reset
  // synchronizer that drives this unit in the design releases it.
  void cycle(const Inputs& in, int rst_at = 0, bool release = false) {
    watchdog_.tick();
    Outs before = outs();
    apply(in);
    eval();
    // Every output is a function of the mailbox flops: an input change alone moves none.
    IW_CHECK(checker_, outs() == before, "outputs changed with the inputs, without a clock edge");
    if (rst_at == 1) assert_reset();
    if (in_reset_ && in.c2h_valid) model_.hit[kOfferInReset] = true;
    if (!next_edge().rising) checker_.fail("edge order: expected rising");
    top_->clk_i = 1;
    eval();
    if (!in_reset_) model_.edge(in);
    check("rising clk_i");
    if (rst_at == 2) assert_reset();
    if (release) release_reset();
    before = outs();
    if (next_edge().rising) checker_.fail("edge order: expected falling");
    top_->clk_i = 0;
    eval();
    IW_CHECK(checker_, outs() == before, "outputs changed on the falling clock edge");
  }

  void release_reset() {
    top_->rst_ni = 1;
    eval();
    in_reset_ = false;
    check("rst_ni released");
  }

  Inputs idle() const { return Inputs{}; }

  Inputs random_inputs(double p_push, double p_pop, double p_ready, double p_valid, double p_clr) {
    Inputs in;
    in.push = rng_.chance(p_push);
    in.pop = rng_.chance(p_pop);
    in.wdata = (uint32_t)rng_.bits(32);
    in.flag_clr = (rng_.chance(p_clr) ? 1u : 0u) | (rng_.chance(p_clr) ? 2u : 0u);
    in.h2c_ready = rng_.chance(p_ready);
    in.c2h_data = (uint32_t)rng_.bits(32);
    in.c2h_valid = rng_.chance(p_valid);
    return in;
  }

  void expect(bool cond, const char* what) { IW_CHECK(checker_, cond, "%s", what); }

  void directed() {
    Inputs in;
    // Host-to-chip: push, held while the chip is not ready, overflow leaves the word.
    uint32_t w1 = (uint32_t)rng_.bits(32), w2 = ~w1;
    in = idle();
    in.push = true;
    in.wdata = w1;
    cycle(in);
    expect(top_->mb_h2c_full_o && top_->mbox_h2c_valid_o && top_->mbox_h2c_data_o == w1,
           "push into an empty host-to-chip word: full, valid, data");
    for (int i = 0; i < 3; ++i) cycle(idle());
    expect(top_->mbox_h2c_valid_o && top_->mbox_h2c_data_o == w1, "word held while the chip is not ready");
    in = idle();
    in.push = true;
    in.wdata = w2;
    cycle(in);
    expect(top_->mb_h2c_overflow_o && top_->mbox_h2c_data_o == w1,
           "push while full: H2C_OVERFLOW set, data unchanged");
    in = idle();
    in.h2c_ready = true;
    cycle(in);
    expect(!top_->mb_h2c_full_o && !top_->mbox_h2c_valid_o, "chip takes the word: full and valid clear");
    expect(top_->mb_h2c_overflow_o, "H2C_OVERFLOW is sticky");
    // Ready without a word takes nothing; a push with ready high is not taken on its edge.
    in = idle();
    in.h2c_ready = true;
    in.push = true;
    in.wdata = w2;
    cycle(in);
    expect(top_->mbox_h2c_valid_o && top_->mbox_h2c_data_o == w2, "push with ready high: held one edge");
    // Push while full on the edge the chip takes the word: dropped, overflow.
    in = idle();
    in.h2c_ready = true;
    in.push = true;
    in.wdata = w1;
    cycle(in);
    expect(!top_->mbox_h2c_valid_o && top_->mb_h2c_overflow_o,
           "push while full on the take edge: dropped, H2C_OVERFLOW");
    // W1C: clear, then clear on the edge of a new overflow (set wins).
    in = idle();
    in.flag_clr = 1;
    cycle(in);
    expect(!top_->mb_h2c_overflow_o, "W1C clears H2C_OVERFLOW");
    in = idle();
    in.push = true;
    in.wdata = w1;
    cycle(in);
    in = idle();
    in.push = true;
    in.wdata = w2;
    in.flag_clr = 1;
    cycle(in);
    expect(top_->mb_h2c_overflow_o && top_->mbox_h2c_data_o == w1,
           "overflow and its clear on one edge: the set wins");

    // Chip-to-host: chip push, held off while full, pop, pop while empty.
    uint32_t c1 = (uint32_t)rng_.bits(32), c2 = (uint32_t)rng_.bits(32) | 1u;
    expect(top_->mbox_c2h_ready_o && top_->mb_c2h_data_o == 0, "empty chip-to-host word: ready, reads 0");
    in = idle();
    in.c2h_valid = true;
    in.c2h_data = c1;
    cycle(in);
    expect(top_->mb_c2h_full_o && !top_->mbox_c2h_ready_o && top_->mb_c2h_data_o == c1,
           "chip push: full, not ready, data");
    in = idle();
    in.c2h_valid = true;
    in.c2h_data = c2;
    cycle(in);
    expect(top_->mb_c2h_data_o == c1, "chip word offered while full is not taken");
    in = idle();
    in.pop = true;
    cycle(in);
    expect(!top_->mb_c2h_full_o && top_->mbox_c2h_ready_o && top_->mb_c2h_data_o == 0 &&
               !top_->mb_c2h_empty_read_o,
           "pop of a full word: empty, ready, reads 0, no flag");
    in = idle();
    in.pop = true;
    cycle(in);
    expect(top_->mb_c2h_empty_read_o && top_->mb_c2h_data_o == 0, "pop while empty: C2H_EMPTY_READ, reads 0");
    in = idle();
    in.flag_clr = 2;
    cycle(in);
    expect(!top_->mb_c2h_empty_read_o, "W1C clears C2H_EMPTY_READ");
    in = idle();
    in.pop = true;
    in.flag_clr = 2;
    in.c2h_valid = true;
    in.c2h_data = c2;
    cycle(in);
    expect(top_->mb_c2h_empty_read_o && top_->mb_c2h_full_o && top_->mb_c2h_data_o == c2,
           "pop while empty with a chip push and a clear on one edge: flag set, word taken");
    in = idle();
    in.flag_clr = 3;
    in.pop = true;
    cycle(in);
    expect(!top_->mb_c2h_empty_read_o && !top_->mb_h2c_overflow_o && !top_->mb_c2h_full_o,
           "W1C of both flags with a good pop");
    in = idle();
    in.h2c_ready = true;
    cycle(in);
  }

  // mbox_c2h_ready_o across a reset ("Top-level ports"): 0 from the assertion (no clock
  // edge needed), on every edge in reset and after the release until the first edge
  // after it, on which it rises (C2H is empty); a chip word offered all along is not
  // taken on that edge (ready was 0 before it) but on the next. full_before: a chip word
  // fills C2H first, so ready is 0 before the reset too. rst_at: rst_ni falls before the
  // rising edge with the word offered (1) or after it (2). valid_on_release_edge: the
  // word is offered on the first edge after the release, or only from the one after.
  void reset_release(bool full_before, int rst_at, bool valid_on_release_edge) {
    const uint32_t held = (uint32_t)rng_.bits(32), offer = (uint32_t)rng_.bits(32) | 1u;
    char what[160];
    std::snprintf(what, sizeof what, "reset with C2H %s, rst_ni falling %s the edge, %s",
                  full_before ? "full" : "empty", rst_at == 1 ? "before" : "after",
                  valid_on_release_edge ? "offered on the release edge" : "offered after it");
    Inputs in = idle();
    if (full_before) {
      in.c2h_valid = true;
      in.c2h_data = held;
      cycle(in);
      expect(top_->mb_c2h_full_o && !top_->mbox_c2h_ready_o, "chip word fills C2H: not ready");
    } else {
      expect(!top_->mb_c2h_full_o && top_->mbox_c2h_ready_o, "C2H empty before the reset: ready");
    }
    // The chip offers its word; with rst_ni falling after the edge and C2H empty it would
    // be taken on that edge, so it is offered from the next one.
    in = idle();
    in.c2h_valid = rst_at == 1 || full_before;
    in.c2h_data = offer;
    cycle(in, rst_at);
    IW_CHECK(checker_, !top_->mbox_c2h_ready_o && !top_->mb_c2h_full_o && top_->mb_c2h_data_o == 0,
             "%s: rst_ni low: mbox_c2h_ready_o %d, C2H_FULL %d, data 0x%08x; expected 0, 0, 0",
             what, top_->mbox_c2h_ready_o, top_->mb_c2h_full_o, top_->mb_c2h_data_o);
    // Held in reset for 1 to 3 more edges with the word offered, released just after the
    // last of them.
    const int hold = (int)rng_.range(1, 3);
    in = idle();
    in.c2h_valid = true;
    in.c2h_data = offer;
    for (int k = 0; k < hold; ++k) {
      cycle(in, 0, k == hold - 1);
      IW_CHECK(checker_, !top_->mbox_c2h_ready_o && !top_->mb_c2h_full_o,
               "%s: edge %d in reset%s: mbox_c2h_ready_o %d, C2H_FULL %d; expected 0, 0", what,
               k + 1, k == hold - 1 ? " and its release" : "", top_->mbox_c2h_ready_o,
               top_->mb_c2h_full_o);
    }
    // The first edge after the release: ready rises, the word is not taken on it.
    in.c2h_valid = valid_on_release_edge;
    cycle(in);
    IW_CHECK(checker_, top_->mbox_c2h_ready_o && !top_->mb_c2h_full_o && top_->mb_c2h_data_o == 0,
             "%s: first edge after the release: mbox_c2h_ready_o %d, C2H_FULL %d, data 0x%08x; "
             "expected 1, 0, 0",
             what, top_->mbox_c2h_ready_o, top_->mb_c2h_full_o, top_->mb_c2h_data_o);
    // The next edge with valid takes the word.
    in.c2h_valid = true;
    cycle(in);
    IW_CHECK(checker_,
             !top_->mbox_c2h_ready_o && top_->mb_c2h_full_o && top_->mb_c2h_data_o == offer,
             "%s: second edge after the release: mbox_c2h_ready_o %d, C2H_FULL %d, data 0x%08x; "
             "expected 0, 1, 0x%08x",
             what, top_->mbox_c2h_ready_o, top_->mb_c2h_full_o, top_->mb_c2h_data_o, offer);
    in = idle();
    in.pop = true;
    cycle(in);
    expect(!top_->mb_c2h_full_o && top_->mbox_c2h_ready_o, "pop after the reset: empty, ready");
  }

  int run() {
    // Random initial state, then an asynchronous reset before the first clock edge (the
    // system reset is asserted at power-up).
    eval();
    cycle(random_inputs(0.5, 0.5, 0.5, 0.5, 0.5), 1);
    IW_CHECK(checker_, !top_->mbox_h2c_valid_o && !top_->mbox_c2h_ready_o && !top_->mb_h2c_full_o &&
                           !top_->mb_c2h_full_o && !top_->mb_h2c_overflow_o &&
                           !top_->mb_c2h_empty_read_o && top_->mb_c2h_data_o == 0,
             "reset values: no word either way, not ready, no flags, reads 0");
    for (int i = 0; i < 3; ++i) cycle(random_inputs(0.5, 0.5, 0.5, 0.5, 0.5), 0, i == 2);

    directed();
    for (int variant = 0; variant < 8; ++variant)
      reset_release((variant & 1) != 0, (variant & 2) ? 2 : 1, (variant & 4) != 0);

    uint64_t cycles = args_.num("cycles", 20000);
    double rst_rate = args_.real("rst_rate", 0.0005);
    double p_push = 0.3, p_pop = 0.3, p_ready = 0.5, p_valid = 0.5, p_clr = 0.1;
    for (uint64_t i = 0; i < cycles && !watchdog_.expired(); ++i) {
      if (rng_.chance(0.01)) {  // a new traffic mix
        p_push = rng_.range(0, 100) / 100.0;
        p_pop = rng_.range(0, 100) / 100.0;
        p_ready = rng_.range(0, 100) / 100.0;
        p_valid = rng_.range(0, 100) / 100.0;
        p_clr = rng_.range(0, 40) / 100.0;
      }
      int rst_at = rng_.chance(rst_rate) ? (int)rng_.range(1, 2) : 0;
      if (rst_at && (model_.h2c_full || model_.c2h_full || model_.overflow || model_.empty_read))
        model_.hit[kRstMidTraffic] = true;
      cycle(random_inputs(p_push, p_pop, p_ready, p_valid, p_clr), rst_at);
      if (rst_at) {
        // The reset synchronizer holds the reset for at least two rising edges.
        int hold = (int)rng_.range(2, 4);
        for (int k = 0; k < hold; ++k) cycle(random_inputs(0.5, 0.5, 0.5, 0.5, 0.5), 0, k == hold - 1);
      }
    }
    // A reset in traffic, directed, if the random part drew none.
    if (!model_.hit[kRstMidTraffic]) {
      Inputs in = idle();
      in.push = true;
      in.c2h_valid = true;
      cycle(in);
      model_.hit[kRstMidTraffic] = true;
      cycle(idle(), 2);
      cycle(idle());
      cycle(idle(), 0, true);
    }

    int covered = 0;
    for (int c = 0; c < kCoverCount; ++c) {
      covered += model_.hit[c];
      if (!model_.hit[c]) checker_.fail("cover point not reached: %s", kCoverName[c]);
    }
    std::printf("INFO mailbox: host-to-chip %llu words pushed, %llu taken by the chip; chip-to-host "
                "%llu words taken, %llu popped by the host; %llu overflows, %llu empty reads\n",
                (unsigned long long)model_.n_push, (unsigned long long)model_.n_take,
                (unsigned long long)model_.n_chip_in, (unsigned long long)model_.n_pop,
                (unsigned long long)model_.n_overflow, (unsigned long long)model_.n_empty_read);
    std::printf("MEASURE mbox_cover=%d/%d\n", covered, (int)kCoverCount);
    IW_CHECK(checker_, !ctx_->gotError(), "a bound checker assertion failed (see above)");
    return checker_.finish();
  }

 private:
  iw::Args args_;
  iw::Rng rng_;
  iw::Checker checker_;
  iw::Watchdog watchdog_;
  iw::Scheduler sched_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Viw_mailbox> top_;
  int clk_ = 0;
  Model model_;
  bool in_reset_ = false;
  bool known_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  Bench bench(argc, argv);
  return bench.run();
}
