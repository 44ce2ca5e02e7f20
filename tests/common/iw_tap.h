// The IEEE 1149.1 TAP state graph with the specification's state codes: next state
// on a rising TCK edge, and the shortest TMS sequence between two states.
#pragma once

#include <deque>
#include <vector>

namespace iw {

namespace tap {
// IEEE 1149.1 state codes, as in the specification's table.
enum State : int {
  kExit2Dr = 0x0,
  kExit1Dr = 0x1,
  kShiftDr = 0x2,
  kPauseDr = 0x3,
  kSelectIr = 0x4,
  kUpdateDr = 0x5,
  kCaptureDr = 0x6,
  kSelectDr = 0x7,
  kExit2Ir = 0x8,
  kExit1Ir = 0x9,
  kShiftIr = 0xA,
  kPauseIr = 0xB,
  kRunIdle = 0xC,
  kUpdateIr = 0xD,
  kCaptureIr = 0xE,
  kReset = 0xF
};

inline int next(int s, bool tms) {
  switch (s) {
    case kReset: return tms ? kReset : kRunIdle;
    case kRunIdle: return tms ? kSelectDr : kRunIdle;
    case kSelectDr: return tms ? kSelectIr : kCaptureDr;
    case kCaptureDr: return tms ? kExit1Dr : kShiftDr;
    case kShiftDr: return tms ? kExit1Dr : kShiftDr;
    case kExit1Dr: return tms ? kUpdateDr : kPauseDr;
    case kPauseDr: return tms ? kExit2Dr : kPauseDr;
    case kExit2Dr: return tms ? kUpdateDr : kShiftDr;
    case kUpdateDr: return tms ? kSelectDr : kRunIdle;
    case kSelectIr: return tms ? kReset : kCaptureIr;
    case kCaptureIr: return tms ? kExit1Ir : kShiftIr;
    case kShiftIr: return tms ? kExit1Ir : kShiftIr;
    case kExit1Ir: return tms ? kUpdateIr : kPauseIr;
    case kPauseIr: return tms ? kExit2Ir : kPauseIr;
    case kExit2Ir: return tms ? kUpdateIr : kShiftIr;
    default: return tms ? kSelectDr : kRunIdle;  // Update-IR
  }
}

// Shortest TMS sequence from one state to another (empty when equal).
inline std::vector<bool> path(int from, int to) {
  if (from == to) return {};
  int prev[16];
  bool via[16];
  bool seen[16] = {};
  std::deque<int> queue{from};
  seen[from] = true;
  while (!queue.empty()) {
    int s = queue.front();
    queue.pop_front();
    for (int t = 0; t < 2; ++t) {
      int n = next(s, t != 0);
      if (seen[n]) continue;
      seen[n] = true;
      prev[n] = s;
      via[n] = t != 0;
      queue.push_back(n);
    }
  }
  std::vector<bool> tms;
  for (int s = to; s != from; s = prev[s]) tms.insert(tms.begin(), via[s]);
  return tms;
}
}  // namespace tap

}  // namespace iw
