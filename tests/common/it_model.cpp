// Reference model of imp_trace, written from doc/trace.rst section by section; see
// it_model.h for the interface. The capture step follows "Capture step" line by line.
#include "it_model.h"

#include <cstdio>

namespace it {

const char* const kCoverNames[kCovCount] = {
    "seg_log2_0",        "seg_log2_1",         "seg_log2_2",        "seg_log2_3",
    "ring_wrap",         "stop_mode_full",     "trig_src_break",    "trig_src_wp0",
    "trig_src_wp1",      "trig_src_wp2",       "trig_src_pin",      "trig_src_sw",
    "trig_level_at_arm", "trig_pre_unfilled",  "trig_in_post",      "trig_on_last_post",
    "trig_in_full",      "post_zero",          "pre_zero",          "pre_post_eq_len",
    "cfg_err_seg",       "cfg_err_sum",        "cfg_err_ring1",     "arm_in_pre",
    "arm_in_post",       "rearm_after_stop",   "rearm_ignored",     "stop_in_pre",
    "stop_in_post",      "back_to_back_close", "every_clock_capture", "ts_saturate",
    "ts_exact_max",      "qual_all",           "qual_addr_mask",    "qual_ctrl_mask",
    "qual_reject",       "read_open",          "read_past_end",     "read_starved",
    "read_reopened",     "ready_latency_5",    "w1c_event_same_edge"};

namespace {
int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}
int first_set(uint32_t value) {
  for (int i = 0; i < 32; ++i)
    if ((value >> i) & 1u) return i;
  return -1;
}
// Qualifier and watchpoint rule: every bit equals the value bit or has its mask bit set.
bool rule(uint32_t value, uint32_t mask, uint32_t sampled, uint32_t width_mask) {
  return (((value ^ sampled) & ~mask) & width_mask) == 0;
}
}  // namespace

Model::Model(const Config& config) : cfg_(config), ram_(config.depth), log_(16) { reset(); }

// "Clocks and resets" and "Errors and corners", reset in operation: registers, table,
// state and window to reset values; a fetch in flight is dropped; RAM contents kept.
void Model::reset() {
  s_ = St{};
  for (auto& l : log_) l.clear();
  for (auto& p : log_pos_) p = 0;
  starved_ = 0;
  run_of_stores_ = 0;
}

bool Model::seg_closed(const St& s, int seg) const {
  return seg >= 0 && seg < cfg_.seg_max && s.table[seg].closed;
}

// "Readout": END is the pointer's segment not closed (SEG >= S included), or
// INDEX >= LEN of that segment.
bool Model::end_of(const St& s) const {
  if (s.ptr_seg >= (1 << s.wk_seg_log2) || !seg_closed(s, s.ptr_seg)) return true;
  return s.ptr_index >= s.table[s.ptr_seg].len();
}

// "Consequences": entry i of segment s is at s*L + ((TRIG_OFF - PRE_VALID + i) mod L).
uint32_t Model::entry_addr(const St& s, int seg, uint32_t index) const {
  uint32_t len = uint32_t(cfg_.depth >> s.wk_seg_log2);
  const SegInfo& info = s.table[seg];
  uint32_t offset = (info.trig_off + len - (info.pre_valid % len) + index) % len;
  return uint32_t(seg) * len + offset;
}

// "Qualifier": ALL, or A and C against value/mask; registers as they stand after edge N.
bool Model::qualifies(const St& o) const {
  if (o.qual_ctrl & reg::kQualAll) return true;
  uint32_t c_value = (o.qual_ctrl >> reg::kQualCValueLsb) & 31u;
  uint32_t c_mask = (o.qual_ctrl >> reg::kQualCMaskLsb) & 31u;
  return rule(o.qual_addr, o.qual_addr_mask, o.s1_addr, 0xFFFFFFFFu) &&
         rule(c_value, c_mask, o.s1_ctrl, 31u);
}

