// Boundary-scan expectations from the specification's tables (pin mux, capture), as
// plain functions of the configuration, a pattern in the update stage and the inputs,
// shared by the OpenOCD benches of imp_bscan alone and behind imp-watch's TAP.
#pragma once
#include <cstdint>

#include "ib_model.h"

namespace ib {

// Pins in EXTEST or CLAMP with the pattern P in the update stage (bit p = position p).
inline Pins pins_from_pattern(const Config& cfg, uint64_t P, uint64_t pad_in, uint64_t board) {
  Pins p;
  auto bit = [&](CellKind kind, int pin) {
    return (P >> cfg.position_of(cfg.cell_index(kind, pin))) & 1;
  };
  p.core_in = pad_in;
  for (int k = 0; k < cfg.num_out; ++k) {
    p.pad_out |= bit(kOutput, k) << k;
    p.pad_out_en |= bit(kOutEn, cfg.out_en_map[k]) << k;
  }
  for (int b = 0; b < cfg.num_bidir; ++b) {
    p.pad_bidir_out |= bit(kBidirData, b) << b;
    p.pad_bidir_en |= bit(kBidirCtrl, b) << b;
  }
  p.core_bidir_in = pad_feedback(p, board, cfg.num_bidir);
  return p;
}

// Pins in HIGHZ with the pattern P in the update stage: data from the update stage,
// every enable 0, the bidirectional inputs from the board.
inline Pins pins_highz(const Config& cfg, uint64_t P, uint64_t pad_in, uint64_t board) {
  Pins p = pins_from_pattern(cfg, P, pad_in, board);
  p.pad_out_en = 0;
  p.pad_bidir_en = 0;
  p.core_bidir_in = pad_feedback(p, board, cfg.num_bidir);
  return p;
}

// What Capture-DR of the boundary register loads from the inputs `e` (the pads'
// feedback already in e.pad_bidir_in), bit p = position p.
inline uint64_t capture_word(const Config& cfg, const Inputs& e) {
  uint64_t v = 0;
  for (int p = 0; p < cfg.length(); ++p) {
    int c = cfg.chain_order[p], n = cfg.pin(c);
    uint64_t src = 0;
    switch (cfg.kind(c)) {
      case kInput: src = e.pad_in; break;
      case kOutput: src = e.core_out; break;
      case kOutEn: src = e.core_out_en; break;
      case kBidirData: src = e.pad_bidir_in; break;
      default: src = e.core_bidir_en; break;
    }
    v |= ((src >> n) & 1) << p;
  }
  return v;
}

}  // namespace ib
