// Cycle-level reference model of the bus trace buffer imp_trace, written from its
// specification (doc/trace.rst: "Bus sample and capture pipeline", "Trigger",
// "Segments", "Capture step", "Qualifier", "Register port", "Register map",
// "Readout"), not from the RTL. One call of step() is one rising clk_i edge out of reset.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace it {

struct Config {
  int depth = 2048;
  int seg_max = 8;
  int ts_w = 8;
};

// Everything driven before an edge: the bus slot, the trigger sources and the
// register access of that clock.
struct Inputs {
  bool bus_valid = false;
  uint32_t addr = 0, data = 0, ctrl = 0;
  bool trig_break = false;
  uint32_t trig_wp = 0;  // bits 2:0
  bool trig_pin = false;
  bool reg_valid = false, reg_write = false;
  uint32_t reg_addr = 0, reg_wdata = 0;
};

// One stored entry, as the data window returns it.
struct Entry {
  uint32_t addr = 0, data = 0, ctrl = 0, delta = 0;
  bool gap = false;
  uint64_t slot = 0;  // model's edge count at the sample edge, for messages only
  bool operator==(const Entry& o) const {
    return addr == o.addr && data == o.data && ctrl == o.ctrl && delta == o.delta && gap == o.gap;
  }
};

struct SegInfo {
  bool closed = false, triggered = false;
  uint32_t trig_off = 0, pre_valid = 0, post_done = 0;
  uint32_t len() const { return pre_valid + post_done; }
};

// Register addresses and fields, from the specification's register map.
namespace reg {
constexpr uint32_t kControl = 0x00, kConfig = 0x01, kStatus = 0x02, kPre = 0x03, kPost = 0x04,
                   kTrigSel = 0x05, kQualCtrl = 0x06, kQualAddr = 0x07, kQualAddrMask = 0x08,
                   kId = 0x0F, kRdPtr = 0x10, kRdData = 0x11, kSegBase = 0x40;
constexpr uint32_t seg_info0(int s) { return kSegBase + 2u * uint32_t(s); }
constexpr uint32_t seg_info1(int s) { return kSegBase + 2u * uint32_t(s) + 1u; }
constexpr uint32_t kCtlArm = 1u << 0, kCtlStop = 1u << 1, kCtlRearm = 1u << 2, kCtlTrig = 1u << 3;
constexpr uint32_t kCfgRing = 1u << 8;
constexpr uint32_t kStCfgErr = 1u << 3, kStMissed = 1u << 4, kStRdReady = 1u << 5,
                   kStRdEnd = 1u << 6;
constexpr int kStCurSegLsb = 8, kStClosedLsb = 16;
constexpr uint32_t kTselBreak = 1u << 0, kTselPin = 1u << 4;
constexpr int kTselWpLsb = 1;
constexpr uint32_t kQualAll = 1u << 0;
constexpr int kQualCValueLsb = 8, kQualCMaskLsb = 16;
constexpr uint32_t kRdReady = 1u << 31, kRdEnd = 1u << 30, kRdGap = 1u << 29;
constexpr int kRdDeltaLsb = 8, kRdPtrSegLsb = 24;
constexpr uint32_t rd_ptr(int seg, uint32_t index) {
  return (uint32_t(seg) << kRdPtrSegLsb) | (index & 0xFFFFu);
}
constexpr uint32_t kInfoClosed = 1u << 31, kInfoTriggered = 1u << 30;
constexpr uint32_t kVersion = 0x01;
}  // namespace reg

enum State { kIdle = 0, kPre = 1, kPost = 2, kStopped = 3, kFull = 4 };