void Model::open_seg(int seg) {
  if (s_.table[seg].closed) {
    ++cover_[kCovRingWrap];
    s_.clear[seg] = true;  // a reopen
  }
  s_.cur = seg;
  s_.table[seg] = SegInfo{};
  s_.off = 0;
  s_.pre_cnt = 0;
  s_.post_cnt = 0;
  log_[seg].clear();
  log_pos_[seg] = 0;
}

void Model::close_seg(int seg, bool triggered, uint32_t trig_off, uint32_t pre_valid,
                      uint32_t post) {
  s_.table[seg] = SegInfo{true, triggered, trig_off, pre_valid, post};
  if (closes_ && last_close_edge_ + 1 == edges_) ++cover_[kCovBackToBackClose];
  last_close_edge_ = edges_;
  ++closes_;
}

void Model::advance() {
  int segs = 1 << s_.wk_seg_log2;
  if (s_.wk_ring) {
    open_seg((s_.cur + 1) % segs);
    s_.state = kPre;
  } else if (s_.cur + 1 < segs) {
    open_seg(s_.cur + 1);
    s_.state = kPre;
  } else {
    s_.state = kFull;
    ++cover_[kCovFull];
  }
}

// "Capture step" for the slot in the sample stage, on the state `o` left by the
// previous step; the results go into s_.
void Model::capture(const St& o, bool& stored, bool& cfg_err_ev, bool& missed_ev) {
  St& n = s_;
  const int seg_log2_max = log2_of(cfg_.seg_max);
  // 1. Command: one per write, priority ARM, STOP, REARM, TRIG.
  bool sw_trig = false;
  switch (first_set(o.cmd & 0xFu)) {
    case 0: {  // ARM, checked against the configuration as it stands after edge N
      int k = int(o.config & 0xFu);
      bool ring = (o.config & reg::kCfgRing) != 0;
      bool seg_ok = k <= seg_log2_max;
      bool sum_ok = seg_ok && o.pre + o.post <= uint32_t(cfg_.depth >> k);
      bool ring_ok = !(ring && k == 0);
      if (seg_ok && sum_ok && ring_ok) {
        if (o.state == kPre) ++cover_[kCovArmInPre];
        if (o.state == kPost) ++cover_[kCovArmInPost];
        if (k <= 3) ++cover_[kCovSeg0 + k];
        if (o.post == 0) ++cover_[kCovPostZero];
        if (o.pre == 0) ++cover_[kCovPreZero];
        if (o.pre + o.post == uint32_t(cfg_.depth >> k)) ++cover_[kCovPrePostEqLen];
        for (auto& t : n.table) t = SegInfo{};
        for (bool& c : n.clear) c = true;  // the table's clear reaches every segment
        n.wk_seg_log2 = k;
        n.wk_ring = ring;
        n.wk_pre = o.pre;
        n.wk_post = o.post;
        // The open segment's state is cleared too; no segment is "closed" before.
        n.cur = 0;
        open_seg(0);
        n.state = kPre;
        n.dist = 0;
        n.dist_gap = false;
        armed_with_break_high_ = (o.src_now & reg::kTselBreak) && (o.trig_sel & reg::kTselBreak);
      } else {
        cfg_err_ev = true;
        if (!seg_ok) ++cover_[kCovCfgErrSeg];
        else if (!sum_ok) ++cover_[kCovCfgErrSum];
        else ++cover_[kCovCfgErrRing1];
      }
      break;
    }
    case 1:  // STOP
      if (o.state == kPre) {
        close_seg(n.cur, false, n.off, n.pre_cnt, 0);
        log_pos_[n.cur] = uint32_t(log_[n.cur].size());
        n.state = kStopped;
        ++cover_[kCovStopInPre];
      } else if (o.state == kPost) {
        close_seg(n.cur, true, n.trig_off, n.pre_valid, n.post_cnt);
        n.state = kStopped;
        ++cover_[kCovStopInPost];
      }
      break;
    case 2:  // REARM
      if (o.state == kStopped) {
        ++cover_[kCovRearmAfterStop];
        advance();
        n.dist = 0;
        n.dist_gap = false;
      } else {
        ++cover_[kCovRearmIgnored];
      }
      break;
    case 3:
      sw_trig = true;
      break;
    default:
      break;
  }
  // 2. Trigger of the slot: a rising edge of an enabled source, or the software trigger.
  uint32_t edges = o.src_now & ~o.src_prev & o.trig_sel & 0x1Fu;
  if (edges || sw_trig) {
    if (n.state == kPost || n.state == kFull) {
      missed_ev = true;
      ++cover_[n.state == kFull ? kCovTrigInFull : kCovTrigInPost];
      if (n.state == kPost && n.post_cnt + 1 == n.wk_post && o.s1_valid && qualifies(o))
        ++cover_[kCovTrigOnLastPost];
    } else if (n.state == kPre) {
      ++triggers_;
      if (edges & reg::kTselBreak) {
        ++cover_[kCovSrcBreak];
        if (armed_with_break_high_) ++cover_[kCovLevelAtArm];
        armed_with_break_high_ = false;
      }
      for (int w = 0; w < 3; ++w)
        if ((edges >> (reg::kTselWpLsb + w)) & 1u) ++cover_[kCovSrcWp0 + w];
      if (edges & reg::kTselPin) ++cover_[kCovSrcPin];
      if (sw_trig) ++cover_[kCovSrcSw];
      if (n.pre_cnt < n.wk_pre) ++cover_[kCovPreUnfilled];
      n.trig_off = n.off;
      n.pre_valid = n.pre_cnt;
      log_pos_[n.cur] = uint32_t(log_[n.cur].size());
      if (n.wk_post == 0) {
        close_seg(n.cur, true, n.trig_off, n.pre_valid, 0);
        advance();
      } else {
        n.state = kPost;
        n.post_cnt = 0;
      }
    }
  }
  // 3. Store.
  if ((n.state == kPre || n.state == kPost) && o.s1_valid) {
    bool all = (o.qual_ctrl & reg::kQualAll) != 0;
    if (qualifies(o)) {
      uint32_t len = uint32_t(cfg_.depth >> n.wk_seg_log2);
      Entry e{o.s1_addr, o.s1_data, o.s1_ctrl & 31u, n.dist, n.dist_gap, edges_ - 1};
      ram_[uint32_t(n.cur) * len + n.off] = e;
      log_[n.cur].push_back(e);
      n.off = (n.off + 1) % len;
      stored = true;
      ++stored_;
      if (all) ++cover_[kCovQualAll];
      if (!all && o.qual_addr_mask != 0xFFFFFFFFu && o.qual_addr_mask) ++cover_[kCovQualAddrMask];
      if (!all && ((o.qual_ctrl >> reg::kQualCMaskLsb) & 31u) &&
          ((o.qual_ctrl >> reg::kQualCMaskLsb) & 31u) != 31u)
        ++cover_[kCovQualCtrlMask];
      if (e.gap) ++cover_[kCovTsSaturate];
      if (!e.gap && e.delta == ts_max()) ++cover_[kCovTsExactMax];
      if (n.state == kPre) {
        n.pre_cnt = n.pre_cnt + 1 < n.wk_pre ? n.pre_cnt + 1 : n.wk_pre;
      } else {
        ++n.post_cnt;
        if (n.post_cnt == n.wk_post) {
          close_seg(n.cur, true, n.trig_off, n.pre_valid, n.wk_post);
          advance();
        }
      }
    } else {
      ++cover_[kCovQualReject];
    }
  }
  // 4. Distance since the previous stored entry, saturating with the gap flag.
  if (stored) {
    n.dist = 1;
    n.dist_gap = false;
  } else if (n.dist >= ts_max()) {
    n.dist = ts_max();
    n.dist_gap = true;
  } else {
    ++n.dist;
  }
  run_of_stores_ = stored ? run_of_stores_ + 1 : 0;
  if (run_of_stores_ == uint64_t(cfg_.depth >> n.wk_seg_log2) + 1) ++cover_[kCovEveryClock];
}

