// Verilator port values as 32-bit pieces, least significant first: up to 32 bits an
// integer, up to 64 a 64-bit integer, wider an array of 32-bit words.
#pragma once

#include <cstdint>
#include <type_traits>
#include <vector>

namespace itv {

template <class Port>
void put(Port& port, const std::vector<uint32_t>& pieces) {
  if constexpr (std::is_integral<Port>::value) {
    uint64_t v = pieces.size() > 0 ? pieces[0] : 0;
    if (sizeof(Port) > 4 && pieces.size() > 1) v |= uint64_t(pieces[1]) << 32;
    port = Port(v);
  } else {
    for (size_t i = 0; i < pieces.size(); ++i) port[i] = pieces[i];
  }
}

template <class Port>
std::vector<uint32_t> get(const Port& port, int n) {
  std::vector<uint32_t> out(size_t(n), 0);
  if constexpr (std::is_integral<Port>::value) {
    uint64_t v = uint64_t(port);
    out[0] = uint32_t(v);
    if (n > 1) out[1] = uint32_t(v >> 32);
  } else {
    for (int i = 0; i < n; ++i) out[size_t(i)] = port[size_t(i)];
  }
  return out;
}

// Sets `width` bits of `value` at bit `lsb` of a piece vector.
inline void set_field(std::vector<uint32_t>& pieces, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      pieces[size_t(bit / 32)] |= mask;
    else
      pieces[size_t(bit / 32)] &= ~mask;
  }
}

}  // namespace itv
