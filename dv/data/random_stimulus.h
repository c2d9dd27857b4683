#ifndef PCP_RANDOM_STIMULUS_H
#define PCP_RANDOM_STIMULUS_H

#include "data_env.h"

namespace pcp {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

inline bool overlaps(uint64_t lo, uint64_t hi, const Pieces& pieces) {
  for (auto& piece : pieces)
    if (lo < piece.first + piece.second && piece.first < hi) return true;
  return false;
}

// decode modes of the traffic
enum class Mode { single, list, adaptive };

// what a decode job's Chase fields and frame aim at: any outcome, a pattern that passes, a long run
// of patterns for an abort to land in, a frame without Chase that fails at L = 1, a frame that
// fails every regular attempt so that the patterns run, or a list phase for an abort to land in
enum class Aim { any, pass, patterns, retry, fail, phase };

// parts of a list phase that an abort is aimed at
enum PhasePart { phase_step, phase_copy, phase_parts };

// buffers that an injected error response can hit
enum class Fault {
  none,
  mask,
  input,
  input_list,
  output,
  output_list,
  comb_read,
  comb_list,
  comb_write,
  comb_writeback_list,
  kinds
};

inline const char* fault_name(Fault fault) {
  static const char* names[] = {"none",        "mask",      "input",     "input list", "output",
                                "output list", "comb read", "comb list", "comb write", "comb write-back list"};
  return names[int(fault)];
}

// faults that end a job before its write-back can begin
inline bool read_fault(Fault fault) {
  return fault == Fault::mask || fault == Fault::input || fault == Fault::input_list || fault == Fault::comb_read ||
         fault == Fault::comb_list;
}

// how the write-back's walk of a combining list is made to fail
enum class ListBreak { response, zero_length, early_last };

// an abort written at a job with a read fault, resolved when the job's record is read
struct FaultAbort {
  uint64_t edge;
  bool fetched;
};

struct Variant {
  uint64_t seed;
  unsigned jobs;
};

struct Job {
  bool decode = true;
  Mode mode = Mode::single;
  uint16_t index = 0;
  uint32_t tag = 0;
  bool fields_bad = false;
  bool k_differs = false;
  bool abort_strict = false;
  bool abort_either = false;
  bool ring_fault = false;
  bool done = false;
  bool lost = false;
  // attempts of the model's record before its first pattern, and in all, with their bounds
  uint8_t regular_attempts = 0;
  uint8_t model_attempts = 0;
  std::vector<uint64_t> attempt_bounds;
  uint64_t put_cycle = 0;
  size_t put_log = 0;
  uint64_t entry = 0;
  Pieces mask;
  Pieces input;
  Pieces output;
  Pieces lists;
  std::pair<uint16_t, uint8_t> key{0, 0};

  // model inputs, kept for jobs whose expectation waits for an earlier job
  Descriptor desc;
  std::vector<uint8_t> mask_bytes;
  std::vector<uint8_t> input_bytes;
  std::vector<uint8_t> frozen;

  // combining
  int comb = -1;
  bool deferred = false;
  uint8_t expected_flags = 0;
  std::vector<int8_t> comb_after;

  // injected error
  Fault fault = Fault::none;
  int fault_handle = -1;
  uint64_t fault_lo = 0, fault_hi = 0;
  std::vector<std::pair<uint8_t, uint8_t>> pairs;
  std::vector<FaultAbort> fault_aborts;

  // aborts that found the job fetched with its inputs read, which either outcome may follow
  std::vector<uint64_t> either_edges;

  // an abort aimed at the pattern attempts, and the cycle of the job's last input beat
  uint64_t pattern_edge = 0;
  uint64_t loaded = 0;

  // an abort aimed at a candidate step or row copy, with the decode cycles of that window, and an
  // abort written after the result's write request was raised
  int phase_part = -1;
  uint64_t phase_edge = 0;
  uint64_t window_lo = 0, window_hi = 0;
  bool late = false;

