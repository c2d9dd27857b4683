#include "data_env.h"

using namespace pcp;


PCP_TEST(codes) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (const TestCode& code : kTestCodes) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(code.n_log2, code.k, code.design_db);
    for (int crc_len : {0, 24}) {
      const Descriptor d = code_desc(code.n_log2, code.k, 1 << code.n_log2, crc_len);
      decode_frame(env, frozen, d, code.frame_db, name("test code", d));
      ++jobs;
    }
  }
  env.finish(kLimit);
}

PCP_TEST(eight_five_invalid) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  const std::vector<uint8_t> frozen = {1, 1, 1, 0, 0, 0, 0, 0};
  const Descriptor d = code_desc(3, 5, 8);
  env.decode(frozen, d, std::vector<uint8_t>(8, 9), true, "(8, 5) decode");
  check(env.last_decode.record.status == ST_INVALID, "the model does not reject (8, 5)");
  env.encode(frozen, d, {1, 0, 1, 1, 0}, true, "(8, 5) encode");
  env.finish(100000);
  env.check_ring_accesses_only("(8, 5)");
}

PCP_TEST(noiseless_every_n) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    std::vector<int> ks = {1 + int(env.rng() % (length / 4)), length / 2 + int(env.rng() % (length / 2))};
    if (n <= 8 || n == 15) ks.push_back(length - 1);
    if (n <= 6 || n == 12) ks.push_back(length);
    for (int k : ks) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 5));
      const int crc_len = k > 32 ? int(env.rng() % 25) : 0;
      const Descriptor d = code_desc(n, k, length, crc_len);
      decode_frame(env, frozen, d, -1, name("noiseless", d));
      if (++jobs % 8 == 0) env.finish(kLimit);
    }
  }
  env.finish(kLimit);
}

PCP_TEST(out_codeword) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  for (int n : {5, 7, 10, 11, 13, 15}) {
    const int length = 1 << n;
    const int k = length / 2 + int(env.rng() % (length / 3));
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 3.0);
    for (double ebn0 : {-1.0, 2.0}) {
      const Descriptor d = code_desc(n, k, length, 11, PCP_FLAG_OUT_CODEWORD);
      const std::string what = name(ebn0 < 0 ? "codeword, noiseless" : "codeword, AWGN", d);
      const Frame f = decode_frame(env, frozen, d, ebn0, what);
      const auto pieces = env.last_out_pieces;
      env.finish(kLimit);
      const std::vector<uint8_t> seen = env.output_of(pieces);
      check_codeword(seen, frozen, what);
      if (ebn0 < 0) check(seen == pack_bits(f.codeword), "%s: codeword differs from the one sent", what.c_str());
    }
  }
}

PCP_TEST(n32_corners) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int k : {1, 31, 32}) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(5, k, 2.0);
    for (int crc_len : {0, k > 8 ? 8 : 0}) {
      for (double ebn0 : {-1.0, 0.0, 3.0}) {
        const Descriptor d = code_desc(5, k, 32, crc_len);
        decode_frame(env, frozen, d, ebn0, name("N=32", d));
        ++jobs;
      }
    }
  }
  env.finish(kLimit);
}

PCP_TEST(k_max_32768) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  const int length = 1 << 15;
  for (int k : {length - 1, length, 1}) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(15, k, 4.0);
    for (double ebn0 : {-1.0, k == 1 ? -20.0 : 6.0}) {
      const Descriptor d = code_desc(15, k, length, k > 24 ? 24 : 0);
      decode_frame(env, frozen, d, ebn0, name("N=32768", d));
    }
  }
  env.finish(kLimit);
}

PCP_TEST(shorten_odd) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    const int e = (length / 2 + 1 + int(env.rng() % (length / 2 - 2))) | 1;
    const int k = 1 + int(env.rng() % e);
    const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, false, 2.0);
    for (double ebn0 : {-1.0, 2.5}) {
      const Descriptor d = code_desc(n, k, e, k > 16 ? 16 : 0);
      decode_frame(env, frozen, d, ebn0, name("shortened", d));
      ++jobs;
    }
  }
  env.finish(kLimit);
}

