#include "list_env.h"

using namespace pcp;

namespace {

// node kinds of a schedule with the place of each node in the tree
struct Node {
  uint8_t code;
  int start;
  int length;
  bool right;
};

size_t walk(const std::vector<uint8_t>& records, size_t at, int start, int length, bool right, std::vector<Node>& nodes) {
  const uint8_t code = records.at(at);
  nodes.push_back({code, start, length, right});
  if (code != REC_INTERNAL) return at + 1;
  at = walk(records, at + 1, start, length / 2, false, nodes);
  return walk(records, at, start + length / 2, length / 2, true, nodes);
}

std::vector<Node> schedule(const std::vector<uint8_t>& frozen) {
  std::vector<Node> nodes;
  const std::vector<uint8_t> records = compile_profile(frozen);
  const size_t end = walk(records, 0, 0, int(frozen.size()), false, nodes);
  check(end == records.size(), "schedule of %zu records ends after %zu", records.size(), end);
  return nodes;
}

// every LLR beat of one input buffer has returned, while reads of a later job may still be outstanding
bool input_loaded(DataEnv& env, size_t since, uint64_t address, size_t length) {
  const uint64_t first = address & ~uint64_t(15);
  const unsigned need = unsigned((address + length + 15) / 16 - address / 16);
  unsigned beats = 0;
  unsigned bursts = 0;
  unsigned others = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    if (a.write || a.id != 2) continue;
    if (a.addr >= first && a.addr < address + length) {
      beats += a.beats;
      ++bursts;
    } else {
      ++others;
    }
  }
  return bursts > 0 && beats >= need && env.mem.rd_outstanding(2) <= others;
}

}  // namespace

PCP_TEST(list_codes) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int code = 0; code < 3; ++code) {
    const TestCode& c = kTestCodes[code];
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n_log2, c.k, c.design_db);
    for (int list_size : {2, 4, 8}) {
      if (!fits(c.n_log2, list_size)) continue;
      for (int crc_len : {8, 16, 24}) {
        for (double ebn0 : {c.frame_db, -1.0}) {
          const Descriptor d = code_desc(c.n_log2, c.k, 1 << c.n_log2, crc_len, 0, list_size);
          decode_frame(env, frozen, d, ebn0, name(ebn0 < 0 ? "list code, noiseless" : "list code", d), false);
          if (++jobs % 6 == 0) flush(env);
        }
      }
    }
  }
  flush(env);
}

PCP_TEST(list_every_n) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n = 5; n <= max_n_log2(8); ++n) {
    const int length = 1 << n;
    std::vector<int> ks = {1 + int(env.rng() % (length / 4)), length / 4 + int(env.rng() % (length / 2)),
                           length - 1 - int(env.rng() % (length / 8))};
    for (size_t i = 0; i < ks.size(); ++i) {
      const int k = ks[i];
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 5));
      const int crc_len = k > 32 ? int(8 + env.rng() % 17) : k > 4 ? int(env.rng() % 4) : 0;
      const Descriptor d = code_desc(n, k, length, crc_len, 0, 8);
      const double ebn0 = i == 1 ? -1.0 : 1.0 + double(env.rng() % 4);
      decode_frame(env, frozen, d, ebn0, name("list every N", d), false);
      if (++jobs % 6 == 0) flush(env);
    }
  }
  flush(env);
}

// REP, SPC and rate-1 roots at L = 8, at N = 32 and at the longest list code of the build
PCP_TEST(list_leaf_roots) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int n : {5, max_n_log2(8)}) {
    const int length = 1 << n;
    for (int k : {1, length - 1, length}) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
      const uint8_t root = compile_profile(frozen).at(0);
      const uint8_t expected_root = k == 1 ? REC_REP : k == length ? REC_RATE1 : REC_SPC;
      check(root == expected_root, "N=%d K=%d: root record %u, expected %u", length, k, root, expected_root);
      for (int crc_len : {0, k > 8 ? (n == 5 ? 8 : 24) : 0}) {
        for (double ebn0 : {-1.0, 0.0, 3.0}) {
          const Descriptor d = code_desc(n, k, length, crc_len, 0, 8);
          decode_frame(env, frozen, d, ebn0, name("list leaf root", d), false);
        }
        if (k == 1) break;
      }
      flush(env);
    }
  }
}

