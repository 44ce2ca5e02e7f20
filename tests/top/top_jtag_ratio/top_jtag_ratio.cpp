// The JTAG request channel through the pins at clock ratios from the rated one (system
// clock 10 times TCK) to a system clock 24 times slower than TCK ("Debug chain frame",
// "JTAG request channel", "Crossings", "Bad input"): IR SCAN_N, select 2, IR INTEST, then
// 30 debug-chain writes of 0x1000 + k to watchpoint 0's address value, each scan going
// Select-DR, Capture-DR, 38 Shift-DR edges, Exit1-DR, Update-DR and one TCK in
// Run-Test/Idle into the next one, with TCK running throughout. A scan that captures
// READY=0 is repeated unchanged; one that captures READY=1 is done. Then reads of 0x08 and
// 0x01 (debug status) and a flush scan, repeated the same way. Every scan that captured
// READY=1 must be performed exactly once, in order, at system edge 3 or 4 after its own
// Update-DR falling edge; no other access may reach the register file; each run of
// READY=0 captures raises one overrun event; the status read shows no JTAG_LEN, and
// JTAG_OVERRUN only if some scan before it captured READY=0; at the rated clocks every
// scan captures READY=1. The harness compares every access, capture and event with the
// reference model besides.
#include "../harness/iw_top_harness.h"

namespace {

using iwtop::Harness;
using iwtop::lsb_bits;
using iwtop::lsb_value;
using iwtop::record;
using namespace iw::reg;
namespace jtag = iw::jtag;

constexpr int kWrites = 30;
constexpr uint32_t kWriteBase = 0x1000;
constexpr int kLandFirst = 3, kLandLast = 4;

struct Op {
  bool write;
  uint32_t addr, data;
  const char* what;
};

// A scan that captured READY=1: the access it must make and its Update-DR's clock count.
struct Owed {
  uint64_t rec;
  uint64_t update_cyc;
  size_t op;
};

class Sequence {
 public:
  explicit Sequence(Harness& h) : h_(h) {
    for (int k = 0; k < kWrites; ++k)
      ops_.push_back({true, wp(0, kAddrValue), kWriteBase + uint32_t(k), "write"});
    ops_.push_back({false, wp(0, kAddrValue), 0, "read of 0x08"});
    read_status_op_ = ops_.size();
    ops_.push_back({false, kStatus, 0, "read of 0x01"});
    ops_.push_back({false, kIdent, 0, "flush read"});
    ready0_by_op_.assign(ops_.size(), 0);
  }

  // Hooks in after the harness's own handlers and queues the first scan.
  void start() {
    auto harness_update = h_.jtag.on_update;
    h_.jtag.on_update = [this, harness_update](const iw::JtagDriver::UpdateEvent& ev) {
      harness_update(ev);
      on_update(ev);
    };
    h_.on_cycle = [this] { on_cycle(); };
    queue_scan();
  }
  bool done() const { return op_ >= ops_.size(); }