  // the write-back's walk of the combining list fails on one entry, found by its second read
  ListBreak list_break = ListBreak::response;
  unsigned break_resp = 2;
  uint64_t break_entry = 0;
  unsigned break_reads = 0;
  bool break_applied = false;
  std::vector<uint8_t> break_saved;

  // sent frame
  bool noiseless = false;
  bool systematic = false;
  bool biased = false;
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> payload;
};

struct Profile {
  std::vector<uint8_t> frozen;
  unsigned e = 0;
  bool puncture = false;
  unsigned users = 0;
};

// a combining buffer as software keeps it: one code, one payload, the sums it must hold
struct CombBuffer {
  unsigned n = 5;
  bool sg = false;
  uint64_t address = 0;
  Pieces pieces;
  Pieces lists;
  std::vector<uint8_t> expected;
  bool defined = false;
  bool coded = false;
  unsigned in_flight = 0;
  unsigned faulted = 0;
  unsigned chain = 0;
  bool systematic = false;
  uint16_t profile = 0;
  Descriptor desc;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> payload;
};

// kinds of the jobs at L or Lmax of 16 and 32
enum WideKind { wide_list, wide_adaptive, wide_chase, wide_kinds };

inline const char* wide_name(int kind) {
  static const char* names[] = {"list", "adaptive", "Chase"};
  return names[kind];
}

// Jobs of one list size: valid jobs queued and OK by kind, adaptive retries, Chase patterns run and
// decode cycles in OK jobs, records ABORTED, jobs with an injected error and with COMBINE,
// descriptors that failed validation, on the list rule alone or with other fields, and Chase jobs
// aimed at a passing pattern, with those OK on a passing pattern.
struct Wide {
  unsigned queued[wide_kinds] = {}, ok[wide_kinds] = {};
  unsigned retries = 0, chase_ran = 0, aborted = 0, errored = 0, comb = 0, invalid = 0, rule = 0;
  unsigned biased = 0, biased_passed = 0;
  uint64_t cycles = 0;
};

struct Counts {
  unsigned decode = 0, encode = 0, invalid = 0, unsupported = 0, k_differs = 0;
  unsigned aborts = 0, abort_strict = 0, abort_either = 0, abort_late = 0, abort_failed = 0, abort_no_effect = 0;
  unsigned faulted_aborts = 0, faulted_kept = 0, faulted_aborted = 0, faulted_either = 0, halted_aborts = 0;
  unsigned list_breaks = 0, list_breaks_seen = 0, partial_writebacks = 0;
  unsigned aborted_seen = 0, either_aborted = 0, either_own = 0, flushes = 0, mask_changes = 0, lags = 0,
           cpl_full = 0;
  unsigned list_ok[6] = {}, adaptive = 0, adaptive_ok = 0, retries = 0, lmax_retries[6] = {};
  unsigned crc_failed = 0, noiseless_exact = 0, reencoded = 0;
  unsigned chase[3] = {0, 0, 0}, chase_ran = 0, chase_passed = 0, chase_aborted = 0;
  unsigned chase_biased = 0, chase_biased_pass = 0, pattern_aims[2] = {0, 0}, pattern_aborted = 0,
           comb_pattern_aborts = 0, either_timed = 0;
  unsigned comb = 0, comb_deferred = 0, comb_written = 0, comb_undefined = 0, comb_untouched = 0, comb_inits = 0,
           comb_longest = 0;
  unsigned faults[int(Fault::kinds)] = {}, fault_pairs = 0;
  unsigned stops = 0, block_resets = 0, full_resets = 0, lost = 0, ring_faults = 0, record_faults = 0;

  // packed decode jobs, queued only where CAP bit 19 is set
  unsigned packed = 0, packed_frames = 0;

  // jobs at L or Lmax of 16 and 32
  Wide wide[2];
  unsigned wide_added = 0;

  // aborts aimed at list phases and those that the record places there, and aborts written after
  // the result's write request
  unsigned phase_aims[phase_parts] = {}, phase_shown[phase_parts] = {};
  unsigned late_aims = 0, late_ok = 0;
};

// random codes, masks and frames of the traffic
class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng(seed ^ 0x7A11C0FFEEULL) {}

