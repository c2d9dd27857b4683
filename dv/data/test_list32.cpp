#include "list_env.h"

using namespace pcp;

namespace {

constexpr unsigned kLlrReadId = 2;

// saturated bytes of a codeword, both encodings of -127 and -128 for a one
std::vector<uint8_t> saturated(const std::vector<uint8_t>& codeword, std::mt19937_64& rng) {
  std::vector<uint8_t> bytes(codeword.size());
  for (size_t i = 0; i < codeword.size(); ++i) bytes[i] = codeword[i] ? (rng() % 2 ? 0x80 : 0x81) : 0x7F;
  return bytes;
}

}  // namespace

// noiseless and noisy frames at every N that L = 16 and 32 allow
PCP_TEST(list_l32_every_n) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int list_size : {16, 32}) {
    for (int n = 5; fits(n, list_size); ++n) {
      const int length = 1 << n;
      const int ks[] = {2 + int(env.rng() % (length / 4)), length / 4 + int(env.rng() % (length / 2)),
                        length - 2 - int(env.rng() % (length / 8))};
      for (size_t i = 0; i < std::size(ks); ++i) {
        const int k = ks[i];
        const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 5));
        const int crc_len = k > 32 ? int(8 + env.rng() % 17) : k > 4 ? int(env.rng() % 4) : 0;
        for (double ebn0 : {-1.0, 1.0 + double(env.rng() % 3)}) {
          const Descriptor d = code_desc(n, k, length, crc_len, 0, list_size);
          decode_frame(env, frozen, d, ebn0, name(ebn0 < 0 ? "list L32 every N, noiseless" : "list L32 every N", d),
                       false);
          if (++jobs % 6 == 0) flush(env);
        }
      }
    }
  }
  flush(env);
}

// REP (K = 1), SPC (K = N - 1) and rate-1 (K = N) roots at every N, noiseless and noisy; at L = 32 a rate-1
// root of N >= 32 runs 31 candidate steps and an SPC root 31 steps over 32 ranked positions
PCP_TEST(list_l32_leaf_roots) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int list_size : {16, 32}) {
    for (int n = 5; fits(n, list_size); ++n) {
      const int length = 1 << n;
      for (int k : {1, length - 1, length}) {
        const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
        const uint8_t root = compile_profile(frozen).at(0);
        const uint8_t expected_root = k == 1 ? REC_REP : k == length ? REC_RATE1 : REC_SPC;
        check(root == expected_root, "N=%d K=%d: root record %u, expected %u", length, k, root, expected_root);
        const int crc_len = k > 16 ? (n == 5 ? 8 : 24) : 0;
        for (double ebn0 : {-1.0, 0.0, 3.0}) {
          const Descriptor d = code_desc(n, k, length, crc_len, ebn0 == 0.0 ? PCP_FLAG_OUT_CODEWORD : 0, list_size);
          decode_frame(env, frozen, d, ebn0, name("list L32 leaf root", d), false);
        }
      }
      flush(env);
    }
  }
}

// DR-35: REP-SPC nodes whose REP half and SPC half both fork, first in the job and behind earlier forks,
// with a rate-0 run before them in one mask and after them in another
PCP_TEST(list_l32_repspc_forks) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  static const uint8_t repspc[8] = {1, 1, 1, 0, 1, 0, 0, 0};
  for (int list_size : {16, 32}) {
    for (int n : {5, 7, 10}) {
      if (!fits(n, list_size)) continue;
      const int length = 1 << n;
      for (int shape = 0; shape < 3; ++shape) {
        std::vector<uint8_t> frozen(length);
        for (int i = 0; i < length; ++i) frozen[i] = repspc[i % 8];
        if (shape == 1) std::fill(frozen.begin(), frozen.begin() + length / 4, 1);
        if (shape == 2) std::fill(frozen.end() - length / 4, frozen.end(), 1);
        const std::vector<uint8_t> records = compile_profile(frozen);
        const size_t count = size_t(std::count(records.begin(), records.end(), uint8_t(REC_REPSPC)));
        check(count >= size_t(length / 16), "N=%d shape %d: %zu REP-SPC records", length, shape, count);
        const int k = mask_weight(frozen);
        for (double ebn0 : {-1.0, 0.5, 1.5, 2.5}) {
          const Descriptor d = code_desc(n, k, length, k > 24 ? 11 : 4, shape == 2 ? PCP_FLAG_OUT_CODEWORD : 0,
                                         list_size);
          decode_frame(env, frozen, d, ebn0, name("list L32 REP-SPC forks", d), false);
        }
      }
      flush(env);
    }
  }
}

