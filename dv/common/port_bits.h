#ifndef PCP_PORT_BITS_H
#define PCP_PORT_BITS_H

#include <cstdint>
#include <type_traits>

namespace pcp {

// bit fields of Verilated ports of any width, which are stored as 32-bit words; a port is
// passed by reference, or as a pointer to its first word
template <class T>
inline uint32_t* port_words(T& port) {
  if constexpr (std::is_pointer_v<T>) {
    return reinterpret_cast<uint32_t*>(port);
  } else {
    return reinterpret_cast<uint32_t*>(&port);
  }
}

template <class T>
inline const uint32_t* port_words(const T& port) {
  if constexpr (std::is_pointer_v<T>) {
    return reinterpret_cast<const uint32_t*>(port);
  } else {
    return reinterpret_cast<const uint32_t*>(&port);
  }
}

// ports of up to 64 bits are plain integers of their own width, and are written as such
template <class T>
inline void put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    for (unsigned i = 0; i < width; i++) {
      const T mask = T(T(1) << (lsb + i));
      port = ((value >> i) & 1) ? T(port | mask) : T(port & T(~mask));
    }
  } else {
    uint32_t* words = port_words(port);
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      words[bit / 32] = ((value >> i) & 1) ? (words[bit / 32] | mask) : (words[bit / 32] & ~mask);
    }
  }
}

template <class T>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  if constexpr (std::is_integral_v<T>) {
    for (unsigned i = 0; i < width; i++) {
      value |= uint64_t((uint64_t(port) >> (lsb + i)) & 1) << i;
    }
  } else {
    const uint32_t* words = port_words(port);
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
  }
  return value;
}

}  // namespace pcp

#endif