  std::mt19937_64 rng;

  unsigned pick(unsigned lo, unsigned hi) { return hi <= lo ? lo : lo + unsigned(rng() % (hi - lo + 1)); }
  bool chance(unsigned percent) { return rng() % 100 < percent; }

  // List sizes of the traffic, and the largest that keeps L·N within the build's N_MAX. A few list
  // and adaptive jobs take L of 16 or 32, because those decodes are slow to simulate.
  unsigned list_size_of(Mode mode) {
    if (mode == Mode::single) return 1;
    const unsigned roll = pick(0, 99);
    if (roll < 6) return 16;
    if (roll < 12) return 32;
    return 1u << pick(1, 3);
  }

  unsigned fit_list_size(unsigned list_size, unsigned n) {
    while (list_size > 1 && (list_size << n) > (1u << build().n_max_log2)) list_size /= 2;
    return list_size;
  }

  // lengths weighted to short and medium codes
  unsigned pick_n() {
    const unsigned roll = pick(0, 99);
    if (roll < 45) return pick(5, 8);
    if (roll < 80) return pick(9, 11);
    if (roll < 93) return pick(12, 13);
    return pick(14, 15);
  }

  // list lengths keep N at or below 4,096 and L·N within the build's N_MAX; at L of 16 and 32 they
  // are mostly 32 to 256, and now and then the longest allowed
  unsigned pick_list_n(unsigned list_size) {
    unsigned top = std::min(12, build().n_max_log2);
    while (top > 5 && (list_size << top) > (1u << build().n_max_log2)) --top;
    const unsigned roll = pick(0, 99);
    if (list_size >= 16) return roll < 80 ? pick(5, std::min(top, 8u)) : roll < 88 ? pick(5, top) : top;
    if (roll < 55) return pick(5, std::min(top, 8u));
    if (roll < 90) return pick(5, std::min(top, 10u));
    return pick(5, top);
  }

  // lengths of 256 to 2,048 within L·N of N_MAX, where pattern attempts are long enough to aim at
  unsigned pick_long_n(unsigned list_size) {
    unsigned top = std::min(11, build().n_max_log2);
    while (top > 8 && (list_size << top) > (1u << build().n_max_log2)) --top;
    return pick(8, top);
  }

  uint32_t pick_poly(unsigned crc_len) {
    static const uint32_t standard[25] = {0,       0x1,     0x3,     0x3,      0x3,      0x15,     0x21,
                                          0x09,    0x07,    0x119,   0x233,    0x621,    0x80F,    0x1CF5,
                                          0x202F,  0x4599,  0x1021,  0x1685B,  0x23979,  0x6FB57,  0x8810,
                                          0x102899, 0x308FD3, 0x540DF0, 0x864CFB};
    if (crc_len == 0) return chance(50) ? uint32_t(rng()) : 0;
    const uint32_t low = (1u << crc_len) - 1;
    uint32_t poly = 0;
    switch (pick(0, 3)) {
      case 0:
        poly = standard[crc_len];
        break;
      case 1:
        poly = low;
        break;
      default:
        poly = (uint32_t(rng()) | 1u) & low;
    }
    if (chance(50)) poly |= uint32_t(rng()) & ~low;
    return poly;
  }

  uint32_t pick_init(unsigned crc_len) {
    const uint32_t low = crc_len ? (1u << crc_len) - 1 : 0;
    uint32_t init = 0;
    switch (pick(0, 2)) {
      case 0:
        break;
      case 1:
        init = low;
        break;
      default:
        init = uint32_t(rng()) & low;
    }
    if (chance(40)) init |= uint32_t(rng()) & ~low;
    return init;
  }

