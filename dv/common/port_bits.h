#ifndef PCP_PORT_BITS_H
#define PCP_PORT_BITS_H

#include <cstdint>

namespace pcp {

// bit fields of wide Verilated ports, which are arrays of 32-bit words
template <class W>
inline void put_bits(W& w, unsigned lsb, unsigned width, uint64_t v) {
  for (unsigned i = 0; i < width; i++) {
    unsigned b = lsb + i;
    uint32_t m = 1u << (b & 31);
    if ((v >> i) & 1)
      w[b >> 5] |= m;
    else
      w[b >> 5] &= ~m;
  }
}

template <class W>
inline uint64_t get_bits(const W& w, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned b = lsb + i;
    v |= uint64_t((w[b >> 5] >> (b & 31)) & 1) << i;
  }
  return v;
}

}  // namespace pcp

#endif