// noisy frames of the test codes with 11-, 16- and 24-bit CRCs
PCP_TEST(list_l32_codes) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int code = 0; code < 3; ++code) {
    const TestCode& c = kTestCodes[code];
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n_log2, c.k, c.design_db);
    for (int list_size : {16, 32}) {
      if (!fits(c.n_log2, list_size)) continue;
      for (int crc_len : {11, 16, 24}) {
        for (double ebn0 : {c.frame_db - 0.75, c.frame_db - 0.25, c.frame_db}) {
          const Descriptor d = code_desc(c.n_log2, c.k, 1 << c.n_log2, crc_len, 0, list_size);
          decode_frame(env, frozen, d, ebn0, name("list L32 code", d), false);
          if (++jobs % 6 == 0) flush(env);
        }
      }
    }
  }
  flush(env);
}

// shortened and punctured codes, a shortened (1024, 512) at L = 32 among them
PCP_TEST(list_l32_rate_matching) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  struct Case {
    int n;
    int k;
    int e;
    bool puncture;
    int list_size;
  };
  std::vector<Case> cases = {{10, 512, 901, false, 32}, {10, 512, 777, true, 32}, {10, 512, 999, false, 16},
                             {11, 1024, 1601, false, 16}, {11, 1024, 1500, true, 16}};
  for (int list_size : {16, 32}) {
    for (int n = 5; fits(n, list_size); ++n) {
      const int length = 1 << n;
      for (bool puncture : {false, true}) {
        int e = length / 2 + 1 + int(env.rng() % (length / 2 - 2));
        if (!puncture) e |= 1;
        cases.push_back({n, 1 + int(env.rng() % e), e, puncture, list_size});
      }
    }
  }
  for (const Case& c : cases) {
    if (!fits(c.n, c.list_size)) continue;
    const std::vector<uint8_t> frozen = rate_matched_mask(c.n, c.k, c.e, c.puncture, 2.0);
    for (double ebn0 : {-1.0, 1.5, 2.5}) {
      const int crc_len = c.k > 16 ? (c.puncture ? 11 : 16) : 0;
      const Descriptor d = code_desc(c.n, c.k, c.e, crc_len, c.puncture ? PCP_FLAG_PUNCTURE : 0, c.list_size);
      decode_frame(env, frozen, d, ebn0, name(c.puncture ? "list L32 punctured" : "list L32 shortened", d), false);
    }
    flush(env);
  }
}

// DR-37: N = 32, K = 1 with u0 free and no CRC. The IF leaf at [0, 1] ranks u0 = 1 first with metric 0
// against 3, and the trailing rate-0 leaf [16, 31] adds 13 to it and 7 to u0 = 0, so the list returns u0 = 0
// while L = 1 decides u0 = 1.
PCP_TEST(list_l32_trailing_rate0) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  std::vector<uint8_t> frozen(32, 1);
  frozen[0] = 0;
  std::vector<uint8_t> input(32, 31);
  input[0] = 3;
  input[16] = uint8_t(-10);
  std::vector<uint8_t> first(32, 0);
  first[0] = 1;
  for (int list_size : {1, 2, 8, 16, 32}) {
    for (uint16_t flags : {uint16_t(0), uint16_t(PCP_FLAG_OUT_CODEWORD)}) {
      const Descriptor d = code_desc(5, 1, 32, 0, flags, list_size);
      env.decode(frozen, d, input, false, name("list DR-37 trailing rate-0", d));
      const DecodeJob& job = env.last_decode;
      if (job.record.status != ST_OK) continue;
      const std::vector<uint8_t> expected = list_size == 1 ? first : std::vector<uint8_t>(32, 0);
      const std::vector<uint8_t> output =
          flags ? pack_bits(expected) : std::vector<uint8_t>{uint8_t(list_size == 1 ? 1 : 0)};
      check(job.output == output && job.record.flags == 0 && job.record.list_used == list_size,
            "DR-37 L=%d: the job model returns %02x, the hand-worked result is u0 = %d", list_size, job.output[0],
            list_size == 1 ? 1 : 0);
    }
    // the build without list decoding completes these jobs UNSUPPORTED, and its model decodes no list
    if (list_size > 1 && build().list_en) {
      const ListResult model = decode_list(front_end(as_llrs(input), 5, 32, false), compile_profile(frozen), 5,
                                           list_size);
      check(model.metrics == std::vector<uint32_t>({10, 13}), "DR-37 L=%d: model metrics %u and %u, expected 10 and 13",
            list_size, model.metrics.at(0), model.metrics.at(1));
    }
  }
  flush(env);

  // mirrored: the leaf ranks u0 = 0 first (0 against 3), the trailing leaf adds 13 to it and nothing to u0 = 1,
  // so the list returns u0 = 1 with 3 against 13 while L = 1 decides u0 = 0
  input[0] = uint8_t(-10);
  input[16] = uint8_t(-3);
  for (int list_size : {1, 2, 8, 32}) {
    const Descriptor d = code_desc(5, 1, 32, 0, 0, list_size);
    env.decode(frozen, d, input, false, name("list DR-37 mirrored", d));
    const std::vector<uint8_t>& output = env.last_decode.output;
    check(env.last_decode.record.status != ST_OK || output == std::vector<uint8_t>{uint8_t(list_size == 1 ? 0 : 1)},
          "DR-37 mirrored L=%d: the job model returns %02x", list_size, output.empty() ? 0xFFu : output[0]);
  }
  flush(env);
}