  // frozen set of weight k with the removed positions frozen; ordered tells a reliability order
  std::vector<uint8_t> make_mask(unsigned n, unsigned k, unsigned e, bool puncture, bool* ordered) {
    const unsigned length = 1u << n;
    const double design_db = double(pick(0, 12)) / 2.0 - 1.0;
    std::vector<uint8_t> frozen = rate_matched_mask(int(n), int(k), int(e), puncture, design_db);
    const unsigned first = puncture ? length - e : 0;
    std::vector<unsigned> kept;
    for (unsigned i = first; i < first + e; ++i) kept.push_back(i);
    const unsigned kind = pick(0, 9);
    *ordered = kind < 5 || k == e;
    if (*ordered) return frozen;
    if (kind < 7) {
      // reliability order with a few swaps
      const unsigned swaps = pick(1, 4);
      for (unsigned s = 0; s < swaps * 8; ++s) {
        const unsigned a = kept[rng() % kept.size()], b = kept[rng() % kept.size()];
        std::swap(frozen[a], frozen[b]);
      }
      return frozen;
    }
    if (kind < 9) {
      std::shuffle(kept.begin(), kept.end(), rng);
      std::fill(frozen.begin(), frozen.end(), 1);
      for (unsigned i = 0; i < k; ++i) frozen[kept[i]] = 0;
      return frozen;
    }
    // runs of frozen and information bits
    std::fill(frozen.begin(), frozen.end(), 1);
    const unsigned period = 1u << pick(1, std::min(n, 5u));
    std::vector<unsigned> info;
    for (unsigned i : kept)
      if ((i & (period - 1)) != 0) info.push_back(i);
    std::shuffle(info.begin(), info.end(), rng);
    unsigned placed = 0;
    for (unsigned i = 0; i < info.size() && placed < k; ++i, ++placed) frozen[info[i]] = 0;
    for (unsigned i : kept)
      if (placed < k && frozen[i]) {
        frozen[i] = 0;
        ++placed;
      }
    return frozen;
  }

  struct Code {
    unsigned n = 5;
    unsigned e = 32;
    bool puncture = false;
    bool ordered = false;
    std::vector<uint8_t> frozen;
  };

  Code make_code(unsigned n = 0) {
    Code code;
    code.n = n ? n : pick_n();
    const unsigned length = 1u << code.n;
    const unsigned roll = pick(0, 99);
    if (roll >= 60) {
      code.puncture = roll >= 80;
      code.e = pick(length / 2, length - 1);
      if (!code.puncture && chance(60)) code.e |= 1;
    } else {
      code.e = length;
    }
    unsigned k = pick(1, code.e);
    const unsigned special = pick(0, 19);
    if (special == 0) k = 1;
    if (special == 1) k = std::min(code.e, length - 1);
    if (special == 2) k = code.e;
    code.frozen = make_mask(code.n, k, code.e, code.puncture, &code.ordered);
    return code;
  }

  // adaptive jobs need a CRC, so with_crc forces one where the weight allows
  void fill_crc(Descriptor& d, unsigned weight, bool with_crc = false) {
    const bool crc = weight > 1 && (with_crc || chance(70));
    d.crc_len = crc ? uint8_t(pick(1, std::min(24u, weight - 1))) : 0;
    d.crc_poly = pick_poly(d.crc_len);
    d.crc_init = pick_init(d.crc_len);
  }

  // Chase on a decode job with a CRC, with fewer patterns where attempts are long. A job aimed at
  // a passing pattern needs two patterns at least, and one aimed at the patterns takes all it may.
  void add_chase(Descriptor& d, unsigned list_size, Aim aim = Aim::any) {
    if (d.crc_len == 0 || d.n_log2 > 13 || aim == Aim::retry || aim == Aim::phase || (aim == Aim::any && !chance(30)))
      return;
    const unsigned t = pick(aim == Aim::patterns ? std::min(3u, unsigned(d.e)) : 1, std::min(6u, unsigned(d.e)));
    const bool short_attempts = d.n_log2 <= 8 && list_size <= 2;
    const unsigned longest = list_size >= 16 ? (d.n_log2 <= 8 ? 8u : 2u) : d.n_log2 <= 11 ? 8u : 3u;
    const unsigned most = short_attempts ? 1u << t : std::min(1u << t, longest);
    const unsigned fewest = aim == Aim::pass ? std::min(2u, most) : 1;
    const unsigned p = aim == Aim::patterns || chance(40) ? most : pick(fewest, most);
    d.flags |= chase_flags(int(t), int(p));
  }