PCP_TEST(list_rate_matching) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int n = 5; n <= max_n_log2(4); ++n) {
    const int length = 1 << n;
    for (bool puncture : {false, true}) {
      int e = length / 2 + 1 + int(env.rng() % (length / 2 - 2));
      if (!puncture) e |= 1;
      const int k = 1 + int(env.rng() % e);
      const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, puncture, 2.0);
      for (double ebn0 : {-1.0, 2.5}) {
        const Descriptor d = code_desc(n, k, e, k > 16 ? (puncture ? 6 : 16) : 0, puncture ? PCP_FLAG_PUNCTURE : 0, 4);
        decode_frame(env, frozen, d, ebn0, name(puncture ? "list punctured" : "list shortened", d), false);
      }
    }
    flush(env);
  }
}

// every candidate key ties on its metric, so only the candidate index orders the list
PCP_TEST(list_tied_metrics) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  const int top = max_n_log2(8);

  // all-zero input, every penalty zero
  for (int n : {5, 8, top}) {
    const int length = 1 << n;
    for (int k : {length / 2, length - 1, length}) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 1.0);
      const Descriptor d = code_desc(n, k, length, k > 24 ? 16 : 0, 0, 8);
      const std::vector<uint8_t> input(length, 0);
      const ListResult model = decode_list(front_end(as_llrs(input), n, length, false), compile_profile(frozen), n, 8);
      bool tied = model.paths == 8;
      for (uint32_t metric : model.metrics) tied = tied && metric == 0;
      check(tied, "N=%d K=%d all-zero input: %d paths, not all at metric 0", length, k, model.paths);
      env.decode(frozen, d, input, false, name("list tied, zero input", d));
    }
  }

  // negative saturated input on a code with its information bits first, whose rate-0 right half takes every path
  // to the metric ceiling
  if ((1 << top) * 127 > int(METRIC_MAX)) {
    const int length = 1 << top;
    for (int k : {8, 32}) {
      std::vector<uint8_t> frozen(length, 1);
      for (int i = 0; i < k; ++i) frozen[i] = 0;
      std::vector<uint8_t> input(length);
      for (auto& byte : input) byte = env.rng() % 2 ? 0x80 : 0x81;
      const ListResult model = decode_list(front_end(as_llrs(input), top, length, false), compile_profile(frozen), top, 8);
      bool tied = model.paths == 8;
      for (uint32_t metric : model.metrics) tied = tied && metric == METRIC_MAX;
      check(tied, "N=%d K=%d saturated input: %d paths, not all at the metric ceiling", length, k, model.paths);
      for (int crc_len : {0, 4}) {
        const Descriptor d = code_desc(top, k, length, crc_len, 0, 8);
        env.decode(frozen, d, input, false, name("list tied at the metric ceiling", d));
      }
    }
  }
  flush(env);
}

// a wrong path passes the CRC ahead of the path sent, which survives below it. The wrong path is rank 0 in one
// frame and follows a rank that fails the CRC in the other.
PCP_TEST(list_wrong_path_passes_crc) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  Rng search(0x5C1C0DE);
  for (int list_size : {4, 8}) {
    for (int crc_len : {1, 2, 3}) {
      for (bool below_rank0 : {false, true})
        wrong_path_passes_crc(env, search, "wrong path passes the CRC", list_size == 8 ? 5 : 6, list_size, crc_len,
                              1.0, below_rank0);
    }
  }
  flush(env);
}