// every path metric tied at L = 16 and 32: a saturated input whose rate-1 half sees only zero alpha, and zero input
PCP_TEST(list_l32_tied_metrics) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int list_size : {16, 32}) {
    for (int n : {5, 6, max_n_log2(list_size)}) {
      if (!fits(n, list_size)) continue;
      const int length = 1 << n;

      // rate-0 first half, rate-1 second half
      std::vector<uint8_t> frozen(length, 0);
      std::fill(frozen.begin(), frozen.begin() + length / 2, 1);
      std::vector<uint8_t> input(length, 0x7F);
      for (int i = 0; i < length / 2; ++i) input[i] = env.rng() % 2 ? 0x80 : 0x81;
      const ListResult halves =
          decode_list(front_end(as_llrs(input), n, length, false), compile_profile(frozen), n, list_size);
      bool tied = halves.paths == list_size;
      for (uint32_t metric : halves.metrics) tied = tied && metric == std::min<uint32_t>(METRIC_MAX, 31u * length / 2);
      check(tied, "N=%d L=%d saturated halves: %d paths, not all at one metric", length, list_size, halves.paths);
      for (int crc_len : {0, 8}) {
        const Descriptor d = code_desc(n, length / 2, length, crc_len, crc_len ? 0 : PCP_FLAG_OUT_CODEWORD, list_size);
        env.decode(frozen, d, input, false, name("list L32 tied, saturated halves", d));
      }

      // zero input
      const std::vector<uint8_t> code = frozen_bhattacharyya(n, length / 2, 1.0);
      const std::vector<uint8_t> zero(length, 0);
      const ListResult zeros = decode_list(front_end(as_llrs(zero), n, length, false), compile_profile(code), n,
                                           list_size);
      tied = zeros.paths == list_size;
      for (uint32_t metric : zeros.metrics) tied = tied && metric == 0;
      check(tied, "N=%d L=%d zero input: %d paths, not all at metric 0", length, list_size, zeros.paths);
      env.decode(code, code_desc(n, length / 2, length, length / 2 > 24 ? 16 : 0, 0, list_size), zero, false,
                 "list L32 tied, zero input");
    }
  }

  flush(env);
}

// a CRC that passes on a wrong path at L = 32, at rank 0 and below a rank that fails
PCP_TEST(list_l32_wrong_path_passes_crc) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  Rng search(0x32C1C0DE);
  for (int list_size : {16, 32}) {
    for (int crc_len : {1, 2, 3}) {
      for (bool below_rank0 : {false, true})
        wrong_path_passes_crc(env, search, "list L32 wrong path passes the CRC", 6, list_size, crc_len, 0.5,
                              below_rank0);
    }
  }
  flush(env);
}

