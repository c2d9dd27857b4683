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

struct ListFrame {
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> input;
  DecodeJob model;
};

Descriptor with_list(Descriptor d, int list_size) {
  d.list_size = uint8_t(list_size);
  return d;
}

// noisy frames until L = 1 and half the list both miss the sent codeword and the whole list finds it with its
// CRC, so that the result needs paths ranked in the lower half of the list
ListFrame list_frame(const std::vector<uint8_t>& frozen, const Descriptor& d, double ebn0_db, uint64_t seed) {
  Rng search(seed);
  const double rate = double(d.k - d.crc_len) / d.e;
  const std::vector<uint8_t> mask = pack_bits(frozen);
  for (int trial = 0; trial < 2000; ++trial) {
    std::vector<uint8_t> payload(size_t(d.k - d.crc_len));
    for (auto& bit : payload) bit = search.next() & 1;
    ListFrame f;
    f.codeword = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
    f.input = transmitted(awgn(f.codeword, ebn0_db, rate, search.next()), d.e, false);
    f.model = decode_job(d, 0, mask, f.input, {}, build());
    const std::vector<uint8_t> sent = d.flags & PCP_FLAG_OUT_CODEWORD ? pack_bits(f.codeword) : pack_bits(payload);
    if (f.model.record.status != ST_OK || !(f.model.record.flags & CPL_CRC_OK) || f.model.codeword != f.codeword ||
        f.model.output != sent || f.model.record.list_used != d.list_size)
      continue;
    if (decode_job(with_list(d, 1), 0, mask, f.input, {}, build()).codeword == f.codeword) continue;
    if (decode_job(with_list(d, d.list_size / 2), 0, mask, f.input, {}, build()).codeword == f.codeword) continue;
    return f;
  }
  fatal("%s: no frame in 2000 that L = 1 and L = %d miss and the list finds", name("list search", d).c_str(),
        d.list_size / 2);
}

}  // namespace

// a decode at L = 1, a noisy list decode at L = 4, a Chase job whose pattern passes, and noisy list decodes at
// L = 32 and N = 128 and at L = 16 and N = 256 that the halved list would miss, each against the model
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

  // the longest frames that L = 32 and L = 16 allow in this build, the second returning its codeword
  struct ListJob {
    int n;
    int k;
    int crc_len;
    uint16_t flags;
    int list_size;
    uint64_t seed;
  };
  const ListJob list_jobs[] = {{7, 64, 16, 0, 32, 0x6A7E32}, {8, 128, 11, PCP_FLAG_OUT_CODEWORD, 16, 0x6A7E16}};
  std::map<uint32_t, int> list_tags;
  for (const ListJob& job : list_jobs) {
    const std::vector<uint8_t> list_frozen = frozen_bhattacharyya(job.n, job.k, 2.0);
    const Descriptor d = code_desc(job.n, job.k, 1 << job.n, job.crc_len, job.flags, job.list_size);
    check(job.list_size << job.n == 1 << build().n_max_log2, "%s: L times N is not the build's largest",
          name("gate-level list", d).c_str());
    const ListFrame frame = list_frame(list_frozen, d, 1.5, job.seed);
    env.decode(list_frozen, d, frame.input, true, name("gate-level list", d));
    list_tags[env.next_tag - 1] = job.list_size;
    note("%s: bound %llu cycles", name("gate-level list", d).c_str(), (unsigned long long)frame.model.bound);
  }

  const size_t jobs = 3 + std::size(list_jobs);
  env.finish(kLimit);
  check(env.records.size() == jobs, "gate-level decode: %zu completion records, expected %zu", env.records.size(),
        jobs);

  bool seen = false;
  for (const auto& record : env.records) {
    const auto list = list_tags.find(record.c.tag);
    if (list != list_tags.end()) {
      check(record.c.status == ST_OK && (record.c.flags & CPL_CRC_OK) && record.c.list_used == list->second &&
                record.c.attempts == 1,
            "gate-level list tag %08x: STATUS %s flags %02x LIST_USED %u ATTEMPTS %u, expected OK, CRC_OK, %d and 1",
            record.c.tag, status_name(record.c.status).c_str(), record.c.flags, record.c.list_used,
            record.c.attempts, list->second);
      list_tags.erase(list);
    }
    if (record.c.tag != chase_tag) continue;
    seen = true;
    check(record.c.status == ST_OK && (record.c.flags & CPL_CRC_OK) && record.c.chase == chase_byte &&
              record.c.attempts == pattern + 2,
          "gate-level chase: STATUS %s flags %02x CHASE %02x ATTEMPTS %u, expected OK, CRC_OK, %02x and %d",
          status_name(record.c.status).c_str(), record.c.flags, record.c.chase, record.c.attempts, chase_byte,
          pattern + 2);
  }
  check(seen, "gate-level chase: no record of tag %08x", chase_tag);
  check(list_tags.empty(), "gate-level list: %zu jobs without a record", list_tags.size());
  note("gate-level chase: pattern %d of %d passed", pattern, 1 << t);
}