  // After the last scan and the drain: the checks that need the whole run.
  void finish_checks(bool rated) {
    for (const Owed& o : owed_) lost(o);
    owed_.clear();
    IW_CHECK(h_.chk, done(), "sequence stopped at operation %zu of %zu", op_, ops_.size());
    IW_CHECK(h_.chk, performed_ == ready1_scans_,
             "%llu scans captured READY=1, %llu were performed", (unsigned long long)ready1_scans_,
             (unsigned long long)performed_);
    // The read of 0x08 returns the last write; the flush capture returns debug status.
    IW_CHECK(h_.chk, have_readback_ && readback_ == kWriteBase + kWrites - 1,
             "watchpoint 0 address value reads 0x%08X, expected 0x%08X (last write)", readback_,
             kWriteBase + kWrites - 1);
    uint64_t ready0_before_status = 0;
    for (size_t i = 0; i < read_status_op_; ++i) ready0_before_status += ready0_by_op_[i];
    const bool want_overrun = ready0_before_status > 0;
    IW_CHECK(h_.chk, have_status_, "debug status never captured");
    IW_CHECK(h_.chk, (status_ & kStatJtagLen) == 0, "debug status 0x%08X has JTAG_LEN", status_);
    IW_CHECK(h_.chk, ((status_ & kStatJtagOverrun) != 0) == want_overrun,
             "debug status 0x%08X: JTAG_OVERRUN %d, expected %d (%llu READY=0 captures before the "
             "status read)",
             status_, (status_ & kStatJtagOverrun) != 0, (int)want_overrun,
             (unsigned long long)ready0_before_status);
    // One overrun event per run of dropped scans, none from a scan that captured READY=1.
    const uint64_t overrun_events = h_.events_seen_[iwtop::kEvJtagOverrun];
    IW_CHECK(h_.chk, overrun_events == ready0_runs_,
             "%llu JTAG overrun events for %llu runs of READY=0 captures",
             (unsigned long long)overrun_events, (unsigned long long)ready0_runs_);
    IW_CHECK(h_.chk, h_.events_seen_[iwtop::kEvJtagLen] == 0, "a JTAG length event was raised");
    if (rated)
      IW_CHECK(h_.chk, ready0_ == 0, "%llu scans captured READY=0 at the rated clocks",
               (unsigned long long)ready0_);
    std::printf("MEASURE jtag_scans=%llu ready1_scans=%llu ready0_captures=%llu ready0_runs=%llu\n",
                (unsigned long long)scans_, (unsigned long long)ready1_scans_,
                (unsigned long long)ready0_, (unsigned long long)ready0_runs_);
    std::printf("MEASURE writes_lost=%d of %d ready1_lost=%llu ready1_repeated_or_stray=%llu\n",
                writes_lost_, kWrites, (unsigned long long)lost_, (unsigned long long)stray_);
    std::printf("MEASURE jtag_landing_worst=%d jtag_landing_best=%d\n", landing_worst_,
                landing_best_);
    std::printf("MEASURE readback_0x08=0x%08X debug_status=0x%08X overrun_events=%llu\n",
                readback_, status_, (unsigned long long)overrun_events);
  }

 private:
  uint64_t rec_of(size_t i) const { return record(ops_[i].write, ops_[i].addr, ops_[i].data); }
  void queue_scan() { h_.jtag.dr_scan(lsb_bits(rec_of(op_), jtag::kDebugLen)); }

  // Update-DR falling edge of a scan (called after the harness's scoreboard).
  void on_update(const iw::JtagDriver::UpdateEvent& ev) {
    if (ev.ir || ev.reg != iw::JtagDriver::kDebug || done()) return;
    ++scans_;
    IW_CHECK(h_.chk, ev.count == jtag::kDebugLen && ev.tdo.size() == (size_t)jtag::kDebugLen,
             "debug-chain scan of %d bits", ev.count);
    IW_CHECK(h_.chk, ev.idle_before, "scan %llu did not pass through Run-Test/Idle",
             (unsigned long long)scans_);
    IW_CHECK(h_.chk, lsb_value(ev.tdi, 0, jtag::kDebugLen) == rec_of(op_),
             "scan shifted 0x%010llX, expected 0x%010llX",
             (unsigned long long)lsb_value(ev.tdi, 0, jtag::kDebugLen),
             (unsigned long long)rec_of(op_));
    const bool ready = ev.tdo.size() > 37 && ev.tdo[37];
    if (!ready) {
      ++ready0_;
      ++ready0_by_op_[op_];
      if (!in_ready0_run_) ++ready0_runs_;
      in_ready0_run_ = true;
    } else {
      in_ready0_run_ = false;
      ++ready1_scans_;
      owed_.push_back({rec_of(op_), h_.cycle(), op_});
      // A READY=1 capture holds the last access: the read of 0x08's data arrives in the
      // capture of the read of 0x01, the status in the flush scan's.
      const uint32_t echo = (uint32_t)lsb_value(ev.tdo, 32, 5);
      const uint32_t data = (uint32_t)lsb_value(ev.tdo, 0, 32);
      if (op_ == read_status_op_) {
        IW_CHECK(h_.chk, echo == wp(0, kAddrValue), "read of 0x08: address echo 0x%02X", echo);
        readback_ = data;
        have_readback_ = true;
      } else if (op_ == read_status_op_ + 1) {
        IW_CHECK(h_.chk, echo == kStatus, "read of 0x01: address echo 0x%02X", echo);
        status_ = data;
        have_status_ = true;
      }
      ++op_;
    }
    if (!done())
      queue_scan();
    else
      h_.jtag.idle_cycles(8);
  }