// adaptive jobs at Lmax 16 and 32: passes at L = 1, retries that pass and retries that fail
PCP_TEST(list_l32_adaptive) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xADA32);
  struct Case {
    int n;
    int k;
    double design_db;
    int list_size;
  };
  const Case cases[] = {
      {10, 512, 2.5, 32}, {10, 860, 4.0, 32}, {11, 1723, 4.25, 16}, {7, 64, 2.0, 32}, {8, 128, 2.0, 16}};
  for (const Case& c : cases) {
    if (!fits(c.n, c.list_size)) continue;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n, c.k, c.design_db);
    const Descriptor d = code_desc(c.n, c.k, 1 << c.n, 11, PCP_FLAG_ADAPTIVE, c.list_size);
    const double rate = double(c.k - 11) / (1 << c.n);
    unsigned found[3] = {0, 0, 0};
    for (int trial = 0; trial < 600 && (found[0] < 1 || found[1] < 2 || found[2] < 1); ++trial) {
      std::vector<uint8_t> payload(c.k - 11);
      for (auto& bit : payload) bit = search.next() & 1;
      const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, 11, d.crc_poly, d.crc_init), frozen);
      const double ebn0 = c.design_db - 2.0 + 0.5 * (trial % 5);
      const std::vector<uint8_t> input = as_bytes(awgn(codeword, ebn0, rate, search.next()));
      const DecodeJob model = decode_job(d, 0, pack_bits(frozen), input, {}, list_build());
      const int outcome = model.record.attempts == 1 ? 0 : (model.record.flags & PCP_CPL_FLAG_CRC_OK) ? 1 : 2;
      if (found[outcome] >= (outcome == 1 ? 2u : 1u)) continue;
      ++found[outcome];
      if (outcome > 0) {
        Descriptor fixed = d;
        fixed.flags = 0;
        const DecodeJob list = decode_job(fixed, 0, pack_bits(frozen), input, {}, list_build());
        check(model.record.list_used == c.list_size && model.output == list.output &&
                  model.record.flags == list.record.flags,
              "%s: the retry differs from a job at L = %d", name("adaptive", d).c_str(), c.list_size);
      }
      static const char* outcomes[] = {"passes at L = 1", "retry passes", "retry fails"};
      env.decode(frozen, d, input, false, name("list L32 adaptive", d) + ", " + outcomes[outcome]);
    }
    check(found[0] && found[1] && found[2], "%s: outcomes found %u %u %u", name("adaptive", d).c_str(), found[0],
          found[1], found[2]);
    flush(env);
  }
}

// Chase at L = 16 and 32: a pattern passes, every pattern fails, and after an adaptive retry at Lmax 32
PCP_TEST(list_l32_chase) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E032);
  struct Case {
    int n;
    int k;
    int list_size;
    bool adaptive;
    int t;
    int p;
    bool pass;
  };
  const Case cases[] = {{7, 72, 32, false, 4, 16, true},  {7, 72, 32, false, 3, 8, false},
                        {8, 136, 16, false, 4, 16, true}, {8, 136, 16, false, 2, 4, false},
                        {7, 72, 32, true, 4, 16, true},   {7, 72, 16, true, 5, 32, true}};
  for (const Case& c : cases) {
    if (!fits(c.n, c.list_size)) continue;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n, c.k, 2.0);
    const uint16_t flags = uint16_t(chase_flags(c.t, c.p) | (c.adaptive ? PCP_FLAG_ADAPTIVE : 0));
    const Descriptor d = code_desc(c.n, c.k, 1 << c.n, 8, flags, c.list_size);
    const double rate = double(c.k - 8) / (1 << c.n);
    bool found = false;
    for (int trial = 0; trial < 20000 && !found; ++trial) {
      std::vector<uint8_t> payload(c.k - 8);
      for (auto& bit : payload) bit = search.next() & 1;
      const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, 8, d.crc_poly, d.crc_init), frozen);
      const std::vector<uint8_t> input = as_bytes(awgn(codeword, 0.25 + 0.25 * (trial % 5), rate, search.next()));
      const DecodeJob model = decode_job(d, 0, pack_bits(frozen), input, {}, list_build());
      if (!(model.record.chase & PCP_CPL_CHASE_RAN)) continue;
      const bool passed = model.record.chase & PCP_CPL_CHASE_PASSED;
      if (passed != c.pass || (passed && model.codeword != codeword)) continue;
      found = true;
      const unsigned regular = c.adaptive ? 2 : 1;
      const unsigned patterns = passed ? unsigned(model.passing_pattern + 1) : unsigned(c.p);
      check(model.record.list_used == c.list_size && model.record.attempts == regular + patterns &&
                model.attempt_bounds.size() == regular + patterns &&
                model.attempt_bounds.back() == bound_list(compile_profile(frozen), c.n, build().lanes, c.list_size),
            "%s: the job model runs %u attempts at L = %u", name("chase", d).c_str(), model.record.attempts,
            model.record.list_used);
      env.decode(frozen, d, input, false,
                 name("list L32 Chase", d) + (passed ? ", pattern " + std::to_string(model.passing_pattern) + " passes"
                                                     : ", every pattern fails"));
    }
    check(found, "%s: no frame found", name("list L32 Chase", d).c_str());
    flush(env);
  }
}