PCP_TEST(puncture) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    const int e = length / 2 + 1 + int(env.rng() % (length / 2 - 2));
    const int k = 1 + int(env.rng() % e);
    const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, true, 2.0);
    for (double ebn0 : {-1.0, 2.5}) {
      const Descriptor d = code_desc(n, k, e, k > 16 ? 6 : 0, PCP_FLAG_PUNCTURE);
      decode_frame(env, frozen, d, ebn0, name("punctured", d));
      ++jobs;
    }
  }
  env.finish(kLimit);
}

PCP_TEST(saturated_back_to_back) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  const int ns[] = {15, 5, 12, 6, 14, 10, 5, 15, 8, 11, 13, 9};
  unsigned jobs = 0;
  for (int n : ns) {
    const int length = 1 << n;
    const int k = 1 + int(env.rng() % length);
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 6));
    const Descriptor d = code_desc(n, k, length, k > 24 ? 24 : 0);
    const std::vector<uint8_t> payload = random_bits(k - d.crc_len, env.rng);
    const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
    std::vector<uint8_t> input(length);
    for (int i = 0; i < length; ++i) {
      const bool flip = env.rng() % 64 == 0;
      const bool negative = (codeword[i] != 0) != flip;
      input[i] = uint8_t(negative ? (env.rng() % 2 ? -128 : -127) : 127);
    }
    env.decode(frozen, d, input, false, name("saturated", d));
    ++jobs;
  }
  env.doorbell(true);
  env.finish(kLimit);
}

PCP_TEST(right_spines) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n : {5, 8, 11, 15}) {
    const int length = 1 << n;
    std::vector<uint8_t> last_frozen(length, 0);
    last_frozen[length - 1] = 1;
    std::vector<uint8_t> spine(length, 0);
    for (int step = 1; step < length; step <<= 1) spine[length - step] = 1;
    std::vector<uint8_t> right_rate1(length, 1);
    for (int i = length / 2; i < length; ++i) right_rate1[i] = 0;
    for (int i = 0; i < length / 2; ++i) right_rate1[i] = env.rng() % 3 == 0;
    for (const auto& frozen : {last_frozen, spine, right_rate1}) {
      const int k = mask_weight(frozen);
      const Descriptor d = code_desc(n, k, length, 0);
      decode_frame(env, frozen, d, 3.0, name("right spine", d));
      ++jobs;
    }
  }
  env.finish(kLimit);
}

PCP_TEST(random_masks) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int trial = 0; trial < 24; ++trial) {
    const int n = 5 + int(env.rng() % 8);
    const int length = 1 << n;
    const unsigned density = 1 + unsigned(env.rng() % 7);
    std::vector<uint8_t> frozen(length);
    for (auto& bit : frozen) bit = env.rng() % 8 < density;
    if (mask_weight(frozen) == 0) frozen[env.rng() % length] = 0;
    const int k = mask_weight(frozen);
    const uint16_t flags = uint16_t((env.rng() % 3 == 0 ? PCP_FLAG_IN_SG : 0) | (env.rng() % 3 == 0 ? PCP_FLAG_OUT_SG : 0));
    const Descriptor d = code_desc(n, k, length, 0, flags);
    std::vector<uint8_t> input(length);
    for (auto& byte : input) byte = uint8_t(env.rng());
    env.decode(frozen, d, input, true, name("random mask", d));
    if (++jobs % 8 == 0) env.finish(kLimit);
  }
}