uint32_t Model::read_value(uint32_t addr) const {
  const St& s = s_;
  addr &= 0xFFu;
  bool ready = s.held && !s.end_q;
  switch (addr) {
    case reg::kConfig: return s.config;
    case reg::kStatus: {
      uint32_t closed = 0;
      for (int i = 0; i < cfg_.seg_max; ++i)
        if (s.table[i].closed) closed |= 1u << i;
      return uint32_t(s.state) | (s.cfg_err ? reg::kStCfgErr : 0) |
             (s.missed ? reg::kStMissed : 0) | (ready ? reg::kStRdReady : 0) |
             (s.end_q ? reg::kStRdEnd : 0) | (uint32_t(s.cur) << reg::kStCurSegLsb) |
             (closed << reg::kStClosedLsb);
    }
    case reg::kPre: return s.pre;
    case reg::kPost: return s.post;
    case reg::kTrigSel: return s.trig_sel;
    case reg::kQualCtrl: return s.qual_ctrl;
    case reg::kQualAddr: return s.qual_addr;
    case reg::kQualAddrMask: return s.qual_addr_mask;
    case reg::kId:
      return reg::kVersion | (uint32_t(log2_of(cfg_.depth)) << 8) |
             (uint32_t(log2_of(cfg_.seg_max)) << 16) | (uint32_t(cfg_.ts_w) << 24);
    case reg::kRdPtr: return reg::rd_ptr(s.ptr_seg, s.ptr_index);
    case reg::kRdData:
      if (s.word == 1) return s.out_addr;
      if (s.word == 2) return s.out_data;
      if (!ready) return s.end_q ? reg::kRdEnd : 0;
      return reg::kRdReady | (s.window.gap ? reg::kRdGap : 0) |
             (s.window.delta << reg::kRdDeltaLsb) | (s.window.ctrl & 31u);
    default:
      break;
  }
  if (addr >= reg::kSegBase && addr < reg::kSegBase + 32) {
    int seg = int(addr - reg::kSegBase) / 2;
    if (seg >= cfg_.seg_max) return 0;
    const SegInfo& info = s.table[seg];
    if ((addr & 1u) == 0)
      return (info.closed ? reg::kInfoClosed : 0) | (info.triggered ? reg::kInfoTriggered : 0) |
             (info.trig_off & 0xFFFFu);
    return ((info.pre_valid & 0xFFFFu) << 16) | (info.post_done & 0xFFFFu);
  }
  return 0;
}

