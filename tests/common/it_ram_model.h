// Model of a one-port RAM with no write mask (trace buffer specification, "RAM"): a
// write stores its word on the edge it is presented at, a read returns the addressed
// word after that edge. The bench drives the inputs from its own flops right after an
// edge and samples the read data into its own flop on the next edge. Words are kept as
// 32-bit pieces, least significant first, so any width fits.
#pragma once

#include <cstdint>
#include <vector>

namespace it {

class RamModel {
 public:
  RamModel(uint32_t depth, int width)
      : depth_(depth), width_(width), pieces_((width + 31) / 32),
        mem_(size_t(depth) * size_t(pieces_)), written_(depth, false) {}

  struct Port {
    bool ce = false, we = false;
    uint32_t addr = 0;
    std::vector<uint32_t> wdata;
  };

  // One rising edge with the inputs presented before it. Returns true when the edge
  // performed a read, with its word in `rdata` (valid only where `known`: a word never
  // written since the model started has no defined content).
  bool edge(const Port& p, std::vector<uint32_t>& rdata, bool& known) {
    if (!p.ce) return false;
    uint32_t a = p.addr % depth_;
    if (p.we) {
      for (int i = 0; i < pieces_; ++i)
        mem_[size_t(a) * pieces_ + i] = (i < int(p.wdata.size()) ? p.wdata[i] : 0) & piece_mask(i);
      written_[a] = true;
      return false;
    }
    rdata.assign(mem_.begin() + long(size_t(a) * pieces_),
                 mem_.begin() + long(size_t(a) * pieces_ + pieces_));
    known = written_[a];
    return true;
  }
  int pieces() const { return pieces_; }
  uint32_t piece_mask(int i) const {
    int bits = width_ - 32 * i;
    return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  }

 private:
  uint32_t depth_;
  int width_, pieces_;
  std::vector<uint32_t> mem_;
  std::vector<bool> written_;
};

}  // namespace it