PCP_TEST(profile_cache) {
  DataEnv env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  env.auto_profile = false;

  // distinct masks of weight 512 at N = 1024, one slot each
  std::vector<std::vector<uint8_t>> masks;
  for (int p = 0; p < 6; ++p) masks.push_back(frozen_bhattacharyya(10, 512, 0.5 + p));
  auto mask_reads = [&](uint64_t since) {
    unsigned reads = 0;
    for (size_t i = since; i < env.mem.log().size(); ++i) {
      const AxiAccess& a = env.mem.log()[i];
      if (!a.write && a.id == 1) ++reads;
    }
    return reads;
  };

  // each job runs alone, so the expected hit or miss follows from the LRU order
  auto run = [&](int profile, const std::vector<uint8_t>& frozen, bool hit, const std::string& what, int n = 10) {
    const size_t since = env.mem.log().size();
    Descriptor d = code_desc(n, mask_weight(frozen), 1 << n, 0);
    d.profile_id = uint16_t(profile);
    decode_frame(env, frozen, d, 2.0, what);
    env.finish(kLimit);
    env.tb.step(64);
    const unsigned reads = mask_reads(since);
    if (options().verbose) {
      for (size_t i = since; i < env.mem.log().size(); ++i) {
        const AxiAccess& a = env.mem.log()[i];
        note("  %s id %u addr %llx beats %u", a.write ? "write" : "read", a.id, (unsigned long long)a.addr, a.beats);
      }
    }
    if (check(hit ? reads == 0 : reads > 0, "%s: %s expected, %u mask reads seen", what.c_str(),
              hit ? "hit" : "miss", reads))
      cover(hit ? "cache hit" : "cache miss");
  };

  run(1, masks[0], false, "profile 1 first use");
  run(2, masks[1], false, "profile 2 first use");
  run(3, masks[2], false, "profile 3 first use");
  run(4, masks[3], false, "profile 4 first use");
  run(1, masks[0], true, "profile 1 again");

  // a hit keeps using the cached mask, whatever the descriptor's mask address holds
  {
    const size_t since = env.mem.log().size();
    Descriptor d = code_desc(10, 512, 1024, 0);
    d.profile_id = 2;
    const std::vector<uint8_t> payload = random_bits(512, env.rng);
    const std::vector<uint8_t> codeword = encode_codeword(payload, masks[1]);
    const std::vector<int8_t> llrs = awgn(codeword, 2.0, 0.5, env.rng());
    std::vector<uint8_t> input(llrs.begin(), llrs.end());
    env.decode(masks[1], d, input, false, "profile 2 hit with another mask in memory");
    const std::vector<uint8_t> other = pack_bits(masks[5]);
    env.mem.write(env.last_mask_addr, other.data(), other.size());
    env.doorbell(true);
    env.finish(kLimit);
    env.tb.step(64);
    check(mask_reads(since) == 0, "profile 2 hit: the mask was read again");
  }

  // profile 2 is now the most recent; 3 is the least recent and is replaced
  run(5, masks[4], false, "profile 5 replaces the least recently used");
  run(1, masks[0], true, "profile 1 after the replacement");
  run(2, masks[1], true, "profile 2 after the replacement");
  run(4, masks[3], true, "profile 4 after the replacement");
  const unsigned failures = unsigned(test_state().failures.size());
  run(3, masks[2], false, "profile 3 was replaced");
  if (test_state().failures.size() == failures) cover("cache replacement");

  // the key holds N as well as the ID
  const std::vector<uint8_t> short_mask = frozen_bhattacharyya(9, 256, 2.0);
  run(1, short_mask, false, "profile 1 at N = 512", 9);
  run(1, masks[0], false, "profile 1 at N = 1024 after its slot was taken");

  // K that disagrees with the stored count fails on a hit
  {
    Descriptor d = code_desc(10, 511, 1024, 0);
    d.profile_id = 1;
    env.decode(masks[0], d, std::vector<uint8_t>(1024, 5), true, "K differs on a hit");
    check(env.last_decode.record.status == ST_INVALID, "the model accepts a K that differs from the mask");
    env.finish(kLimit);
  }

  // four slots: every record word of the cache holds this profile
  std::vector<uint8_t> alternating(1 << 15);
  for (size_t i = 0; i < alternating.size(); ++i) alternating[i] = i & 1;
  check(compile_profile(alternating).size() > 3 * 8192, "the alternating mask needs four slots");
  run(9, alternating, false, "four-slot profile", 15);
  run(9, alternating, true, "four-slot profile again", 15);
  run(1, masks[0], false, "profile 1 after the four-slot profile");
  run(9, alternating, false, "four-slot profile after profile 1", 15);

  // three slots
  std::vector<uint8_t> three(1 << 15, 0);
  for (size_t i = 0; i < 20480; ++i) three[i] = i & 1;
  const size_t three_records = compile_profile(three).size();
  check(three_records > 2 * 8192 && three_records <= 3 * 8192, "the three-slot mask has %zu records", three_records);
  run(11, three, false, "three-slot profile", 15);
  run(11, three, true, "three-slot profile again", 15);

  // two slots taken from the least recently used, which need not be adjacent
  std::vector<uint8_t> half_alternating(1 << 14);
  for (size_t i = 0; i < half_alternating.size(); ++i) half_alternating[i] = i & 1;
  run(1, masks[0], false, "profile 1 refill");
  run(2, masks[1], false, "profile 2 refill");
  run(3, masks[2], false, "profile 3 refill");
  run(4, masks[3], false, "profile 4 refill");
  run(2, masks[1], true, "profile 2 touch");
  run(4, masks[3], true, "profile 4 touch");
  run(10, half_alternating, false, "two-slot profile", 14);
  run(2, masks[1], true, "profile 2 beside the two-slot profile");
  run(4, masks[3], true, "profile 4 beside the two-slot profile");
  run(10, half_alternating, true, "two-slot profile again", 14);
  run(1, masks[0], false, "profile 1 was replaced by the two-slot profile");
}