uint32_t Model::step(const Inputs& in) {
  const St o = s_;
  ++edges_;
  uint32_t rdata = read_value(in.reg_addr);
  const uint32_t addr = in.reg_addr & 0xFFu;
  const bool wr = in.reg_valid && in.reg_write;

  // Capture step of the slot sampled at the previous edge; it sets the clear flags of
  // the segments it clears or reopens.
  bool stored = false, cfg_err_ev = false, missed_ev = false;
  for (bool& c : s_.clear) c = false;
  capture(o, stored, cfg_err_ev, missed_ev);
  stored_last_ = stored;

  // "Register port": writes land on this edge; W1C with the event winning.
  s_.cmd = (wr && addr == reg::kControl) ? (in.reg_wdata & 0xFu) : 0;
  if (wr) {
    switch (addr) {
      case reg::kConfig: s_.config = in.reg_wdata & (0xFu | reg::kCfgRing); break;
      case reg::kPre: s_.pre = in.reg_wdata & 0xFFFFu; break;
      case reg::kPost: s_.post = in.reg_wdata & 0xFFFFu; break;
      case reg::kTrigSel: s_.trig_sel = in.reg_wdata & 0x1Fu; break;
      case reg::kQualCtrl: s_.qual_ctrl = in.reg_wdata & 0x001F1F01u; break;
      case reg::kQualAddr: s_.qual_addr = in.reg_wdata; break;
      case reg::kQualAddrMask: s_.qual_addr_mask = in.reg_wdata; break;
      default: break;
    }
  }
  bool clr_cfg = wr && addr == reg::kStatus && (in.reg_wdata & reg::kStCfgErr);
  bool clr_missed = wr && addr == reg::kStatus && (in.reg_wdata & reg::kStMissed);
  if ((clr_cfg && cfg_err_ev) || (clr_missed && missed_ev)) ++cover_[kCovW1cSameEdge];
  s_.cfg_err = cfg_err_ev || (o.cfg_err && !clr_cfg);
  s_.missed = missed_ev || (o.missed && !clr_missed);

  // "Readout": the fetch pipeline (RAM input flops, RAM read, window), then the accesses.
  // A step that changed the pointer's segment's table entry clears HELD on the next edge
  // and drops a fetch in flight; the next fetch waits one more clock.
  for (int seg = 0; seg < 16; ++seg) {
    const SegInfo& a = o.table[seg];
    const SegInfo& n = s_.table[seg];
    s_.touch[seg] = a.closed != n.closed || a.triggered != n.triggered ||
                    a.trig_off != n.trig_off || a.pre_valid != n.pre_valid ||
                    a.post_done != n.post_done;
  }
  readout(o, in, stored);

  // Sample stage: bus slot and trigger sources; PIN through its two-flop synchronizer.
  s_.s1_valid = in.bus_valid;
  s_.s1_addr = in.addr;
  s_.s1_data = in.data;
  s_.s1_ctrl = in.ctrl & 31u;
  s_.src_prev = o.src_now;
  s_.src_now = (in.trig_break ? reg::kTselBreak : 0) | ((in.trig_wp & 7u) << reg::kTselWpLsb) |
               (o.pin_sync1 ? reg::kTselPin : 0);
  s_.pin_sync1 = in.trig_pin;
  return rdata;
}