  // the CRC of the payload that the decoder reads from a codeword, against the CRC bits it reads
  uint32_t crc_syndrome(const std::vector<uint8_t>& codeword, const std::vector<int>& positions, const Descriptor& d) {
    const size_t payload_len = positions.size() - d.crc_len;
    std::vector<uint8_t> payload(payload_len);
    for (size_t j = 0; j < payload_len; ++j) payload[j] = codeword[size_t(positions[j])];
    uint32_t carried = 0;
    for (size_t j = payload_len; j < positions.size(); ++j) carried = carried << 1 | codeword[size_t(positions[j])];
    return crc(payload, d.crc_len, d.crc_poly, d.crc_init) ^ carried;
  }

  // A codeword whose information bits pass the CRC. On a mask that is not domination contiguous the
  // encoder does not leave its input in the information bits, so the codeword is corrected by a sum
  // of random codewords. The syndrome is affine in the codeword, so the sum is found by elimination
  // on the syndromes of the codewords added.
  std::vector<uint8_t> crc_codeword(const std::vector<uint8_t>& frozen, const Descriptor& d,
                                    std::vector<uint8_t> codeword) {
    const std::vector<int> positions = info_positions(frozen);
    const uint32_t offset = crc_syndrome(std::vector<uint8_t>(frozen.size(), 0), positions, d);
    std::vector<std::pair<uint32_t, std::vector<uint8_t>>> basis(32);
    for (unsigned added = 0; added < 4u * d.crc_len + 32; ++added) {
      uint32_t target = crc_syndrome(codeword, positions, d);
      for (int bit = 31; bit >= 0 && target; --bit) {
        if (!((target >> bit) & 1) || basis[size_t(bit)].first == 0) continue;
        target ^= basis[size_t(bit)].first;
        for (size_t i = 0; i < codeword.size(); ++i) codeword[i] ^= basis[size_t(bit)].second[i];
      }
      if (target == 0) return codeword;

      std::vector<uint8_t> other = encode_codeword(random_bits(positions.size(), rng), frozen);
      uint32_t syndrome = crc_syndrome(other, positions, d) ^ offset;
      for (int bit = 31; bit >= 0 && syndrome; --bit) {
        if (!((syndrome >> bit) & 1)) continue;
        if (basis[size_t(bit)].first == 0) {
          basis[size_t(bit)] = {syndrome, other};
          break;
        }
        syndrome ^= basis[size_t(bit)].first;
        for (size_t i = 0; i < other.size(); ++i) other[i] ^= basis[size_t(bit)].second[i];
      }
    }
    return codeword;
  }

  // A frame that fails only where the ranking looks. T transmitted positions get magnitudes below
  // every other one, so they are q_0 to q_T-1 by the model's ranking, and the signs of the ranked
  // positions that pattern j inverts are wrong. Pattern j therefore sees every sign right but for
  // the given number of further errors.
  std::vector<uint8_t> chase_frame(unsigned n, unsigned e, bool puncture, const Descriptor& d,
                                   const std::vector<uint8_t>& codeword, unsigned j, unsigned errors = 0) {
    const unsigned length = 1u << n;
    const unsigned first = puncture ? length - e : 0;
    const unsigned t = unsigned(chase_t(d));
    const int low = int(pick(4, 20));
    const unsigned spread = chance(50) ? 4 : 40;
    std::vector<int8_t> llrs(length);
    for (unsigned i = 0; i < length; ++i) {
      const int magnitude = std::min(127, low + 1 + int(pick(0, spread)));
      llrs[i] = int8_t(codeword[i] ? -magnitude : magnitude);
    }
    std::vector<unsigned> kept;
    for (unsigned i = first; i < first + e; ++i) kept.push_back(i);
    std::shuffle(kept.begin(), kept.end(), rng);
    for (unsigned b = 0; b < t; ++b) {
      const int magnitude = int(pick(unsigned(std::max(1, low - 3)), unsigned(low)));
      llrs[kept[b]] = int8_t(codeword[kept[b]] ? -magnitude : magnitude);
    }

    // wrong signs just above the ranked magnitudes, which a wide list corrects only with the ranked
    // positions made certain
    for (unsigned b = t; b < std::min<size_t>(t + errors, kept.size()); ++b) {
      const int magnitude = low + 1 + int(pick(0, 1));
      llrs[kept[b]] = int8_t(codeword[kept[b]] ? magnitude : -magnitude);
    }

    const std::vector<uint8_t> sent = transmitted(llrs, int(e), puncture);
    const std::vector<int8_t> channel =
        front_end(std::vector<int8_t>(sent.begin(), sent.end()), int(n), int(e), puncture);
    const std::vector<int> ranked = chase_rank(channel, int(n), int(e), puncture, int(t));
    for (unsigned b = 0; b < t; ++b)
      if ((j >> b) & 1) llrs[size_t(ranked[b])] = int8_t(-llrs[size_t(ranked[b])]);
    return transmitted(llrs, int(e), puncture);
  }