// an abort at every cycle of an L = 32 job whose SPC root runs 31 candidate steps and the row copy, each with a
// job behind it that must decode exactly (DR-35), then at coarser offsets until the job completes
PCP_TEST(list_l32_abort_sweep) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  const int n = std::min(7, max_n_log2(32));
  const int length = 1 << n;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, length - 1, 2.0);
  const Descriptor d = code_desc(n, length - 1, length, 16, 0, 32);
  const std::vector<uint8_t> records = compile_profile(frozen);
  check(records == std::vector<uint8_t>({REC_SPC}), "N=%d K=%d: the root is not an SPC leaf", length, length - 1);
  const int next_n = std::min(7, n);
  const std::vector<uint8_t> next_frozen = frozen_bhattacharyya(next_n, 1 << (next_n - 1), 2.0);
  const Descriptor next = code_desc(next_n, 1 << (next_n - 1), 1 << next_n, 8, 0, 32);
  const uint64_t bound = bound_list(records, n, build().lanes, 32);
  check(bound == uint64_t(std::max(1, length / (2 * build().lanes))) + RES_LAT + 31 * cand_cycles(32) + copy_cycles(32),
        "SPC root bound %llu", (unsigned long long)bound);

  if (!build().list_en) {
    decode_frame(env, frozen, d, 2.0, name("list L32 job", d));
    env.finish(kLimit);
    return;
  }

  uint64_t beats = 0;
  env.tb.on_before_edge([&] {
    Top* top = env.top();
    if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rid_i == kLlrReadId) ++beats;
  });
  const uint64_t span = bound + 48;
  unsigned aborted = 0;
  unsigned completed = 0;
  for (uint64_t offset = 0; offset <= span || (completed == 0 && offset <= span + 64 * 40);
       offset += offset < span ? 1 : 64) {
    const std::string what = name("list L32 job aborted", d) + " at +" + std::to_string(offset);
    const uint64_t from = beats;
    decode_frame(env, frozen, d, offset % 2 ? 1.0 : 3.0, what, false, true);
    const uint16_t index = env.dec_expect.back().index;
    const uint32_t tag = env.dec_expect.back().record.tag;
    const unsigned need = unsigned((env.last_in_addr + d.e + 15) / 16 - env.last_in_addr / 16);
    decode_frame(env, next_frozen, next, offset % 3 ? 2.0 : -1.0, what + ", job behind it", false);
    env.doorbell(true);
    env.tb.wait_until([&] { return beats >= from + need; }, 200000, "the LLR load of the L = 32 job");
    env.tb.step(unsigned(offset));
    env.axil.random_delays = false;
    env.wr(PCP_DEC_ABORT, index);
    env.axil.random_delays = true;
    env.finish(kLimit);
    const Completion* record = env.record_of(tag);
    if (!check(record != nullptr, "%s: no record", what.c_str())) continue;
    if (record->status == ST_ABORTED) {
      ++aborted;
      check(record->attempts <= 1 && record->list_used == 32 * record->attempts,
            "%s: ABORTED with LIST_USED %u ATTEMPTS %u", what.c_str(), record->list_used, record->attempts);
    } else {
      ++completed;
    }

    // the list phase alone lasts bound - 1 cycles after the node step that follows the load
    if (offset + 24 < bound)
      check(record->status == ST_ABORTED, "%s: %s, expected ABORTED inside the list phase of %llu cycles",
            what.c_str(), status_name(record->status).c_str(), (unsigned long long)bound - 1);
  }
  note("list L32 abort sweep: %u aborted, %u completed, bound %llu", aborted, completed, (unsigned long long)bound);
  check(aborted > 0 && completed > 0, "the sweep left %u jobs ABORTED and %u completed", aborted, completed);
}

