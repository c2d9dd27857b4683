#include "data_env.h"

using namespace pcp;

namespace {

struct ChaseFrame {
  std::vector<uint8_t> payload;
  std::vector<uint8_t> input;
  DecodeJob model;
};

// noisy frames until the model's regular attempt fails and a pattern other than 0 passes with the
// sent codeword, so that the passing pattern flips at least one ranked position
ChaseFrame chase_frame(const std::vector<uint8_t>& frozen, const Descriptor& d, double ebn0_db) {
  Rng search(7);
  const double rate = double(d.k - d.crc_len) / d.e;
  for (int trial = 0; trial < 2000; ++trial) {
    ChaseFrame f;
    f.payload.resize(size_t(d.k - d.crc_len));
    for (auto& bit : f.payload) bit = search.next() & 1;
    const std::vector<uint8_t> codeword = encode_codeword(attach_crc(f.payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
    f.input = transmitted(awgn(codeword, ebn0_db, rate, search.next()), d.e, false);
    f.model = decode_job(d, 0, pack_bits(frozen), f.input, {}, build());
    if (f.model.record.status == ST_OK && f.model.passing_pattern > 0 && f.model.codeword == codeword &&
        f.model.output == pack_bits(f.payload))
      return f;
  }
  fatal("%s: no frame in 2000 where a pattern above 0 passes", name("chase search", d).c_str());
}

}  // namespace

// a decode at L = 1, a noisy list decode at L = 4 and a Chase job whose pattern passes, each against the model
PCP_TEST(gates_list_decode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int n = 7;
  const int k = 48;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
  for (int list_size : {1, 4}) {
    const Descriptor d = code_desc(n, k, 1 << n, 11, 0, list_size);
    decode_frame(env, frozen, d, 2.0, name("gate-level decode", d));
  }

  const int t = 3;
  const Descriptor chase = code_desc(n, k, 1 << n, 11, chase_flags(t, 1 << t), 1);
  const ChaseFrame f = chase_frame(frozen, chase, 2.0);
  const int pattern = f.model.passing_pattern;
  const uint8_t chase_byte = uint8_t(CPL_CHASE_RAN | CPL_CHASE_PASSED | pattern);
  check(f.model.record.chase == chase_byte && f.model.record.attempts == pattern + 2 &&
            (f.model.record.flags & CPL_CRC_OK),
        "chase frame: the model gives CHASE %02x ATTEMPTS %u flags %02x for pattern %d", f.model.record.chase,
        f.model.record.attempts, f.model.record.flags, pattern);
  env.decode(frozen, chase, f.input, true, name("gate-level chase", chase));
  const uint32_t chase_tag = env.next_tag - 1;
  env.finish(kLimit);
  check(env.records.size() == 3, "gate-level decode: %zu completion records, expected 3", env.records.size());

  bool seen = false;
  for (const auto& record : env.records) {
    if (record.c.tag != chase_tag) continue;
    seen = true;
    check(record.c.status == ST_OK && (record.c.flags & CPL_CRC_OK) && record.c.chase == chase_byte &&
              record.c.attempts == pattern + 2,
          "gate-level chase: STATUS %s flags %02x CHASE %02x ATTEMPTS %u, expected OK, CRC_OK, %02x and %d",
          status_name(record.c.status).c_str(), record.c.flags, record.c.chase, record.c.attempts, chase_byte,
          pattern + 2);
  }
  check(seen, "gate-level chase: no record of tag %08x", chase_tag);
  note("gate-level chase: pattern %d of %d passed", pattern, 1 << t);
}