// REP, rate-1 and SPC leaves as right children, behind left subtrees that have already forked
PCP_TEST(list_right_child_forks) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  struct Leaf {
    uint8_t code;
    const char* kind;
  };
  const Leaf leaves[] = {{REC_REP, "REP"}, {REC_RATE1, "rate-1"}, {REC_SPC, "SPC"}};
  for (int list_size : {2, 4, 8}) {
    const int n = std::min(8, max_n_log2(list_size));
    const int length = 1 << n;
    for (const Leaf& leaf : leaves) {
      for (int leaf_log2 : {1, 2, 3, 5, n - 1}) {
        if (leaf.code == REC_SPC && leaf_log2 < 2) continue;
        const int size = 1 << leaf_log2;

        // the leaf ends the code, and its sibling forks and keeps the parent internal
        std::vector<uint8_t> frozen = frozen_bhattacharyya(n, length / 2, 2.0);
        const int start = length - size;
        const int sibling = start - size;
        for (int i = sibling; i < start; ++i) frozen[i] = size == 2 ? i == start - 1 : i < sibling + 2;
        for (int i = start; i < length; ++i) frozen[i] = 0;
        if (leaf.code == REC_REP) {
          for (int i = start; i < length - 1; ++i) frozen[i] = 1;
        }
        if (leaf.code == REC_SPC) frozen[start] = 1;

        const std::vector<Node> nodes = schedule(frozen);
        bool right_leaf = false;
        bool fork_before = false;
        for (const Node& node : nodes) {
          if (node.code == leaf.code && node.right && node.length == size && node.start == start) right_leaf = true;
          if (!right_leaf && node.code != REC_RATE0 && node.code != REC_INTERNAL) fork_before = true;
        }
        check(right_leaf && fork_before, "N=%d: no %s leaf of %d as a right child after a fork", length, leaf.kind,
                size);
        const int k = mask_weight(frozen);
        for (double ebn0 : {-1.0, 1.5, 3.0}) {
          const Descriptor d = code_desc(n, k, length, k > 16 ? 8 : 0, 0, list_size);
          decode_frame(env, frozen, d, ebn0, name((std::string("list ") + leaf.kind + " right child").c_str(), d),
                       false);
        }
      }
      flush(env);
    }
  }
}

// queued jobs that switch L, N, CRC polynomial and profile, every input byte saturated
PCP_TEST(list_back_to_back) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  const int sizes[] = {8, 1, 4, 2, 8, 8, 2, 1, 4, 8, 2, 4, 1, 8, 4, 2, 8, 1, 4, 8};
  const int crc_lengths[] = {0, 8, 11, 16, 24, 3};
  for (size_t job = 0; job < std::size(sizes); ++job) {
    const int list_size = sizes[job];
    const int n = 5 + int(env.rng() % (max_n_log2(list_size) - 4));
    const int length = 1 << n;
    const int k = 1 + int(env.rng() % length);
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 6));
    const int crc_len = std::min(crc_lengths[job % 6], k - 1);
    Descriptor d = code_desc(n, k, length, crc_len, 0, list_size);
    if (crc_len) d.crc_poly = (uint32_t(env.rng()) | 1u) & ((1u << crc_len) - 1);
    d.crc_init = uint32_t(env.rng());
    const std::vector<uint8_t> payload = random_bits(k - crc_len, env.rng);
    const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, crc_len, d.crc_poly, d.crc_init), frozen);
    std::vector<uint8_t> input(length);
    for (int i = 0; i < length; ++i) {
      const bool flip = env.rng() % 64 == 0;
      const bool negative = (codeword[i] != 0) != flip;
      input[i] = uint8_t(negative ? (env.rng() % 2 ? -128 : -127) : 127);
    }
    env.decode(frozen, d, input, false, name("list back to back, saturated", d));
  }
  flush(env);
}