// an L = 32 job followed by an L = 1 job of the longest N with every LLR saturated, and the reverse, queued
// behind one doorbell so that each starts as soon as the interlocks let it
PCP_TEST(list_l32_back_to_back) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  const int list_n = max_n_log2(32);
  const int long_n = build().n_max_log2;
  const std::vector<uint8_t> list_frozen = frozen_bhattacharyya(list_n, (1 << list_n) / 2, 2.5);
  const std::vector<uint8_t> long_frozen = frozen_bhattacharyya(long_n, (1 << long_n) * 9 / 10, 4.5);
  const Descriptor list_desc = code_desc(list_n, (1 << list_n) / 2, 1 << list_n, 11, 0, 32);
  const Descriptor long_desc = code_desc(long_n, (1 << long_n) * 9 / 10, 1 << long_n, 24, 0, 1);
  const char order[] = "LSSLLSLSSL";
  for (int round = 0; round < 2; ++round) {
    for (const char* job = order; *job; ++job) {
      if (*job == 'L') {
        decode_frame(env, list_frozen, list_desc, 1.5 + 0.5 * double(env.rng() % 3),
                     name("list L32 back to back", list_desc), false);
      } else {
        const std::vector<uint8_t> payload = random_bits(long_desc.k - long_desc.crc_len, env.rng);
        const std::vector<uint8_t> codeword = encode_codeword(
            attach_crc(payload, long_desc.crc_len, long_desc.crc_poly, long_desc.crc_init), long_frozen);
        env.decode(long_frozen, long_desc, saturated(codeword, env.rng), false,
                   name("L = 1 saturated back to back", long_desc));
        check(env.last_decode.output == pack_bits(payload),
              "saturated frame: the job model does not return the payload");
      }
    }
    flush(env);
  }
}

// list sizes and lengths outside the rule, mixed with jobs that run; the failing ones touch none of their buffers
PCP_TEST(list_l32_validation) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  struct Case {
    int n;
    int list_size;
    bool adaptive;
    int crc_len;
  };
  const Case cases[] = {{12, 16, false, 11}, {11, 32, false, 11}, {10, 3, false, 11}, {10, 64, false, 11},
                        {10, 0, false, 11},  {10, 32, true, 0},   {10, 16, true, 0},  {8, 33, false, 8},
                        {10, 32, true, 11},  {10, 16, false, 11}, {6, 32, false, 0},  {9, 48, false, 8}};
  struct Untouched {
    uint64_t addr;
    size_t length;
    std::string what;
  };
  std::vector<Untouched> buffers;
  for (const Case& c : cases) {
    if (c.n > build().n_max_log2) continue;
    const int length = 1 << c.n;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n, length / 2, 2.0);
    const Descriptor d = code_desc(c.n, length / 2, length, c.crc_len, c.adaptive ? PCP_FLAG_ADAPTIVE : 0, c.list_size);
    const std::string what = name("list L32 validation", d) + " LIST_SIZE " + std::to_string(c.list_size);
    decode_frame(env, frozen, d, 2.0, what, false);
    const uint8_t status = env.last_decode.record.status;
    const bool accepted = c.list_size == 1 || ((c.list_size & (c.list_size - 1)) == 0 && c.list_size <= 32);
    const bool fits_rule = c.list_size > 1 && length <= 4096 && c.list_size * length <= (1 << build().n_max_log2);
    const bool valid = accepted && c.list_size != 0 && fits_rule && (!c.adaptive || c.crc_len > 0);
    const uint8_t expected = !valid ? ST_INVALID : build().list_en ? ST_OK : ST_UNSUPPORTED;
    check(status == expected, "%s: the job model gives %s, the rule %s", what.c_str(), status_name(status).c_str(),
          status_name(expected).c_str());
    if (status != ST_OK) {
      buffers.push_back({env.last_mask_addr, frozen.size() / 8, what + " mask"});
      buffers.push_back({env.last_in_addr, size_t(d.e), what + " input"});
      buffers.push_back({env.last_out_addr, 16, what + " output"});
    }
  }
  flush(env);
  for (const AxiAccess& access : env.mem.log()) {
    for (const Untouched& buffer : buffers) {
      const uint64_t start = access.addr & ~uint64_t(15);
      const uint64_t end = start + 16ull * access.beats;
      if (start < buffer.addr + buffer.length && end > buffer.addr)
        fail("%s: %s at %llx", buffer.what.c_str(), access.write ? "written" : "read", (unsigned long long)access.addr);
    }
  }
  check(!buffers.empty(), "no job failed validation");
}