  void lost(const Owed& o) {
    ++lost_;
    if (ops_[o.op].write) ++writes_lost_;
    h_.chk.fail("%s 0x%010llX (operation %zu) captured READY=1 but was not performed at system "
                "edge %d or %d after its Update-DR",
                ops_[o.op].what, (unsigned long long)o.rec, o.op, kLandFirst, kLandLast);
  }

  // After each rising clk_i edge: the access the register file took on it.
  void on_cycle() {
    const iw::HostAccess& acc = h_.last_acc;
    if (acc.valid) {
      const uint64_t rec = record(acc.write, acc.addr, acc.wdata);
      // In order: only the oldest owed access may land; an older one still owed is lost.
      auto it = owed_.begin();
      while (it != owed_.end() && it->rec != rec) ++it;
      if (it == owed_.end()) {
        ++stray_;
        h_.chk.fail("register access 0x%010llX that no READY=1 scan owes (repeated, or from a "
                    "scan that captured READY=0)",
                    (unsigned long long)rec);
      } else {
        while (owed_.begin() != it) {
          lost(owed_.front());
          owed_.pop_front();
          it = owed_.begin();
        }
        const int landing = (int)(h_.cycle() - it->update_cyc);
        landing_worst_ = std::max(landing_worst_, landing);
        landing_best_ = landing_best_ < 0 ? landing : std::min(landing_best_, landing);
        IW_CHECK(h_.chk, landing >= kLandFirst && landing <= kLandLast,
                 "%s 0x%010llX landed at system edge %d after its Update-DR (expected %d or %d)",
                 ops_[it->op].what, (unsigned long long)rec, landing, kLandFirst, kLandLast);
        ++performed_;
        owed_.pop_front();
      }
    }
    while (!owed_.empty() && h_.cycle() - owed_.front().update_cyc > (uint64_t)kLandLast) {
      lost(owed_.front());
      owed_.pop_front();
    }
  }

  Harness& h_;
  std::vector<Op> ops_;
  size_t op_ = 0, read_status_op_ = 0;
  std::vector<uint64_t> ready0_by_op_;
  std::deque<Owed> owed_;
  bool in_ready0_run_ = false;
  uint64_t scans_ = 0, ready0_ = 0, ready0_runs_ = 0, ready1_scans_ = 0, performed_ = 0;
  uint64_t lost_ = 0, stray_ = 0;
  int writes_lost_ = 0;
  int landing_worst_ = 0, landing_best_ = -1;
  uint32_t readback_ = 0, status_ = 0;
  bool have_readback_ = false, have_status_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  Harness h(argc, argv, "top_jtag_ratio");
  // +sys_slow=N: the system clock N times slower than TCK; 0 keeps the rated clocks.
  const uint64_t slow = h.args.num("sys_slow", 0);
  const uint64_t clk_ps = slow ? slow * iwtop::kTckPs : iwtop::kClkPs;
  h.sched.set_period(h.clk_id, clk_ps);
  h.jtag_init();
  IW_CHECK(h.chk, h.jtag.select() == jtag::kChainDebug && h.jtag.ir() == jtag::kIrIntest,
           "debug chain not selected: IR 0x%X select %u", h.jtag.ir(), h.jtag.select());
  // TCK starts at a random phase against clk_i and then runs through the whole sequence.
  h.jtag.set_start_phase(h.rng.range(0, clk_ps - 1));
  std::printf("INFO top_jtag_ratio: system clock %llu ps, TCK %llu ps\n",
              (unsigned long long)clk_ps, (unsigned long long)iwtop::kTckPs);
  Sequence seq(h);
  seq.start();
  h.run_until([&] { return seq.done() && h.jtag.idle(); }, 2000000, "the scan sequence");
  h.wait_jtag();
  seq.finish_checks(slow == 0);
  return h.finish();
}
