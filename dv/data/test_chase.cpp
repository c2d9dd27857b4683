#include "data_env.h"

using namespace pcp;

namespace {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr unsigned kLlrReadId = 2;
constexpr unsigned kCombReadId = 3;
constexpr uint8_t kGuard = 0xA5;

enum class Outcome { regular_pass, pattern_pass, wrong_pass, all_fail };

const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::regular_pass:
      return "passes a regular attempt";
    case Outcome::pattern_pass:
      return "a pattern passes with the sent codeword";
    case Outcome::wrong_pass:
      return "a pattern passes with a wrong codeword";
    default:
      return "every pattern fails";
  }
}

// the model with every feature, so that frames can be chosen on every build
Build full_build() {
  Build b = build();
  b.list_en = true;
  b.combine_en = true;
  return b;
}

Descriptor chase_desc(int n, int k, int e, int crc_len, int list_size, int t, int p, uint16_t flags = 0) {
  return code_desc(n, k, e, crc_len, uint16_t(flags | chase_flags(t, p)), list_size);
}

struct Trial {
  std::vector<uint8_t> input;
  std::vector<uint8_t> stored;
  std::vector<uint8_t> codeword;
  DecodeJob model;
};

Outcome outcome_of(const DecodeJob& model, const std::vector<uint8_t>& codeword) {
  if (!(model.record.chase & PCP_CPL_CHASE_RAN)) return Outcome::regular_pass;
  if (model.record.chase & PCP_CPL_CHASE_PASSED)
    return model.codeword == codeword ? Outcome::pattern_pass : Outcome::wrong_pass;
  return Outcome::all_fail;
}

// the T lowest keys (|l|, i) among the transmitted positions, written apart from the model
std::vector<int> own_rank(const std::vector<int8_t>& channel, const Descriptor& d, int t) {
  const int length = 1 << d.n_log2;
  const int first = (d.flags & PCP_FLAG_PUNCTURE) ? length - d.e : 0;
  std::vector<std::pair<int, int>> keys;
  for (int i = first; i < first + d.e; ++i) keys.push_back({std::abs(int(channel[size_t(i)])), i});
  std::sort(keys.begin(), keys.end());
  std::vector<int> ranked;
  for (int b = 0; b < t; ++b) ranked.push_back(keys[size_t(b)].second);
  return ranked;
}

std::vector<int8_t> own_pattern(const std::vector<int8_t>& channel, const std::vector<int>& ranked, int j) {
  std::vector<int8_t> llrs = channel;
  for (size_t b = 0; b < ranked.size(); ++b) {
    const bool negative = channel[size_t(ranked[b])] < 0;
    llrs[size_t(ranked[b])] = int8_t((negative != bool((j >> b) & 1)) ? -31 : 31);
  }
  return llrs;
}

std::vector<int8_t> channel_of(const Descriptor& d, const std::vector<uint8_t>& input,
                               const std::vector<uint8_t>& stored) {
  std::vector<int8_t> channel = front_end(as_llrs(input), d.n_log2, d.e, d.flags & PCP_FLAG_PUNCTURE);
  if (d.flags & PCP_FLAG_COMBINE) channel = combine(channel, as_llrs(stored));
  return channel;
}

// the attempt sequence of the decoder specification, rebuilt from the decoders, the CRC and the
// ranking above, against the job model
void check_model(const std::vector<uint8_t>& frozen, const Descriptor& d, const Trial& trial, const std::string& what) {
  const int n = d.n_log2;
  const std::vector<uint8_t> records = compile_profile(frozen);
  const std::vector<int8_t> channel = channel_of(d, trial.input, trial.stored);
  const std::vector<int> positions = info_positions(frozen);
  const int payload_len = d.k - d.crc_len;
  auto passes = [&](const std::vector<uint8_t>& codeword) {
    std::vector<uint8_t> payload;
    for (int j = 0; j < payload_len; ++j) payload.push_back(codeword[size_t(positions[size_t(j)])]);
    uint32_t attached = 0;
    for (int j = payload_len; j < d.k; ++j) attached = attached << 1 | codeword[size_t(positions[size_t(j)])];
    return crc(payload, d.crc_len, d.crc_poly, d.crc_init) == attached;
  };

  std::vector<uint64_t> bounds;
  auto attempt = [&](const std::vector<int8_t>& llrs, int list_size, bool& passed) {
    std::vector<uint8_t> chosen;
    passed = false;
    if (list_size == 1) {
      chosen = decode_l1(llrs, records, n);
      passed = passes(chosen);
      bounds.push_back(bound_l1(records, n, build().lanes));
      return chosen;
    }
    const ListResult list = decode_list(llrs, records, n, list_size);
    chosen = list.codewords[0];
    for (size_t rank = 0; rank < list.codewords.size() && !passed; ++rank) {
      if (passes(list.codewords[rank])) {
        chosen = list.codewords[rank];
        passed = true;
      }
    }
    bounds.push_back(bound_list(records, n, build().lanes, list_size));
    return chosen;
  };

  const bool adaptive = d.flags & PCP_FLAG_ADAPTIVE;
  bool passed = false;
  int list_used = adaptive ? 1 : d.list_size;
  std::vector<uint8_t> result = attempt(channel, list_used, passed);
  if (adaptive && !passed) {
    list_used = d.list_size;
    result = attempt(channel, list_used, passed);
  }
  uint8_t chase = 0;
  int passing = -1;
  const int t = chase_t(d);
  if (t > 0 && !passed) {
    const std::vector<int> ranked = own_rank(channel, d, t);
    const std::vector<int> model_ranked = chase_rank(channel, n, d.e, d.flags & PCP_FLAG_PUNCTURE, t);
    check(model_ranked == ranked, "%s: chase_rank differs from the ranking of the specification", what.c_str());
    chase = PCP_CPL_CHASE_RAN;
    for (int j = 0; j < chase_p(d) && passing < 0; ++j) {
      const std::vector<int8_t> llrs = own_pattern(channel, ranked, j);
      check(chase_apply(channel, ranked, j) == llrs, "%s: chase_apply differs for pattern %d", what.c_str(), j);
      bool pattern_passed = false;
      const std::vector<uint8_t> codeword = attempt(llrs, list_used, pattern_passed);
      if (pattern_passed) {
        passing = j;
        passed = true;
        result = codeword;
        chase = uint8_t(PCP_CPL_CHASE_RAN | PCP_CPL_CHASE_PASSED | j);
      }
    }
  }

  const DecodeJob& job = trial.model;
  uint64_t sum = 0;
  for (uint64_t bound : bounds) sum += bound;
  check(job.record.attempts == bounds.size() && job.record.list_used == list_used &&
            (job.record.flags & PCP_CPL_FLAG_CRC_OK) == (passed ? PCP_CPL_FLAG_CRC_OK : 0) &&
            job.record.chase == chase && job.codeword == result && job.passing_pattern == passing &&
            job.attempt_bounds == bounds && job.bound == sum,
        "%s: the job model gives ATTEMPTS %u CHASE %02x pattern %d bound %llu, the rebuilt flow %zu, %02x, %d, %llu",
        what.c_str(), job.record.attempts, job.record.chase, job.passing_pattern, (unsigned long long)job.bound,
        bounds.size(), chase, passing, (unsigned long long)sum);
}