// Cover points of the specification's verification plan that the model can see.
enum Cover {
  kCovSeg0, kCovSeg1, kCovSeg2, kCovSeg3, kCovRingWrap, kCovFull,
  kCovSrcBreak, kCovSrcWp0, kCovSrcWp1, kCovSrcWp2, kCovSrcPin, kCovSrcSw,
  kCovLevelAtArm, kCovPreUnfilled, kCovTrigInPost, kCovTrigOnLastPost, kCovTrigInFull,
  kCovPostZero, kCovPreZero, kCovPrePostEqLen, kCovCfgErrSeg, kCovCfgErrSum, kCovCfgErrRing1,
  kCovArmInPre, kCovArmInPost, kCovRearmAfterStop, kCovRearmIgnored, kCovStopInPre,
  kCovStopInPost, kCovBackToBackClose, kCovEveryClock, kCovTsSaturate, kCovTsExactMax,
  kCovQualAll, kCovQualAddrMask, kCovQualCtrlMask, kCovQualReject, kCovReadOpen, kCovReadPastEnd,
  kCovReadStarved, kCovReadReopened, kCovReadyLatency5, kCovW1cSameEdge, kCovCount
};
extern const char* const kCoverNames[kCovCount];

class Model {
 public:
  explicit Model(const Config& config);
  const Config& config() const { return cfg_; }

  // rst_ni asserted (or the synchronizer still holding reset): every register, the
  // table, the capture state and the window to reset values. RAM contents are kept.
  void reset();

  // One rising edge. Returns reg_rdata_o before the edge: the read of the register at
  // reg_addr as it stands before the edge, whatever reg_valid and reg_write; then
  // performs the edge (a read's side effect only with reg_valid = 1, reg_write = 0).
  uint32_t step(const Inputs& in);

  // What reg_rdata_o shows before the next edge with reg_addr_i = addr: the read mux of
  // the addressed register, whatever reg_valid_i and reg_write_i ("Register port"; no
  // side effect).
  uint32_t read_value(uint32_t addr) const;

  // Views of the state after the last edge.
  State state() const { return State(s_.state); }
  int segments() const { return 1 << s_.wk_seg_log2; }
  int seg_len() const { return cfg_.depth >> s_.wk_seg_log2; }
  int cur_seg() const { return s_.cur; }
  uint32_t pre_cnt() const { return s_.pre_cnt; }
  uint32_t post_cnt() const { return s_.post_cnt; }
  const SegInfo& seg(int s) const { return s_.table[s]; }
  bool missed() const { return s_.missed; }
  bool cfg_err() const { return s_.cfg_err; }
  bool ready() const { return s_.held && !s_.end_q; }
  bool end() const { return s_.end_q; }
  bool stale() const { return s_.stale; }  // the pointer stale state ("Readout")
  bool fetch_in_flight() const { return s_.fetch1.valid || s_.fetch2.valid; }
  uint32_t ts_max() const { return (1u << cfg_.ts_w) - 1u; }
  // The entries the specification says segment s holds, oldest first: from the RAM at
  // the addresses of "Consequences", and independently from the model's own list of
  // what was stored into that segment since it was opened.
  std::vector<Entry> seg_entries_ram(int s) const;
  std::vector<Entry> seg_entries_log(int s) const;
  uint64_t stored() const { return stored_; }     // slots stored since construction
  uint64_t triggers() const { return triggers_; } // triggers acted on (not dropped)
  uint64_t edges() const { return edges_; }
  bool stored_last() const { return stored_last_; }  // the last edge stored a slot
  uint64_t cover(int c) const { return cover_[c]; }
  std::string debug() const;  // one line of the state, for traces

  // The readout alone ("Units", it_readout): one edge with the table, the previous
  // step's touch flags, its clear flags (the step cleared or reopened that segment) and
  // the working segment count given as they stand before the edge, `write_now` a capture
  // write entering the RAM input flops on this edge, and the register access. Returns
  // the read data as step() does.
  uint32_t step_readout(const SegInfo* table, const bool* touch, const bool* cleared,
                        int seg_log2, bool write_now, const Inputs& access);
  // Rising edge of each trigger source at the slot now in the sample stage (bit 0 BREAK,
  // 3:1 WP0..WP2, 4 PIN), and the sampled slot's valid ("Trigger", "Bus sample").
  uint32_t source_edges() const { return s_.src_now & ~s_.src_prev & 0x1Fu; }
  bool sample_valid() const { return s_.s1_valid; }
  bool fetch_issued() const { return fetch_issued_; }  // the last edge issued a fetch
  uint32_t fetch_addr() const { return fetch_addr_; }
  Entry& ram(uint32_t addr) { return ram_[addr % ram_.size()]; }
  bool held() const { return s_.held; }
  int word() const { return s_.word; }
  int ptr_seg() const { return s_.ptr_seg; }
  uint32_t ptr_index() const { return s_.ptr_index; }