// "Readout" for one edge, on the state `o` before it: the table, its touch flags and the
// working segment count as they stand before the edge; `stored`: a write enters the RAM
// input flops on this edge.
void Model::readout(const St& o, const Inputs& in, bool stored) {
  const bool touched = o.touch[o.ptr_seg & 15];
  // The previous step cleared or reopened the pointer's segment: the pointer turns stale,
  // unless RD_PTR was written on that step's own edge (a pointer written then or later
  // is not made stale by that step).
  const bool cleared = o.clear[o.ptr_seg & 15] && !o.ptr_wr_last;
  bool held = o.held;
  s_.fetch2 = o.fetch1;
  s_.fetch1 = Pending{};
  if (touched || cleared) {
    if (o.held && o.wk_ring && !seg_closed(o, o.ptr_seg)) ++cover_[kCovReadReopened];
    held = false;
    s_.fetch2 = Pending{};
  } else if (o.fetch2.valid && o.fetch2.gen == o.gen) {
    held = true;
    s_.window = o.fetch2.entry;
    if (edges_ - ptr_change_edge_ == 4) ++cover_[kCovReadyLatency5];
  }
  bool in_flight = (o.fetch1.valid && o.fetch1.gen == o.gen) ||
                   (o.fetch2.valid && o.fetch2.gen == o.gen);
  fetch_issued_ = false;
  if (!o.held && o.word == 0 && o.end_valid && !o.end_q && !stored && !in_flight && !touched &&
      !cleared && !o.stale) {
    fetch_issued_ = true;
    fetch_addr_ = entry_addr(o, o.ptr_seg, o.ptr_index);
    s_.fetch1.valid = true;
    s_.fetch1.gen = o.gen;
    s_.fetch1.entry = ram_[fetch_addr_];
  }
  bool ptr_change = false;
  int word = o.word;
  if (in.reg_valid && in.reg_write && (in.reg_addr & 0xFFu) == reg::kRdPtr) {
    s_.ptr_seg = int((in.reg_wdata >> reg::kRdPtrSegLsb) & 0xFu);
    s_.ptr_index = in.reg_wdata & 0xFFFFu;
    held = false;
    word = 0;
    ptr_change = true;
  } else if (in.reg_valid && !in.reg_write && (in.reg_addr & 0xFFu) == reg::kRdData) {
    if (o.word == 0) {
      if (o.held && !o.end_q) {
        word = 1;
        s_.out_addr = o.window.addr;
        s_.out_data = o.window.data;
      }
    } else if (o.word == 1) {
      word = 2;
    } else {
      word = 0;
      held = false;
      s_.ptr_index = (o.ptr_index + 1) & 0xFFFFu;
      ptr_change = true;
    }
  }
  s_.held = held;
  s_.word = word;
  // Sticky: set by a clear or reopen of the pointer's segment, cleared only by an RD_PTR
  // write (a word-2 pop keeps it); while it is set END reads 1, also on the access after
  // a pop.
  const bool ptr_write = in.reg_valid && in.reg_write && (in.reg_addr & 0xFFu) == reg::kRdPtr;
  s_.stale = !ptr_write && (o.stale || cleared);
  s_.ptr_wr_last = ptr_write;
  if (ptr_change) {
    ++s_.gen;
    ptr_change_edge_ = edges_;
  }
  if (s_.stale) {
    s_.end_valid = true;
    s_.end_q = true;
  } else if (ptr_change) {
    s_.end_valid = false;
    s_.end_q = false;
  } else {
    s_.end_valid = true;
    s_.end_q = end_of(o);
    if (s_.end_q && o.end_valid && seg_closed(o, o.ptr_seg) &&
        o.ptr_index >= o.table[o.ptr_seg].len())
      ++cover_[kCovReadPastEnd];
    if (s_.end_q && o.ptr_seg == o.cur && (o.state == kPre || o.state == kPost))
      ++cover_[kCovReadOpen];
  }
  bool starving = o.end_valid && !o.end_q && !o.held && stored;
  starved_ = starving ? starved_ + 1 : 0;
  if (starved_ == 101) ++cover_[kCovReadStarved];

}