// a transmission over AWGN at one of the given points, or the bytes a shaper makes of the codeword
using Shaper = std::function<std::vector<int8_t>(const std::vector<uint8_t>&, Rng&)>;

struct Search {
  const std::vector<uint8_t>* frozen;
  Descriptor desc;
  std::vector<double> points;
  Shaper shaper;
  bool with_stored = false;
  std::function<bool(const Trial&)> also;
  int trials = 3000;
};

Trial find_frame(const Search& s, Outcome want, Rng& search) {
  const Descriptor& d = s.desc;
  const std::vector<uint8_t>& frozen = *s.frozen;
  const int length = 1 << d.n_log2;
  const double rate = double(d.k - d.crc_len) / d.e;
  for (int trial = 0; trial < s.trials; ++trial) {
    Trial found;
    std::vector<uint8_t> payload(size_t(d.k - d.crc_len));
    for (auto& bit : payload) bit = search.next() & 1;
    found.codeword = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
    const double ebn0 = s.points.empty() ? 0 : s.points[size_t(trial) % s.points.size()];
    const std::vector<int8_t> llrs = s.shaper ? s.shaper(found.codeword, search)
                                              : awgn(found.codeword, ebn0, rate, search.next());
    found.input = transmitted(llrs, d.e, d.flags & PCP_FLAG_PUNCTURE);
    if (s.with_stored) {
      const std::vector<int8_t> earlier = awgn(found.codeword, ebn0 - 1.0, rate, search.next());
      found.stored.assign(earlier.begin(), earlier.end());
      found.stored.resize(size_t(length));
    }
    found.model = decode_job(d, 0, pack_bits(frozen), found.input, found.stored, full_build());
    if (found.model.record.status != ST_OK)
      fatal("%s: the model gives %s", name("search", d).c_str(), status_name(found.model.record.status).c_str());
    if (outcome_of(found.model, found.codeword) == want && (!s.also || s.also(found))) return found;
  }
  fatal("%s: no frame where %s in %d trials", name("search", d).c_str(), outcome_name(want), s.trials);
}

// a decode job with an optional combining buffer; the model gives the record, the output and the sums
struct Queued {
  uint16_t index = 0;
  uint32_t tag = 0;
  uint64_t in_addr = 0;
  DecodeJob model;
  Pieces out;
  Pieces comb;
  std::vector<uint8_t> comb_before;
  std::vector<uint8_t> comb_after;
};

Queued queue_job(DataEnv& env, const std::vector<uint8_t>& frozen, Descriptor d, const Trial& trial,
                 const std::string& what, bool ring_doorbell = true, bool either_ok_or_aborted = false,
                 bool comb_sg = false) {
  env.make_room(true);
  Queued q;
  d.tag = q.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  const std::vector<uint8_t> mask = pack_bits(frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = q.in_addr = env.place(trial.input, trial.input.size(), d.flags & PCP_FLAG_IN_SG, 3);
  const bool combining = d.flags & PCP_FLAG_COMBINE;
  if (combining) {
    if (comb_sg) d.flags |= PCP_FLAG_COMB_SG;
    d.comb_addr = env.place(trial.stored, trial.stored.size(), comb_sg, 4, &q.comb);
    q.comb_before = trial.stored;
  } else {
    d.comb_addr = env.rng();
  }
  q.model = decode_job(d, 0, mask, trial.input, trial.stored, build());
  if (!q.model.modelled) fatal("%s: the model does not cover this job", what.c_str());
  q.comb_after = combining && q.model.record.status == ST_OK ? as_bytes(q.model.comb_after) : q.comb_before;

  Expect e;
  e.record = q.model.record;
  if (combining && q.model.record.status == ST_OK) e.record.flags |= PCP_CPL_FLAG_COMB_WRITTEN;
  e.output = q.model.output;
  e.bound = q.model.bound;
  e.status_either_ok_or_aborted = either_ok_or_aborted;
  e.check_output = q.model.record.status == ST_OK;
  const size_t out_len = e.check_output ? e.output.size() : 16;
  d.out_addr = env.place({}, out_len, d.flags & PCP_FLAG_OUT_SG, 3, &e.out);
  q.out = e.out;

  env.n_of_tag[d.tag] = 1u << d.n_log2;
  env.crc_of_tag[d.tag] = d.crc_len;
  env.list_of_tag[d.tag] = d.list_size;
  JobInfo& info = env.info[d.tag];
  info.decode = true;
  info.bound = q.model.bound;
  info.info_bits = d.k - d.crc_len;
  info.what = what;
  info.start_cycle = env.tb.cycle();
  env.last_queued_n = d.n_log2;
  q.index = env.put(true, d, e);
  if (ring_doorbell) env.doorbell(true);
  return q;
}

bool untouched(DataEnv& env, const Pieces& pieces) {
  for (auto& piece : pieces)
    for (size_t i = 0; i < piece.second; ++i)
      if (env.mem.rd8(piece.first + i) != kGuard) return false;
  return true;
}

// the combining buffer holds what it must, and the bytes beside it are unwritten
void check_comb(DataEnv& env, const Queued& q, const std::vector<uint8_t>& expected, const std::string& what) {
  size_t at = 0;
  for (auto& piece : q.comb) {
    const std::vector<uint8_t> seen = env.mem.bytes(piece.first, piece.second);
    for (size_t i = 0; i < seen.size(); ++i, ++at) {
      if (seen[i] != expected[at]) {
        fail("%s: combining buffer byte %zu is %d, expected %d", what.c_str(), at, int(int8_t(seen[i])),
             int(int8_t(expected[at])));
        return;
      }
    }
    for (unsigned i = 0; i < 16; ++i)
      check(env.mem.rd8(piece.first - 16 + i) == kGuard && env.mem.rd8(piece.first + piece.second + i) == kGuard,
            "%s: bytes next to the combining buffer were written", what.c_str());
  }
  check(at == expected.size(), "%s: combining pieces hold %zu of %zu bytes", what.c_str(), at, expected.size());
}

// beats of a read client since power-on, counted at the edge that takes them
struct BeatCounter {
  uint64_t llr = 0;
  uint64_t comb = 0;
  void attach(DataEnv& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      if (!top->m_axi_rvalid_i || !top->m_axi_rready_o) return;
      if (top->m_axi_rid_i == kLlrReadId) ++llr;
      if (top->m_axi_rid_i == kCombReadId) ++comb;
    });
  }
};