 private:
  struct Pending {  // a window fetch in flight
    bool valid = false;
    uint64_t gen = 0;
    Entry entry;
  };
  struct St {
    // Registers.
    uint32_t config = 0, pre = 0, post = 0, trig_sel = 0, qual_ctrl = reg::kQualAll,
             qual_addr = 0, qual_addr_mask = 0;
    bool cfg_err = false, missed = false;
    uint32_t cmd = 0;  // CONTROL bits that landed at the previous edge
    // Sample stage and trigger sources (bit 0 BREAK, 3:1 WP, 4 PIN).
    bool s1_valid = false;
    uint32_t s1_addr = 0, s1_data = 0, s1_ctrl = 0;
    uint32_t src_now = 0, src_prev = 0;
    bool pin_sync1 = false;
    // Capture.
    int state = kIdle;
    int wk_seg_log2 = 0;
    bool wk_ring = false;
    uint32_t wk_pre = 0, wk_post = 0;
    int cur = 0;
    uint32_t off = 0, pre_cnt = 0, post_cnt = 0, trig_off = 0, pre_valid = 0;
    uint32_t dist = 0;
    bool dist_gap = false;
    SegInfo table[16];
    // Readout.
    int ptr_seg = 0;
    uint32_t ptr_index = 0;
    bool held = false;
    int word = 0;
    // END resets to 1 (no segment is closed) and valid; a pointer change makes it
    // "not yet evaluated" (0) for one clock.
    bool end_valid = true, end_q = true;
    // Per segment: the previous step changed its table entry (an ARM's clear, an open,
    // a close); clears HELD and drops a fetch in flight, and delays the next fetch.
    bool touch[16] = {};
    // Per segment: the previous step cleared it (an accepted ARM clears every segment) or
    // reopened it (RING: a closed segment opened again). For the pointer's segment this
    // sets the sticky pointer stale state, which only an RD_PTR write clears; while it is
    // set END = 1 and nothing is fetched, so that no entry of a later capture window is
    // read through a pointer set for an earlier one.
    bool clear[16] = {};
    bool stale = false;
    bool ptr_wr_last = false;  // an RD_PTR write landed on the last edge
    uint64_t gen = 0;
    Entry window;
    // A and D of the entry whose word 0 was read: words 1 and 2 return these even if
    // the window is cleared and refilled meanwhile ("Readout": its own A and D).
    uint32_t out_addr = 0, out_data = 0;
    Pending fetch1, fetch2;  // in the RAM input flops, and being read by the RAM
  };

  bool seg_closed(const St& s, int seg) const;
  bool end_of(const St& s) const;
  uint32_t entry_addr(const St& s, int seg, uint32_t index) const;
  bool qualifies(const St& o) const;
  void capture(const St& o, bool& stored, bool& cfg_err_ev, bool& missed_ev);
  void open_seg(int seg);
  void close_seg(int seg, bool triggered, uint32_t trig_off, uint32_t pre_valid, uint32_t post);
  void advance();
  void readout(const St& o, const Inputs& in, bool stored);

  Config cfg_;
  St s_;
  std::vector<Entry> ram_;
  std::vector<std::vector<Entry>> log_;  // per segment: every entry stored since it opened
  uint32_t log_pos_[16] = {};             // per segment: log position of the trigger (or STOP)
  uint64_t edges_ = 0, stored_ = 0, triggers_ = 0;
  bool stored_last_ = false;
  bool fetch_issued_ = false;
  uint32_t fetch_addr_ = 0;
  uint64_t cover_[kCovCount] = {};
  // For cover points.
  uint64_t last_close_edge_ = 0, closes_ = 0;
  uint64_t run_of_stores_ = 0;
  uint64_t starved_ = 0;
  uint64_t ptr_change_edge_ = 0;
  bool armed_with_break_high_ = false;
};

}  // namespace it