// an abort swept over the decode of a list job, each followed by a job that must complete exactly
PCP_TEST(list_abort_sweep) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  const int n = std::min(7, max_n_log2(8));
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, 1 << (n - 1), 2.0);
  const Descriptor d = code_desc(n, 1 << (n - 1), 1 << n, 8, 0, 8);
  const std::vector<uint8_t> next_frozen = frozen_bhattacharyya(6, 40, 2.0);
  const Descriptor next = code_desc(6, 40, 64, 6, 0, 4);
  const uint64_t bound = bound_list(compile_profile(frozen), n, build().lanes, 8);

  // a build without list decoding reads no LLRs, so there is no decode to sweep
  if (!build().list_en) {
    decode_frame(env, frozen, d, 2.0, name("list job", d));
    env.finish(kLimit);
    return;
  }

  const uint64_t span = bound + bound / 4 + 40;
  const uint64_t step = std::max<uint64_t>(1, span / 120);
  unsigned aborted = 0;
  unsigned early = 0;
  for (uint64_t offset = 0; offset <= span; offset += step) {
    const size_t since = env.mem.log().size();
    const std::string what = name("list job aborted", d) + " at +" + std::to_string(offset);
    decode_frame(env, frozen, d, 2.0, what, false, true);
    const uint16_t index = env.dec_expect.back().index;
    const uint32_t tag = env.dec_expect.back().record.tag;
    const uint64_t input = env.last_in_addr;
    decode_frame(env, next_frozen, next, 3.0, what + ", job behind it", false);
    env.doorbell(true);
    env.tb.wait_until([&] { return input_loaded(env, since, input, d.e); }, 200000, "the LLR load of the list job");
    env.tb.step(unsigned(offset));
    env.wr(PCP_DEC_ABORT, index);
    env.finish(kLimit);
    const Completion* record = env.record_of(tag);
    if (!record) continue;
    if (record->status == ST_ABORTED) {
      ++aborted;
      check(record->attempts <= 1 && record->list_used == 8 * record->attempts,
            "%s: ABORTED with LIST_USED %u ATTEMPTS %u", what.c_str(), record->list_used, record->attempts);
    }

    // the decode of the job runs for at least half its bound after its last LLR beat
    if (offset < bound / 2) {
      ++early;
      check(record->status == ST_ABORTED, "%s: %s, expected ABORTED within half the bound of %llu cycles",
            what.c_str(), status_name(record->status).c_str(), (unsigned long long)bound);
    }
  }
  note("list abort sweep: %u aborted, %u written early, bound %llu, step %llu", aborted, early,
       (unsigned long long)bound, (unsigned long long)step);
  check(early > 0, "the sweep wrote no abort within the decode");
}

// the codeword written at L > 1 re-encodes to itself from its information bits
PCP_TEST(list_out_codeword) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  for (int list_size : {2, 4, 8}) {
    for (int n : {5, 8, 10, 11, 12}) {
      if (!fits(n, list_size)) continue;
      const int length = 1 << n;
      const int k = length / 2 + int(env.rng() % (length / 3));
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 3.0);
      for (double ebn0 : {-1.0, 2.0}) {
        const Descriptor d = code_desc(n, k, length, 11, PCP_FLAG_OUT_CODEWORD, list_size);
        const std::string what = name(ebn0 < 0 ? "list codeword, noiseless" : "list codeword, AWGN", d);
        const Frame f = decode_frame(env, frozen, d, ebn0, what);
        const auto pieces = env.last_out_pieces;
        const uint32_t tag = env.dec_expect.back().record.tag;
        env.finish(kLimit);
        const Completion* record = env.record_of(tag);
        if (!record || record->status != ST_OK) continue;
        const std::vector<uint8_t> seen = unpack_bits(env.output_of(pieces), length);
        std::vector<uint8_t> info;
        for (int position : info_positions(frozen)) info.push_back(seen[position]);
        check(encode_codeword(info, frozen) == seen, "%s: re-encoding the information bits of the codeword changes it",
              what.c_str());
        if (ebn0 < 0) check(seen == f.codeword, "%s: codeword differs from the one sent", what.c_str());
      }
    }
  }
}