// 16-byte beats that a read of a buffer takes
uint64_t beats_of(uint64_t address, size_t length) { return (address + length + 15) / 16 - address / 16; }

uint64_t comb_beats_of(const Queued& q) {
  uint64_t beats = 0;
  for (auto& piece : q.comb) beats += beats_of(piece.first, piece.second);
  return beats;
}

bool wait_beats(DataEnv& env, const uint64_t& counter, uint64_t target, const std::string& what) {
  const uint64_t end = env.tb.cycle() + 400000;
  while (counter < target) {
    if (env.tb.cycle() > end) {
      fail("%s: the reads did not end within 400000 cycles", what.c_str());
      return false;
    }
    env.tb.step();
  }
  return true;
}

void abort_now(DataEnv& env, uint16_t index) {
  env.axil.random_delays = false;
  env.wr(PCP_DEC_ABORT, index);
  env.axil.random_delays = true;
}

unsigned regular_attempts(const Descriptor& d, const DecodeJob& model) {
  const unsigned chase_attempts = model.record.chase & PCP_CPL_CHASE_PASSED
                                      ? unsigned(model.passing_pattern + 1)
                                      : (model.record.chase & PCP_CPL_CHASE_RAN ? unsigned(chase_p(d)) : 0u);
  return model.record.attempts - chase_attempts;
}

}  // namespace

// the regular attempt fails and a pattern passes with the sent codeword, at L = 1, 2, 4 and 8 and
// after the retry at Lmax
PCP_TEST(chase_pattern_passes) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E001);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  struct Case {
    int list_size;
    bool adaptive;
    int t;
    int p;
  };
  const Case cases[] = {{1, false, 4, 16}, {2, false, 4, 16}, {4, false, 4, 16}, {8, false, 4, 16},
                        {4, true, 4, 16},  {8, true, 5, 32},  {1, false, 1, 2},  {1, false, 6, 64}};
  unsigned round = 0;
  for (const Case& c : cases) {
    const uint16_t flags = uint16_t((c.adaptive ? PCP_FLAG_ADAPTIVE : 0) | (round % 2 ? PCP_FLAG_OUT_CODEWORD : 0));
    Search s{&frozen, chase_desc(8, 136, 256, 8, c.list_size, c.t, c.p, flags), {1.0, 1.5, 2.0}};
    const Trial trial = find_frame(s, Outcome::pattern_pass, search);
    const std::string what = name("chase", s.desc) + ", " + outcome_name(Outcome::pattern_pass);
    check_model(frozen, s.desc, trial, what);
    if (c.adaptive)
      check(trial.model.record.attempts > 2 && regular_attempts(s.desc, trial.model) == 2,
            "%s: ATTEMPTS %u, the patterns do not follow the retry", what.c_str(), trial.model.record.attempts);
    queue_job(env, frozen, s.desc, trial, what, false);
    ++round;
  }
  env.doorbell(true);
  env.finish(kLimit);

  // a pattern of the upper half of 64 passes
  const std::vector<uint8_t> small = frozen_bhattacharyya(7, 72, 2.0);
  Search s{&small, chase_desc(7, 72, 128, 8, 1, 6, 64), {0.5, 1.0, 1.5}};
  s.also = [](const Trial& trial) { return trial.model.passing_pattern >= 32; };
  s.trials = 20000;
  const Trial trial = find_frame(s, Outcome::pattern_pass, search);
  const std::string what = name("chase", s.desc) + ", pattern " + std::to_string(trial.model.passing_pattern);
  check_model(small, s.desc, trial, what);
  queue_job(env, small, s.desc, trial, what);
  env.finish(kLimit);
}

// P = 2^T patterns that all fail, T = 1 to 6; the result is the last regular attempt's
PCP_TEST(chase_all_patterns_fail) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E002);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(7, 72, 2.0);
  const int list_sizes[] = {1, 2, 4, 8, 1, 2};
  for (int t = 1; t <= 6; ++t) {
    const bool adaptive = t == 6;
    const uint16_t flags = uint16_t((adaptive ? PCP_FLAG_ADAPTIVE : 0) | (t % 2 ? PCP_FLAG_OUT_CODEWORD : 0));
    Search s{&frozen, chase_desc(7, 72, 128, 8, list_sizes[t - 1], t, 1 << t, flags), {-1.0, -0.5, 0.0}};
    const Trial trial = find_frame(s, Outcome::all_fail, search);
    const std::string what = name("chase", s.desc) + ", " + outcome_name(Outcome::all_fail);
    check_model(frozen, s.desc, trial, what);
    check(trial.model.record.chase == PCP_CPL_CHASE_RAN &&
              trial.model.record.attempts == regular_attempts(s.desc, trial.model) + (1u << t),
          "%s: the model gives ATTEMPTS %u CHASE %02x", what.c_str(), trial.model.record.attempts,
          trial.model.record.chase);

    // the output is that of the same frame with Chase off
    Descriptor plain = s.desc;
    plain.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
    const DecodeJob regular = decode_job(plain, 0, pack_bits(frozen), trial.input, {}, full_build());
    check(regular.output == trial.model.output && regular.record.list_used == trial.model.record.list_used,
          "%s: the model's output is not that of the last regular attempt", what.c_str());
    queue_job(env, frozen, s.desc, trial, what, false);
  }
  env.doorbell(true);
  env.finish(kLimit);
}

// DR-32: a short CRC passes on a wrong path of a pattern, and the job returns that path
PCP_TEST(chase_wrong_path_passes) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E032);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(7, 64, 2.0);
  for (int list_size : {1, 4, 8}) {
    for (uint16_t flags : {uint16_t(0), uint16_t(PCP_FLAG_OUT_CODEWORD)}) {
      Search s{&frozen, chase_desc(7, 64, 128, 3, list_size, 4, 16, flags), {0.0, 0.5, 1.0}};
      const Trial trial = find_frame(s, Outcome::wrong_pass, search);
      const std::string what = name("chase", s.desc) + ", " + outcome_name(Outcome::wrong_pass);
      check_model(frozen, s.desc, trial, what);
      check(trial.model.record.flags & PCP_CPL_FLAG_CRC_OK, "%s: CRC_OK clear in the model", what.c_str());
      queue_job(env, frozen, s.desc, trial, what, false);
    }
  }
  env.doorbell(true);
  env.finish(kLimit);
}