PCP_TEST(flush_while_pinned) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  env.auto_profile = false;
  const std::vector<uint8_t> first = frozen_bhattacharyya(10, 512, 1.0);
  const std::vector<uint8_t> second = frozen_bhattacharyya(10, 600, 3.0);

  // job A holds its profile slot while its LLR reads are held back
  env.mem.hold_reads(1u << 2);
  Descriptor a = code_desc(10, 512, 1024, 0);
  a.profile_id = 3;
  decode_frame(env, first, a, 2.0, "flush: job A, old mask");
  env.tb.wait_until([&] { return env.mem.rd_outstanding(2) > 0; }, 20000, "job A's LLR read");
  env.tb.step(50);
  env.wr(PCP_CMD, PCP_CMD_PROFILE_FLUSH);

  // job B has the same ID and a new mask
  const size_t since = env.mem.log().size();
  Descriptor b = code_desc(10, 600, 1024, 0);
  b.profile_id = 3;
  decode_frame(env, second, b, 3.0, "flush: job B, new mask");
  env.tb.step(2000);
  env.mem.hold_reads(0);
  env.finish(kLimit);
  unsigned reads = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) reads += (!env.mem.log()[i].write && env.mem.log()[i].id == 1);
  if (check(reads > 0, "flush: job B hit the flushed profile")) cover("flush while pinned");

  // a flush during a compile leaves no valid tag
  env.mem.hold_reads(1u << 1);
  Descriptor c = code_desc(10, 512, 1024, 0);
  c.profile_id = 4;
  decode_frame(env, first, c, 2.0, "flush during compile: job C");
  env.tb.wait_until([&] { return env.mem.rd_outstanding(1) > 0; }, 20000, "job C's mask read");
  env.tb.step(20);
  env.wr(PCP_CMD, PCP_CMD_PROFILE_FLUSH);
  env.mem.hold_reads(0);
  env.finish(kLimit);
  const size_t since_d = env.mem.log().size();
  decode_frame(env, first, c, 2.0, "flush during compile: job D, same mask");
  env.finish(kLimit);
  reads = 0;
  for (size_t i = since_d; i < env.mem.log().size(); ++i)
    reads += (!env.mem.log()[i].write && env.mem.log()[i].id == 1);
  if (check(reads > 0, "flush during compile: job D hit a profile whose compile met the flush"))
    cover("flush during compile");
}

