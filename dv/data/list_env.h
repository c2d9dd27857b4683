#ifndef PCP_LIST_ENV_H
#define PCP_LIST_ENV_H

#include "data_env.h"

namespace pcp {

inline int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

// largest N_LOG2 a job of this list size may use in this build
inline int max_n_log2(int list_size) { return std::min(12, build().n_max_log2 - log2_of(list_size)); }

inline bool fits(int n, int list_size) { return n >= 5 && n <= max_n_log2(list_size); }

// the model with list decoding, whatever the build, so that frames can be chosen on every build
inline Build list_build() {
  Build b = build();
  b.list_en = true;
  return b;
}

// payload of a codeword estimate and whether its CRC passes
inline bool crc_passes(const std::vector<uint8_t>& codeword, const std::vector<uint8_t>& frozen, const Descriptor& d,
                       std::vector<uint8_t>* payload) {
  const std::vector<int> positions = info_positions(frozen);
  std::vector<uint8_t> bits;
  for (int position : positions) bits.push_back(codeword[position]);
  const size_t payload_bits = bits.size() - d.crc_len;
  std::vector<uint8_t> head(bits.begin(), bits.begin() + payload_bits);
  uint32_t attached = 0;
  for (size_t j = payload_bits; j < bits.size(); ++j) attached = attached << 1 | bits[j];
  if (payload) *payload = head;
  return d.crc_len > 0 && crc(head, d.crc_len, d.crc_poly, d.crc_init) == attached;
}

inline void flush(DataEnv& env) {
  env.doorbell(true);
  env.finish(kLimit);
}

// A frame of N = 2^n and K = N/2 whose short CRC passes on a wrong path ahead of the path sent, which survives
// below it. The passing path is rank 0, or with below_rank0 it follows a rank that fails the CRC.
inline void wrong_path_passes_crc(DataEnv& env, Rng& search, const char* label, int n, int list_size, int crc_len,
                                  double ebn0_db, bool below_rank0) {
  const int length = 1 << n;
  const int k = length / 2;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 1.0);
  const std::vector<uint8_t> records = compile_profile(frozen);
  const Descriptor d = code_desc(n, k, length, crc_len, 0, list_size);
  for (int trial = 0; trial < 20000; ++trial) {
    std::vector<uint8_t> payload(k - crc_len);
    for (auto& bit : payload) bit = search.next() & 1;
    const std::vector<uint8_t> codeword =
        encode_codeword(attach_crc(payload, crc_len, d.crc_poly, d.crc_init), frozen);
    const std::vector<int8_t> llrs = awgn(codeword, ebn0_db, double(k - crc_len) / length, search.next());
    const ListResult model = decode_list(front_end(llrs, n, length, false), records, n, list_size);
    int passing = -1;
    int sent = -1;
    std::vector<uint8_t> chosen;
    for (int rank = 0; rank < int(model.codewords.size()); ++rank) {
      if (passing < 0 && crc_passes(model.codewords[rank], frozen, d, &chosen)) passing = rank;
      if (sent < 0 && model.codewords[rank] == codeword) sent = rank;
    }
    if (passing < 0 || sent <= passing || (passing > 0) != below_rank0) continue;

    const std::string what = name(label, d) + " trial " + std::to_string(trial);
    note("%s: passing rank %d, sent rank %d of %d", what.c_str(), passing, sent, model.paths);
    env.decode(frozen, d, as_bytes(llrs), false, what);
    if (env.last_decode.record.status != ST_OK) return;
    check(env.last_decode.record.flags == PCP_CPL_FLAG_CRC_OK, "%s: the job model does not set CRC_OK", what.c_str());
    check(env.last_decode.output == pack_bits(chosen), "%s: the job model does not return rank %d", what.c_str(),
          passing);
    check(env.last_decode.output != pack_bits(payload), "%s: the job model returns the payload sent", what.c_str());
    return;
  }
  fail("L=%d C=%d: no frame whose CRC passes on a wrong path first%s", list_size, crc_len,
       below_rank0 ? " below rank 0" : "");
}

}  // namespace pcp

#endif