// every LLR saturated at L = 8, so every magnitude ties and the ranks go to the lowest indices,
// in full length, shortened to an odd length and punctured at N = 32
PCP_TEST(chase_saturated_ties) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E7A1);
  struct Case {
    int k;
    int e;
    int crc_len;
    bool puncture;
    int t;
  };
  const Case cases[] = {{18, 32, 6, false, 6}, {16, 27, 5, false, 5}, {14, 24, 4, true, 6}, {16, 31, 4, false, 4}};
  for (const Case& c : cases) {
    const std::vector<uint8_t> frozen = rate_matched_mask(5, c.k, c.e, c.puncture, 2.0);
    Search s{&frozen, chase_desc(5, c.k, c.e, c.crc_len, 8, c.t, 1 << c.t, c.puncture ? PCP_FLAG_PUNCTURE : 0)};
    // saturated bytes with wrong signs, most of them on the lowest transmitted positions
    const int first = c.puncture ? 32 - c.e : 0;
    s.shaper = [first](const std::vector<uint8_t>& codeword, Rng& rng) {
      std::vector<int8_t> llrs(codeword.size());
      for (size_t i = 0; i < codeword.size(); ++i) {
        const int8_t magnitude = int8_t(rng.below(2) ? 127 : 40);
        llrs[i] = codeword[i] ? int8_t(rng.below(2) ? -128 : -magnitude) : magnitude;
      }
      const unsigned errors = 2 + rng.below(4);
      for (unsigned i = 0; i < errors; ++i) {
        const size_t at = size_t(first) + (rng.below(4) ? rng.below(6) : rng.below(24));
        if (at < llrs.size()) llrs[at] = int8_t(llrs[at] < 0 ? 127 : -127);
      }
      return llrs;
    };
    s.trials = 20000;
    const Trial trial = find_frame(s, Outcome::pattern_pass, search);
    const std::string what = name("chase saturated", s.desc);
    check_model(frozen, s.desc, trial, what);
    bool saturated = true;
    for (uint8_t byte : trial.input) saturated = saturated && std::abs(int(int8_t(byte))) >= 31;
    check(saturated, "%s: an input byte below the saturation point", what.c_str());
    const std::vector<int8_t> channel = channel_of(s.desc, trial.input, {});
    std::vector<int> lowest;
    for (int b = 0; b < c.t; ++b) lowest.push_back(first + b);
    check(own_rank(channel, s.desc, c.t) == lowest, "%s: the tied ranks are not the lowest transmitted positions",
          what.c_str());
    queue_job(env, frozen, s.desc, trial, what, false);
  }
  env.doorbell(true);
  env.finish(kLimit);
}

// OUT_CODEWORD and combining jobs with Chase: output, record flags and the sums in the buffer
PCP_TEST(chase_combine_out_codeword) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5EC0B);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  struct Case {
    int list_size;
    bool adaptive;
    bool out_codeword;
    bool sg;
    Outcome want;
  };
  const Case cases[] = {{1, false, true, false, Outcome::pattern_pass}, {4, false, true, true, Outcome::pattern_pass},
                        {2, false, false, true, Outcome::all_fail},     {8, true, true, false, Outcome::pattern_pass},
                        {4, false, false, false, Outcome::pattern_pass}};
  std::vector<std::pair<Queued, std::string>> queued;
  for (const Case& c : cases) {
    const uint16_t flags = uint16_t(PCP_FLAG_COMBINE | (c.adaptive ? PCP_FLAG_ADAPTIVE : 0) |
                                    (c.out_codeword ? PCP_FLAG_OUT_CODEWORD : 0));
    Search s{&frozen, chase_desc(8, 136, 256, 8, c.list_size, 4, 16, flags), {-0.5, 0.0, 0.5}};
    if (c.want == Outcome::all_fail) s.points = {-2.0, -1.5};
    s.with_stored = true;
    const Trial trial = find_frame(s, c.want, search);
    const std::string what = name("chase combining", s.desc) + ", " + outcome_name(c.want);
    check_model(frozen, s.desc, trial, what);
    queued.push_back({queue_job(env, frozen, s.desc, trial, what, false, false, c.sg), what});
  }
  env.doorbell(true);
  env.finish(kLimit);
  for (auto& [q, what] : queued) check_comb(env, q, q.comb_after, what);

  // OUT_CODEWORD alone, every outcome
  for (Outcome want : {Outcome::pattern_pass, Outcome::all_fail, Outcome::wrong_pass}) {
    Search s{&frozen, chase_desc(8, 136, 256, want == Outcome::wrong_pass ? 3 : 8, 2, 4, 16, PCP_FLAG_OUT_CODEWORD),
             {-1.0, 0.0, 1.0}};
    const Trial trial = find_frame(s, want, search);
    const std::string what = name("chase", s.desc) + ", " + outcome_name(want);
    check_model(frozen, s.desc, trial, what);
    queue_job(env, frozen, s.desc, trial, what, false);
  }
  env.doorbell(true);
  env.finish(kLimit);
}