uint32_t Model::step_readout(const SegInfo* table, const bool* touch, const bool* cleared,
                             int seg_log2, bool write_now, const Inputs& access) {
  for (int seg = 0; seg < 16; ++seg) {
    s_.table[seg] = seg < cfg_.seg_max ? table[seg] : SegInfo{};
    s_.touch[seg] = seg < cfg_.seg_max && touch[seg];
    s_.clear[seg] = seg < cfg_.seg_max && cleared[seg];
  }
  s_.wk_seg_log2 = seg_log2;
  const St o = s_;
  ++edges_;
  uint32_t rdata = read_value(access.reg_addr);
  readout(o, access, write_now);
  return rdata;
}

std::string Model::debug() const {
  char text[256];
  std::snprintf(text, sizeof text,
                "state %d cur %d off %u pre %u post %u dist %u%s | ptr %d:%u held %d word %d "
                "end %d/%d stale %d fetch %d%d stored %d closed %d%d%d%d",
                s_.state, s_.cur, s_.off, s_.pre_cnt, s_.post_cnt, s_.dist, s_.dist_gap ? "g" : "",
                s_.ptr_seg, s_.ptr_index, s_.held, s_.word, s_.end_valid, s_.end_q, s_.stale,
                s_.fetch1.valid, s_.fetch2.valid, stored_last_, s_.table[0].closed,
                s_.table[1].closed, s_.table[2].closed, s_.table[3].closed);
  return text;
}

std::vector<Entry> Model::seg_entries_ram(int seg) const {
  std::vector<Entry> out;
  if (!seg_closed(s_, seg)) return out;
  for (uint32_t i = 0; i < s_.table[seg].len(); ++i) out.push_back(ram_[entry_addr(s_, seg, i)]);
  return out;
}

std::vector<Entry> Model::seg_entries_log(int seg) const {
  std::vector<Entry> out;
  if (!seg_closed(s_, seg)) return out;
  const SegInfo& info = s_.table[seg];
  const std::vector<Entry>& l = log_[seg];
  uint32_t pos = log_pos_[seg];
  for (uint32_t i = 0; i < info.pre_valid; ++i)
    if (pos >= info.pre_valid - i) out.push_back(l[pos - (info.pre_valid - i)]);
  for (uint32_t i = 0; i < info.post_done; ++i)
    if (pos + i < l.size()) out.push_back(l[pos + i]);
  return out;
}

}  // namespace it
