#ifndef PCP_RINGS_H
#define PCP_RINGS_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

#include "pcp_model.h"

namespace pcp {

// byte layouts of the interface specification, sections Descriptors, Completion records and
// Scatter lists; typed from the document rather than taken from the register header or the
// package, so that a disagreement among the three shows up in a test

inline void put_le(uint8_t* p, uint64_t v, unsigned n) {
  for (unsigned i = 0; i < n; i++) p[i] = uint8_t(v >> (8 * i));
}

inline uint64_t get_le(const uint8_t* p, unsigned n) {
  uint64_t v = 0;
  for (unsigned i = 0; i < n; i++) v |= uint64_t(p[i]) << (8 * i);
  return v;
}

constexpr unsigned kDescBytes = 64;
constexpr unsigned kCplBytes = 32;
constexpr unsigned kSgBytes = 16;

inline std::array<uint8_t, kDescBytes> desc_image(const Descriptor& d, uint64_t reserved = 0) {
  std::array<uint8_t, kDescBytes> b{};
  put_le(&b[0x00], d.tag, 4);
  put_le(&b[0x04], d.n_log2, 1);
  put_le(&b[0x05], d.list_size, 1);
  put_le(&b[0x06], d.flags, 2);
  put_le(&b[0x08], d.k, 2);
  put_le(&b[0x0A], d.e, 2);
  put_le(&b[0x0C], d.crc_len, 1);
  put_le(&b[0x0D], reserved, 1);
  put_le(&b[0x0E], d.profile_id, 2);
  put_le(&b[0x10], d.crc_poly, 4);
  put_le(&b[0x14], d.crc_init, 4);
  put_le(&b[0x18], d.mask_addr, 8);
  put_le(&b[0x20], d.in_addr, 8);
  put_le(&b[0x28], d.out_addr, 8);
  put_le(&b[0x30], d.comb_addr, 8);
  put_le(&b[0x38], reserved, 8);
  return b;
}

struct CplRecord {
  Completion c;
  bool reserved_zero = true;
};

inline CplRecord record_from_image(const uint8_t* b) {
  CplRecord r;
  r.c.tag = uint32_t(get_le(&b[0x00], 4));
  r.c.status = b[0x04];
  r.c.type = b[0x05];
  r.c.flags = b[0x06];
  r.c.list_used = b[0x07];
  r.c.attempts = b[0x08];
  r.c.chase = b[0x09];
  r.c.ring_index = uint16_t(get_le(&b[0x0A], 2));
  r.c.cycles = uint32_t(get_le(&b[0x0C], 4));
  r.c.select_cycles = uint32_t(get_le(&b[0x10], 4));
  r.c.crc_pass = uint32_t(get_le(&b[0x14], 4));
  r.reserved_zero = (b[0x06] & 0xF8) == 0;
  for (unsigned i = 0x18; i < 0x20; i++) r.reserved_zero = r.reserved_zero && b[i] == 0;
  r.c.reserved_zero = r.reserved_zero;
  return r;
}

struct SgEntry {
  uint64_t addr;
  uint32_t len;
  bool last;
  uint32_t other_flags = 0;
};

inline std::vector<uint8_t> sg_image(const std::vector<SgEntry>& list) {
  std::vector<uint8_t> b(list.size() * kSgBytes, 0);
  for (size_t i = 0; i < list.size(); i++) {
    uint8_t* p = &b[i * kSgBytes];
    put_le(p + 0x00, list[i].addr, 8);
    put_le(p + 0x08, list[i].len, 4);
    put_le(p + 0x0C, (list[i].other_flags & ~1u) | (list[i].last ? 1u : 0u), 4);
  }
  return b;
}

// a valid code of length 2^n_log2 and dimension k from the construction in the reference model
struct Code {
  Descriptor desc;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> mask;
};

inline Code make_code(unsigned n_log2, unsigned k, unsigned e, unsigned crc_len, uint16_t profile_id,
                      double design_snr_db = 2.0) {
  Code code;
  unsigned n = 1u << n_log2;
  code.frozen = frozen_bhattacharyya(int(n_log2), int(k), design_snr_db);
  if (e < n) {
    // shortening needs the last n - e positions frozen
    std::vector<double> z = bhattacharyya_log(int(n_log2), design_snr_db, double(k) / n);
    std::vector<int> order;
    for (unsigned i = 0; i < e; i++) order.push_back(int(i));
    std::sort(order.begin(), order.end(), [&](int a, int b) { return z[a] < z[b]; });
    code.frozen.assign(n, 1);
    for (unsigned i = 0; i < k; i++) code.frozen[order[i]] = 0;
  }
  code.mask = pack_bits(code.frozen);
  code.desc.n_log2 = uint8_t(n_log2);
  code.desc.list_size = 1;
  code.desc.k = uint16_t(k);
  code.desc.e = uint16_t(e);
  code.desc.crc_len = uint8_t(crc_len);
  code.desc.profile_id = profile_id;
  code.desc.crc_poly = crc_len == 24 ? 0x864CFBu : crc_len == 16 ? 0x1021u : crc_len == 11 ? 0x621u
                       : crc_len == 6 ? 0x21u : (1u << crc_len) - 1;
  code.desc.crc_init = 0;
  return code;
}

}  // namespace pcp

#endif