// DR-30: junk in the reserved bytes with Chase off changes nothing, and every Chase field limit
PCP_TEST(chase_validation) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E030);

  // present jobs with junk in bytes 0x0D and 0x38 to 0x3F
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  const Descriptor plain[] = {code_desc(8, 136, 256, 8), code_desc(8, 136, 256, 8, 0, 4),
                              code_desc(8, 136, 256, 8, PCP_FLAG_ADAPTIVE, 8),
                              code_desc(8, 136, 200, 8, PCP_FLAG_PUNCTURE)};
  for (const Descriptor& d : plain) {
    Search s{&frozen, d, {1.0, 1.5}};
    const Trial trial = find_frame(s, Outcome::regular_pass, search);
    const std::string what = name("reserved junk, Chase off", d);
    const Queued q = queue_job(env, frozen, d, trial, what, false);
    const uint64_t entry = env.entry_addr(env.dec, q.index, kDescBytes);
    env.mem.wr8(entry + 0x0D, uint8_t(0x80 | env.rng()));
    for (unsigned i = 0x38; i < 0x40; ++i) env.mem.wr8(entry + i, uint8_t(env.rng() | 0x01));
  }
  env.doorbell(true);
  env.finish(kLimit);

  // CHASE_P with T = 0 is ignored
  for (int p : {2, 64}) {
    Descriptor d = code_desc(8, 136, 256, 8, uint16_t(((p - 1) << PCP_FLAG_CHASE_P_SHIFT) | PCP_FLAG_OUT_CODEWORD), 2);
    Search s{&frozen, d, {0.0, 0.5}};
    const Trial trial = find_frame(s, Outcome::regular_pass, search);
    queue_job(env, frozen, d, trial, name("CHASE_P with T = 0", d), false);
  }

  // the largest valid fields: T = 6, P = 64, and T equal to E
  {
    const std::vector<uint8_t> small = rate_matched_mask(5, 3, 6, true, 2.0);
    Descriptor d = chase_desc(5, 3, 6, 1, 1, 6, 64, PCP_FLAG_PUNCTURE);
    check(validate(d, true, full_build()) == ST_OK, "T equal to E is invalid in the model");
    Search s{&small, d, {0.0, 1.0}};
    s.trials = 20000;
    const Trial trial = find_frame(s, Outcome::pattern_pass, search);
    check_model(small, d, trial, name("chase T = E", d));
    queue_job(env, small, d, trial, name("chase T = E", d), false);
  }
  env.doorbell(true);
  env.finish(kLimit);

  // limits: each descriptor is valid with its Chase fields cleared
  struct Bad {
    const char* what;
    Descriptor desc;
    bool decode;
  };
  std::vector<Bad> bad;
  bad.push_back({"T = 7", chase_desc(8, 136, 256, 8, 1, 7, 1), true});
  bad.push_back({"T = 7, P = 64", chase_desc(8, 136, 256, 8, 4, 7, 64), true});
  bad.push_back({"C = 0", chase_desc(8, 136, 256, 0, 1, 3, 8), true});
  bad.push_back({"P = 5 above 2^2", chase_desc(8, 136, 256, 8, 1, 2, 5), true});
  bad.push_back({"P = 3 above 2^1", chase_desc(8, 136, 256, 8, 2, 1, 3), true});
  bad.push_back({"P = 64 above 2^5", chase_desc(8, 136, 256, 8, 8, 5, 64), true});
  bad.push_back({"T = 6 above E = 5", chase_desc(5, 3, 5, 1, 1, 6, 1, PCP_FLAG_PUNCTURE), true});
  bad.push_back({"T = 4 above E = 3", chase_desc(5, 2, 3, 1, 1, 4, 2), true});
  for (int t = 1; t <= 7; ++t) {
    Descriptor d = code_desc(8, 136, 256, 8);
    d.flags = uint16_t(t << PCP_FLAG_CHASE_T_SHIFT);
    bad.push_back({"CHASE_T in an encode descriptor", d, false});
  }
  for (int p : {2, 64}) {
    Descriptor d = code_desc(8, 136, 256, 8, PCP_FLAG_PUNCTURE);
    d.flags |= uint16_t((p - 1) << PCP_FLAG_CHASE_P_SHIFT);
    bad.push_back({"CHASE_P in an encode descriptor", d, false});
  }
  env.mem.clear_log();
  for (Bad& b : bad) {
    Descriptor cleared = b.desc;
    cleared.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
    check(validate(cleared, b.decode, full_build()) == ST_OK, "%s: the descriptor fails without its Chase fields",
          b.what);
    const uint8_t status = validate(b.desc, b.decode, build());
    check(status == ST_INVALID, "%s: the model gives %s", b.what, status_name(status).c_str());
    Descriptor d = env.invalid_desc(env.next_tag++);
    d.n_log2 = b.desc.n_log2;
    d.list_size = b.desc.list_size;
    d.flags = b.desc.flags;
    d.k = b.desc.k;
    d.e = b.desc.e;
    d.crc_len = b.desc.crc_len;
    d.crc_poly = b.desc.crc_poly;
    d.crc_init = b.desc.crc_init;
    Expect e;
    e.record.status = ST_INVALID;
    env.put(b.decode, d, e);
  }
  env.doorbell(true);
  env.doorbell(false);
  env.finish(kLimit);
  env.check_ring_accesses_only("Chase descriptors that fail validation");
}