// a mix of every descriptor field the model covers, both engines, under stress
PCP_TEST(random_jobs) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int job = 0; job < 40; ++job) {
    const int n = 5 + int(env.rng() % 11);
    const int length = 1 << n;
    const int e = env.rng() % 3 ? length : length / 2 + int(env.rng() % (length / 2));
    const bool puncture = e < length && env.rng() % 2;
    const int k = 1 + int(env.rng() % e);
    const int crc_len = k > 1 ? int(env.rng() % std::min(25, k)) : 0;
    const bool random_mask = e == length && env.rng() % 4 == 0;
    std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, puncture, double(env.rng() % 6) - 1.0);
    if (random_mask) {
      for (auto& bit : frozen) bit = env.rng() % 2;
      frozen[env.rng() % length] = 0;
    }
    const int weight = mask_weight(frozen);
    uint16_t flags = uint16_t((puncture ? PCP_FLAG_PUNCTURE : 0) | (env.rng() % 4 == 0 ? PCP_FLAG_IN_SG : 0) |
                              (env.rng() % 4 == 0 ? PCP_FLAG_OUT_SG : 0));
    const int code_k = env.rng() % 16 == 0 ? weight + 1 : weight;
    if (env.rng() % 2) {
      if (env.rng() % 3 == 0) flags |= PCP_FLAG_OUT_CODEWORD;
      Descriptor d = code_desc(n, code_k, e, std::min(crc_len, std::max(0, code_k - 1)), flags);
      d.crc_poly |= uint32_t(env.rng()) & 0xFF000000u;
      d.crc_init = uint32_t(env.rng());
      if (code_k != weight || env.rng() % 3 == 0) {
        std::vector<uint8_t> input(e);
        for (auto& byte : input) byte = uint8_t(env.rng());
        env.decode(frozen, d, input, true, name("random decode", d));
      } else {
        decode_frame(env, frozen, d, env.rng() % 3 == 0 ? -1.0 : double(env.rng() % 5), name("random decode", d));
      }
    } else {
      Descriptor d = code_desc(n, code_k, e, std::min(crc_len, std::max(0, code_k - 1)), flags);
      d.crc_poly |= uint32_t(env.rng()) & 0xFF000000u;
      d.crc_init = uint32_t(env.rng());
      env.encode(frozen, d, random_bits(std::max(0, code_k - d.crc_len), env.rng), true, name("random encode", d));
    }
  }
  env.finish(kLimit);
}

// two sibling leaves under a left child: the g step of the parent needs a word of each leaf
// from the same stage in one cycle
PCP_TEST(sibling_leaves) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int leaf_log2 : {7, 8, 9}) {
    const int leaf = 1 << leaf_log2;
    const int n = leaf_log2 + 3;
    std::vector<uint8_t> frozen(size_t(1) << n, 0);
    for (int i = 0; i < leaf - 1; ++i) frozen[i] = 1;
    frozen[2 * leaf] = 1;
    for (int i = 4 * leaf; i < 5 * leaf - 1; ++i) frozen[i] = 1;
    int k = 0;
    for (uint8_t bit : frozen) k += bit ? 0 : 1;
    const std::vector<uint8_t> records = compile_profile(frozen);
    bool pair = false;
    for (size_t i = 0; i + 1 < records.size(); ++i) pair = pair || (records[i] == REC_REP && records[i + 1] == REC_RATE1);
    check(pair, "leaf %d: no REP leaf beside a rate-1 leaf in the schedule", leaf);
    for (int frame = 0; frame < 4; ++frame) {
      const Descriptor d = code_desc(n, k, 1 << n, 16, frame & 1 ? PCP_FLAG_OUT_CODEWORD : 0);
      decode_frame(env, frozen, d, frame == 0 ? -1 : 2.5, name("sibling leaves", d), false);
    }
    env.doorbell(true);
    env.finish(kLimit);
  }
}