  // K off the mask weight, fields still valid
  bool differing_k(Descriptor& d, unsigned weight) {
    if (weight + 1 <= d.e && chance(50)) {
      d.k = uint16_t(weight + 1);
      return true;
    }
    if (weight >= 2 && weight - 1 > d.crc_len) {
      d.k = uint16_t(weight - 1);
      return true;
    }
    return false;
  }

  // llr bytes of one transmission of a codeword; noisy is the share of AWGN frames in percent
  std::vector<uint8_t> transmission(const std::vector<uint8_t>& codeword, unsigned e, bool puncture, double rate,
                                    unsigned noisy, bool* clean) {
    const unsigned length = unsigned(codeword.size());
    std::vector<int8_t> llrs(length);
    *clean = false;
    const unsigned kind = pick(0, 99);
    if (kind < noisy) {
      llrs = awgn(codeword, double(pick(0, 14)) / 2.0 - 1.0, rate, rng());
    } else if (kind < noisy + (100 - noisy) / 3) {
      for (unsigned i = 0; i < length; ++i) {
        const bool negative = (codeword[i] != 0) != (rng() % 48 == 0);
        llrs[i] = int8_t(negative ? (chance(50) ? -128 : -127) : 127);
      }
    } else {
      llrs = noiseless(codeword, rng, int(pick(1, 127)));
      *clean = true;
    }
    return transmitted(llrs, int(e), puncture);
  }

  // a frame of random bytes, or one transmission of a random payload
  std::vector<uint8_t> frame(const Code& code, const Descriptor& d, unsigned weight, unsigned noisy, Job* job) {
    if (chance(12)) {
      std::vector<uint8_t> input(code.e);
      for (auto& byte : input) byte = uint8_t(rng());
      return input;
    }
    const unsigned crc_len = std::min<unsigned>(d.crc_len, weight - 1);
    job->payload = random_bits(weight - crc_len, rng);
    job->codeword = encode_codeword(attach_crc(job->payload, int(crc_len), d.crc_poly, d.crc_init), code.frozen);
    const double rate = double(weight - crc_len) / code.e;
    return transmission(job->codeword, code.e, code.puncture, rate, noisy, &job->noiseless);
  }
};

inline AxiMemConfig traffic_memory(uint64_t seed) {
  std::mt19937_64 rng(seed);
  AxiMemConfig config = AxiMemConfig::stress();
  config.ar_ready_pct = 20 + unsigned(rng() % 81);
  config.aw_ready_pct = 20 + unsigned(rng() % 81);
  config.w_ready_pct = 15 + unsigned(rng() % 86);
  config.r_valid_pct = 30 + unsigned(rng() % 71);
  config.b_valid_pct = 30 + unsigned(rng() % 71);
  config.rd_lat_max = 10 + unsigned(rng() % 90);
  config.wr_lat_max = 10 + unsigned(rng() % 60);
  return config;
}

}  // namespace pcp

#endif