// DR-31: an abort at each pattern; a plain job ends ABORTED without its result, a combining job
// cannot be aborted once loaded and completes with its own status
PCP_TEST(chase_abort_each_pattern) {
  BeatCounter counter;
  DataEnv env(AxiMemConfig::stress());
  counter.attach(env);
  env.power_on();
  env.start(4, 4, 5);
  Rng search(0xC4A5E031);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  const std::vector<uint8_t> next_frozen = frozen_bhattacharyya(7, 64, 2.0);
  Search behind{&next_frozen, code_desc(7, 64, 128, 8), {2.0}};
  const Trial behind_trial = find_frame(behind, Outcome::regular_pass, search);

  for (int round = 0; round < 3; ++round) {
    const bool combining = round == 2;
    const int list_size = round == 0 ? 1 : 4;
    const int patterns = round == 0 ? 8 : 6;
    Search s{&frozen,
             chase_desc(8, 136, 256, 8, list_size, 3, patterns, combining ? PCP_FLAG_COMBINE : 0),
             {-1.5, -1.0}};
    s.with_stored = combining;
    const Trial trial = find_frame(s, Outcome::all_fail, search);
    const std::string base = name(combining ? "chase combining abort" : "chase abort", s.desc);
    check_model(frozen, s.desc, trial, base);
    if (!build().list_en && list_size > 1) continue;
    if (!build().combine_en && combining) continue;
    const unsigned regular = regular_attempts(s.desc, trial.model);

    // the job alone, for the span of its life after the load
    uint64_t llr_from = counter.llr;
    uint64_t comb_from = counter.comb;
    Queued q = queue_job(env, frozen, s.desc, trial, base + ", not aborted");
    if (!wait_beats(env, counter.llr, llr_from + beats_of(q.in_addr, s.desc.e), base)) return;
    if (!wait_beats(env, counter.comb, comb_from + comb_beats_of(q), base)) return;
    const uint64_t loaded = env.tb.cycle();
    env.finish(kLimit);
    const Completion* alone = env.record_of(q.tag);
    if (!alone || alone->status != ST_OK) return;
    const Completion whole = *alone;
    if (combining) check_comb(env, q, q.comb_after, base + ", not aborted");
    const uint64_t span = env.tb.cycle() - loaded;
    const uint64_t step = std::max<uint64_t>(1, span / (uint64_t(patterns + regular) * 5));

    std::vector<unsigned> seen(size_t(regular + patterns + 1), 0);
    unsigned completed = 0;
    for (uint64_t offset = combining ? 24 : 0; offset < span + 40; offset += step) {
      const std::string what = base + " at +" + std::to_string(offset);
      llr_from = counter.llr;
      comb_from = counter.comb;
      q = queue_job(env, frozen, s.desc, trial, what, false, !combining);
      queue_job(env, next_frozen, behind.desc, behind_trial, what + ", job behind it", false);
      env.doorbell(true);
      if (!wait_beats(env, counter.llr, llr_from + beats_of(q.in_addr, s.desc.e), what)) return;
      if (!wait_beats(env, counter.comb, comb_from + comb_beats_of(q), what)) return;
      env.tb.step(unsigned(offset));
      abort_now(env, q.index);
      env.finish(kLimit);

      const Completion* c = env.record_of(q.tag);
      if (!c) return;
      if (combining) {
        // the job must complete OK, and check_record has compared its record and output
        check_comb(env, q, q.comb_after, what);
        completed += c->status == ST_OK;
        continue;
      }
      if (c->status == ST_OK) {
        ++completed;
        continue;
      }
      if (!check(c->status == ST_ABORTED, "%s: %s", what.c_str(), status_name(c->status).c_str())) continue;
      check(c->attempts <= regular + patterns && c->list_used == (c->attempts ? list_size : 0),
            "%s: ABORTED with ATTEMPTS %u LIST_USED %u", what.c_str(), c->attempts, c->list_used);
      const uint8_t chase = c->attempts > regular ? PCP_CPL_CHASE_RAN : 0;
      check(c->chase == chase, "%s: ABORTED with ATTEMPTS %u and CHASE %02x, expected %02x", what.c_str(),
            c->attempts, c->chase, chase);
      check(!(c->flags & PCP_CPL_FLAG_CRC_OK), "%s: CRC_OK on an ABORTED job", what.c_str());
      check(c->cycles <= whole.cycles + 16 && c->select_cycles <= whole.select_cycles + 16,
            "%s: CYCLES %u SELECT_CYCLES %u above the %u and %u of the whole job", what.c_str(), c->cycles,
            c->select_cycles, whole.cycles, whole.select_cycles);
      check(untouched(env, q.out), "%s: output written by an ABORTED job", what.c_str());
      ++seen[std::min<size_t>(c->attempts, seen.size() - 1)];
    }
    std::string counts;
    for (size_t a = 0; a < seen.size(); ++a) counts += " " + std::to_string(seen[a]);
    note("%s: aborted with ATTEMPTS 0 to %zu:%s; %u completed", base.c_str(), seen.size() - 1, counts.c_str(),
         completed);
    if (combining) {
      check(completed > 0, "%s: no abort was made", base.c_str());
      continue;
    }
    for (unsigned a = regular + 1; a <= regular + unsigned(patterns); ++a)
      check(seen[a] > 0, "%s: no abort ended the job in pattern %u (ATTEMPTS %u)", base.c_str(), a - regular - 1, a);
  }
}

// DR-33: the ranking seen through the patterns' results on random, tied, shortened, punctured and
// combined frames
PCP_TEST(chase_ranking) {
  DataEnv env;
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E033);
  struct Case {
    int n;
    int k;
    int e;
    int crc_len;
    bool puncture;
    bool combining;
    bool tied;
    int list_size;
  };
  const Case cases[] = {{8, 136, 256, 8, false, false, false, 1}, {8, 136, 256, 8, false, false, true, 1},
                        {8, 120, 211, 8, false, false, false, 2}, {8, 120, 201, 8, false, false, true, 1},
                        {8, 110, 190, 8, true, false, false, 1},  {8, 110, 190, 8, true, false, true, 4},
                        {8, 136, 256, 8, false, true, false, 1},  {8, 120, 199, 8, true, true, true, 2},
                        {9, 280, 512, 11, false, false, true, 1}, {7, 60, 101, 6, false, true, false, 8}};
  for (const Case& c : cases) {
    const std::vector<uint8_t> frozen = rate_matched_mask(c.n, c.k, c.e, c.puncture, 2.0);
    const int t = 5 + int(search.below(2));
    const uint16_t flags = uint16_t((c.puncture ? PCP_FLAG_PUNCTURE : 0) | (c.combining ? PCP_FLAG_COMBINE : 0));
    Search s{&frozen, chase_desc(c.n, c.k, c.e, c.crc_len, c.list_size, t, 1 << t, flags), {0.0, 0.5, 1.0}};
    s.with_stored = c.combining;
    if (c.tied) {
      // magnitudes from a small set, so that many positions tie
      const double rate = double(c.k - c.crc_len) / c.e;
      s.shaper = [rate](const std::vector<uint8_t>& codeword, Rng& rng) {
        std::vector<int8_t> llrs = awgn(codeword, 1.0, rate, rng.next());
        for (auto& llr : llrs) {
          const int magnitude = std::min(3, std::abs(int(llr)) / 8 + 1);
          llr = int8_t(llr < 0 ? -magnitude * 8 : magnitude * 8);
        }
        return llrs;
      };
    }
    // a result that only the ranked positions can give: the pattern passes at j above zero
    s.also = [](const Trial& trial) { return trial.model.passing_pattern > 0; };
    s.trials = 20000;
    const Trial trial = find_frame(s, Outcome::pattern_pass, search);
    const std::string what = name(c.tied ? "chase ranking, tied" : "chase ranking", s.desc) + ", pattern " +
                             std::to_string(trial.model.passing_pattern);
    check_model(frozen, s.desc, trial, what);
    if (c.tied) {
      const std::vector<int8_t> channel = channel_of(s.desc, trial.input, trial.stored);
      const std::vector<int> ranked = own_rank(channel, s.desc, t);
      unsigned ties = 0;
      const int last = std::abs(int(channel[size_t(ranked.back())]));
      const int length = 1 << c.n;
      const int first = c.puncture ? length - c.e : 0;
      for (int i = first; i < first + c.e; ++i) ties += std::abs(int(channel[size_t(i)])) == last;
      check(ties > 1, "%s: the last ranked magnitude ties with no other position", what.c_str());
    }
    queue_job(env, frozen, s.desc, trial, what, false, false, c.combining && search.below(2));
  }
  env.doorbell(true);
  env.finish(kLimit);
}

// DR-34: a Chase job whose pattern passes, then a job of another N as early as the interlock lets
// it start, on a frame whose result the Chase job's pattern would change
PCP_TEST(chase_dr34_back_to_back) {
  AxiMemConfig config = AxiMemConfig::stress();
  config.rd_lat_max = 8;
  DataEnv env(config);
  env.power_on();
  env.start(4, 4, 5);
  Rng search(0xC4A5E034);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 540, 2.5);
  struct Behind {
    int n;
    int k;
    int list_size;
    bool chase;
  };
  const Behind behinds[] = {{9, 280, 1, false}, {11, 1100, 1, false}, {9, 280, 4, true}};
  for (const Behind& b : behinds) {
    Search s{&frozen, chase_desc(10, 540, 1024, 11, 4, 4, 16), {1.0, 1.25, 1.5}};
    s.also = [](const Trial& trial) { return trial.model.passing_pattern >= 2; };
    const Trial trial = find_frame(s, Outcome::pattern_pass, search);
    const std::string what = name("DR-34 job n", s.desc) + ", pattern " + std::to_string(trial.model.passing_pattern);
    check_model(frozen, s.desc, trial, what);

    // job n + 1 decodes differently when job n's passing pattern is forced onto its channel
    const std::vector<int8_t> channel_n = channel_of(s.desc, trial.input, {});
    const std::vector<int> ranked = own_rank(channel_n, s.desc, chase_t(s.desc));
    const std::vector<uint8_t> behind_frozen = frozen_bhattacharyya(b.n, b.k, 2.5);
    const Descriptor behind_desc = b.chase ? chase_desc(b.n, b.k, 1 << b.n, 11, b.list_size, 3, 8)
                                           : code_desc(b.n, b.k, 1 << b.n, 11, 0, b.list_size);
    Search behind{&behind_frozen, behind_desc, {2.0, 2.5, 3.0}};
    const int j = trial.model.passing_pattern;
    behind.also = [&](const Trial& next) {
      std::vector<int8_t> forced = channel_of(behind_desc, next.input, {});
      for (size_t r = 0; r < ranked.size(); ++r) {
        if (size_t(ranked[r]) >= forced.size()) continue;
        const bool negative = channel_n[size_t(ranked[r])] < 0;
        forced[size_t(ranked[r])] = int8_t((negative != bool((j >> r) & 1)) ? -31 : 31);
      }
      const std::vector<uint8_t> records = compile_profile(behind_frozen);
      const std::vector<uint8_t> estimate = b.list_size == 1
                                                ? decode_l1(forced, records, b.n)
                                                : decode_list(forced, records, b.n, b.list_size).codewords[0];
      return estimate != next.model.codeword;
    };
    behind.trials = 5000;
    // the behind frames are weak where job n's ranks lie
    behind.shaper = [&](const std::vector<uint8_t>& codeword, Rng& rng) {
      std::vector<int8_t> llrs = awgn(codeword, 3.0, double(b.k - 11) / (1 << b.n), rng.next());
      for (int position : ranked)
        if (size_t(position) < llrs.size()) llrs[size_t(position)] = int8_t(codeword[size_t(position)] ? -2 : 2);
      return llrs;
    };
    const Trial next = find_frame(behind, b.chase ? Outcome::pattern_pass : Outcome::regular_pass, search);
    queue_job(env, frozen, s.desc, trial, what, false);
    queue_job(env, behind_frozen, behind_desc, next, name("DR-34 job n + 1", behind_desc), false);
    Search third{&frozen, code_desc(10, 540, 1024, 11), {2.5}};
    queue_job(env, frozen, third.desc, find_frame(third, Outcome::regular_pass, search), "DR-34 job n + 2", false);
    env.doorbell(true);
    env.finish(kLimit);
  }
}

// the record: ATTEMPTS, CHASE and LIST_USED are checked at every record; here CYCLES and
// SELECT_CYCLES of a Chase job against those of the same frame without Chase
PCP_TEST(chase_record_cycles) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(5, 4, 6);
  Rng search(0xC4A5E0C7);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  struct Case {
    int list_size;
    bool adaptive;
    Outcome want;
  };
  const Case cases[] = {{1, false, Outcome::all_fail},     {4, false, Outcome::all_fail},
                        {1, false, Outcome::pattern_pass}, {4, false, Outcome::pattern_pass},
                        {8, true, Outcome::all_fail},      {2, false, Outcome::regular_pass}};
  for (const Case& c : cases) {
    Search s{&frozen, chase_desc(8, 136, 256, 8, c.list_size, 3, 8, c.adaptive ? PCP_FLAG_ADAPTIVE : 0),
             {-1.0, 0.0, 1.0, 1.5}};
    const Trial trial = find_frame(s, c.want, search);
    const std::string what = name("chase cycles", s.desc) + ", " + outcome_name(c.want);
    check_model(frozen, s.desc, trial, what);
    if ((!build().list_en && (c.list_size > 1 || c.adaptive))) continue;

    Descriptor plain = s.desc;
    plain.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
    const Queued q_plain = queue_job(env, frozen, plain, trial, what + ", Chase off");
    env.finish(kLimit);
    const Queued q = queue_job(env, frozen, s.desc, trial, what);
    env.finish(kLimit);
    const Completion* off = env.record_of(q_plain.tag);
    const Completion* on = env.record_of(q.tag);
    if (!off || !on || off->status != ST_OK || on->status != ST_OK) continue;

    const unsigned regular = regular_attempts(s.desc, trial.model);
    const unsigned patterns = trial.model.record.attempts - regular;
    check(trial.model.attempt_bounds.size() == trial.model.record.attempts,
          "%s: %zu attempt bounds for ATTEMPTS %u", what.c_str(), trial.model.attempt_bounds.size(),
          trial.model.record.attempts);
    for (unsigned a = regular; a < trial.model.attempt_bounds.size(); ++a)
      check(trial.model.attempt_bounds[a] == trial.model.attempt_bounds[regular - 1],
            "%s: pattern %u bound %llu, last regular attempt %llu", what.c_str(), a - regular,
            (unsigned long long)trial.model.attempt_bounds[a],
            (unsigned long long)trial.model.attempt_bounds[regular - 1]);
    if (patterns == 0) {
      check(on->cycles <= off->cycles + 4 && off->cycles <= on->cycles + 4,
            "%s: CYCLES %u with Chase on, %u off, and no pattern", what.c_str(), on->cycles, off->cycles);
      continue;
    }

    // every pattern is charged as a regular attempt at its list size, and every selection counts
    const double last_regular = double(off->cycles);
    const double per_pattern = double(on->cycles - std::min(on->cycles, off->cycles)) / patterns;
    note("%s: CYCLES %u off, %u on, %.1f per pattern; SELECT_CYCLES %u off, %u on", what.c_str(), off->cycles,
         on->cycles, per_pattern, off->select_cycles, on->select_cycles);
    check(on->cycles > off->cycles, "%s: CYCLES %u with %u patterns, %u without", what.c_str(), on->cycles, patterns,
          off->cycles);
    if (!c.adaptive)
      check(per_pattern <= last_regular * 1.05 + 16 && per_pattern + 16 >= last_regular * 0.95,
            "%s: %.1f decode cycles per pattern, %.0f for the regular attempt", what.c_str(), per_pattern,
            last_regular);
    check(on->select_cycles >= off->select_cycles + patterns, "%s: SELECT_CYCLES %u with %u patterns, %u without",
          what.c_str(), on->select_cycles, patterns, off->select_cycles);
  }
}

// reset of block and memory in the middle of a pattern attempt, and of the block alone after
// STOP and IDLE with Chase jobs run; the first access after each reset
PCP_TEST(chase_reset) {
  BeatCounter counter;
  DataEnv env(AxiMemConfig::stress());
  counter.attach(env);
  env.power_on();
  env.start(4, 4, 5);
  Rng search(0xC4A5E5E7);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  const int list_size = build().list_en ? 4 : 1;
  Search s{&frozen, chase_desc(8, 136, 256, 8, list_size, 4, 16), {-1.5, -1.0}};
  const Trial trial = find_frame(s, Outcome::all_fail, search);
  check_model(frozen, s.desc, trial, name("chase reset", s.desc));
  Search other{&frozen, chase_desc(8, 136, 256, 8, 1, 3, 8), {0.5, 1.0}};
  const Trial other_trial = find_frame(other, Outcome::pattern_pass, search);

  auto first_read = [&](uint32_t offset, uint32_t expected, const std::string& what) {
    check(env.tb.rst_ni() && env.tb.edges_high() == 0, "%s: not in the release cycle", what.c_str());
    env.axil.random_delays = false;
    env.axil.start_read(offset);
    env.tb.step(2);
    const uint64_t at = env.tb.cycle();
    env.tb.wait_until([&] { return env.axil.read_done(); }, 100, what.c_str());
    check(env.axil.ar_cycle() == at, "%s: read taken at cycle %llu, expected %llu", what.c_str(),
          (unsigned long long)env.axil.ar_cycle(), (unsigned long long)at);
    PCP_CHECK_EQ(env.axil.read_data(), expected, what.c_str());
    env.axil.random_delays = true;
  };

  // the span of the patterns, from the job run alone
  uint64_t from = counter.llr;
  Queued q = queue_job(env, frozen, s.desc, trial, "chase job for the reset points");
  if (!wait_beats(env, counter.llr, from + beats_of(q.in_addr, s.desc.e), "chase reset calibration")) return;
  const uint64_t loaded = env.tb.cycle();
  env.finish(kLimit);
  const Completion* whole = env.record_of(q.tag);
  if (!whole || whole->status != ST_OK) return;
  const uint64_t span = env.tb.cycle() - loaded;

  // block and memory together, at points from the second pattern on
  for (unsigned point = 0; point < 4; ++point) {
    const uint64_t offset = span * (3 + 4 * point) / 20;
    const std::string what = name("chase job reset", s.desc) + " at +" + std::to_string(offset);
    from = counter.llr;
    q = queue_job(env, frozen, s.desc, trial, what, false);
    queue_job(env, frozen, other.desc, other_trial, what + ", job behind it", false);
    env.doorbell(true);
    if (!wait_beats(env, counter.llr, from + beats_of(q.in_addr, s.desc.e), what)) return;
    env.tb.step(unsigned(offset));
    env.tb.assert_reset();
    env.mem.reset();
    env.tb.step(1 + unsigned(env.rng() % 3));
    env.tb.release_reset();
    first_read(point % 2 ? PCP_STATUS : PCP_DEC_RING + PCP_RING_CONS, point % 2 ? PCP_STATUS_IDLE : 0,
               what + ", first read");
    env.mem.clear_log();
    env.dec_expect.clear();
    env.enc_expect.clear();
    env.cpl.cons = 0;
    check(!env.top()->irq_o, "%s: irq_o after reset", what.c_str());
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after reset in a pattern");
    env.tb.step(500);
    check(env.mem.log().empty(), "%s: %zu bursts after reset with the rings disabled", what.c_str(),
          env.mem.log().size());
    env.start(4, 4, 5);
    queue_job(env, frozen, s.desc, trial, what + ", after the reset", false);
    queue_job(env, frozen, other.desc, other_trial, what + ", second job after the reset", false);
    env.doorbell(true);
    env.finish(kLimit);
  }

  // STOP while a job runs its patterns, IDLE, then the block alone
  for (unsigned round = 0; round < 2; ++round) {
    const std::string what = name("chase job stopped", s.desc) + " round " + std::to_string(round);
    from = counter.llr;
    q = queue_job(env, frozen, s.desc, trial, what, false);
    queue_job(env, frozen, other.desc, other_trial, what + ", job behind it", false);
    env.doorbell(true);
    if (!wait_beats(env, counter.llr, from + beats_of(q.in_addr, s.desc.e), what)) return;
    env.tb.step(unsigned(span / 3));
    env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);
    env.wait_idle(kLimit);
    check(env.mem.idle(), "%s: bursts outstanding with IDLE set", what.c_str());
    env.drain();
    check(env.record_of(q.tag) != nullptr, "%s: IDLE set before the record of the job in its patterns", what.c_str());

    // the job behind it may not have been fetched before STOP
    env.wr(PCP_CTRL, 7);
    env.finish(kLimit);
    env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);
    env.wait_idle(kLimit);
    env.tb.assert_reset();
    env.tb.step(2 + round);
    env.tb.release_reset();
    first_read(round ? PCP_CTRL : PCP_CPL_RING + PCP_RING_PROD, 0, what + ", first read");
    env.mem.clear_log();
    env.cpl.cons = 0;
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after a reset of the block alone");
    env.start(4, 4, 5);
    queue_job(env, frozen, s.desc, trial, what + ", after the reset", false);
    queue_job(env, frozen, other.desc, other_trial, what + ", second job after the reset", false);
    env.doorbell(true);
    env.finish(kLimit);
  }
}
