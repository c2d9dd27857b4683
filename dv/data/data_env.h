#ifndef PCP_DATA_ENV_H
#define PCP_DATA_ENV_H

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "top_env.h"

namespace pcp {

// design Eb/N0 of the test codes and the Eb/N0 of their frames, near FER 1e-2 at L = 1
struct TestCode {
  int n_log2;
  int k;
  double design_db;
  double frame_db;
};

constexpr TestCode kTestCodes[] = {
    {10, 512, 2.5, 2.5},    {10, 860, 4.0, 4.0},     {11, 1723, 4.25, 4.25},
    {14, 14746, 4.25, 4.5}, {15, 27568, 4.25, 4.25}, {15, 29492, 4.5, 4.75},
};

constexpr double kLlrScale = 8.0;

struct JobInfo {
  bool decode = true;
  uint64_t bound = 0;
  uint64_t start_cycle = 0;
  unsigned info_bits = 0;
  std::string what;
};

inline std::vector<uint8_t> random_bits(size_t count, std::mt19937_64& rng) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = rng() & 1;
  return bits;
}

// mask with the removed positions frozen first, then the least reliable of the rest
inline std::vector<uint8_t> rate_matched_mask(int n, int k, int e, bool puncture, double design_db) {
  const int length = 1 << n;
  const std::vector<double> z = bhattacharyya_log(n, design_db, double(k) / length);
  std::vector<int> order(length);
  for (int i = 0; i < length; ++i) order[i] = i;
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return z[a] > z[b]; });
  std::vector<uint8_t> frozen(length, 0);
  for (int i = 0; i < length - e; ++i) frozen[puncture ? i : length - 1 - i] = 1;
  int count = length - e;
  for (int i : order) {
    if (count >= length - k) break;
    if (!frozen[i]) {
      frozen[i] = 1;
      ++count;
    }
  }
  return frozen;
}

inline std::vector<int8_t> as_llrs(const std::vector<uint8_t>& bytes) {
  return std::vector<int8_t>(bytes.begin(), bytes.end());
}

inline std::vector<uint8_t> as_bytes(const std::vector<int8_t>& llrs) {
  return std::vector<uint8_t>(llrs.begin(), llrs.end());
}

// llr bytes of the transmitted positions
inline std::vector<uint8_t> transmitted(const std::vector<int8_t>& llrs, int e, bool puncture) {
  const size_t first = puncture ? llrs.size() - e : 0;
  return std::vector<uint8_t>(llrs.begin() + first, llrs.begin() + first + e);
}

inline std::vector<int8_t> noiseless(const std::vector<uint8_t>& codeword, std::mt19937_64& rng, int max_magnitude = 127) {
  std::vector<int8_t> llrs(codeword.size());
  for (size_t i = 0; i < codeword.size(); ++i) {
    const int magnitude = 1 + int(rng() % max_magnitude);
    llrs[i] = int8_t(codeword[i] ? -magnitude : magnitude);
  }
  return llrs;
}

inline std::vector<int8_t> awgn(const std::vector<uint8_t>& codeword, double ebn0_db, double rate, uint64_t seed) {
  Rng noise(seed);
  return quantize(bpsk_awgn(codeword, ebn0_db, rate, noise), kLlrScale);
}

// cover points of the test plan; every one must be hit by a run of the whole data suite
inline std::map<std::string, unsigned>& cover_counts() { return tallies(); }

inline void cover(const std::string& point) { ++cover_counts()[point]; }

inline std::vector<std::string> cover_points() {
  std::vector<std::string> points;
  for (int n = 5; n <= 15; ++n) {
    points.push_back("decode OK at N=" + std::to_string(1 << n));
    points.push_back("encode OK at N=" + std::to_string(1 << n));
  }
  for (int code = 0; code <= 6; ++code) points.push_back("record code " + std::to_string(code));
  for (const char* root : {"internal", "rate-1", "REP", "SPC"}) points.push_back(std::string("root ") + root);
  for (int slots = 1; slots <= 4; ++slots) points.push_back("profile of " + std::to_string(slots) + " slots");
  for (int crc_len = 0; crc_len <= 24; ++crc_len) points.push_back("encode CRC length " + std::to_string(crc_len));
  for (const char* point :
       {"decode shortened odd E", "decode punctured", "encode shortened odd E", "encode punctured",
        "decode CRC_OK set", "decode CRC_OK clear with CRC", "decode OUT_CODEWORD", "decode saturated input",
        "decode INVALID", "decode INVALID K against the mask", "decode DMA_ERROR", "decode ABORTED",
        "encode INVALID", "decode input scatter list", "decode output scatter list", "encode input scatter list",
        "encode output scatter list", "cache hit", "cache miss", "cache replacement", "flush while pinned",
        "flush during compile", "N changes between queued jobs"})
    points.push_back(point);
  for (int list_size : {2, 4, 8}) points.push_back("list decode OK at L=" + std::to_string(list_size));
  for (const char* point : {"list decode CRC_OK set", "list decode CRC_OK clear with CRC", "list decode ABORTED"})
    points.push_back(point);
  for (int list_size : {16, 32}) {
    points.push_back("list decode OK at L=" + std::to_string(list_size));
    points.push_back("Chase pattern passed at L=" + std::to_string(list_size));
  }
  points.push_back("list decode ABORTED at L=32");
  for (int list_size : {1, 2, 4, 8}) points.push_back("Chase pattern passed at L=" + std::to_string(list_size));
  for (const char* point : {"Chase pattern passed after the adaptive retry", "Chase every pattern failed",
                            "Chase ABORTED during its patterns"})
    points.push_back(point);
  return points;
}

class DataEnv : public Env {
 public:
  std::map<uint32_t, JobInfo> info;
  std::map<uint32_t, unsigned> n_of_tag;
  std::map<uint32_t, unsigned> crc_of_tag;
  std::map<uint32_t, unsigned> list_of_tag;
  std::map<std::vector<uint8_t>, uint16_t> profiles;
  size_t records_seen = 0;
  uint32_t next_tag = 0x0D000000;
  bool auto_profile = true;
  uint8_t last_queued_n = 0;
  DecodeJob last_decode;
  EncodeJob last_encode;
  uint64_t last_out_addr = 0;
  uint64_t last_mask_addr = 0;
  uint64_t last_in_addr = 0;
  std::vector<std::pair<uint64_t, size_t>> last_out_pieces;

  std::vector<uint8_t> output_of(const std::vector<std::pair<uint64_t, size_t>>& pieces) {
    std::vector<uint8_t> bytes;
    for (auto& piece : pieces) {
      const std::vector<uint8_t> part = mem.bytes(piece.first, piece.second);
      bytes.insert(bytes.end(), part.begin(), part.end());
    }
    return bytes;
  }

  // one profile ID per distinct mask and length, as the software rule of the specification asks
  uint16_t profile_for(const std::vector<uint8_t>& frozen) {
    auto it = profiles.find(frozen);
    if (it != profiles.end()) return it->second;
    const uint16_t id = uint16_t(0x100 + profiles.size());
    profiles[frozen] = id;
    return id;
  }

  explicit DataEnv(const AxiMemConfig& config = AxiMemConfig::stress(), uint64_t watchdog = 20000000)
      : Env(config, watchdog) {}

  // a decode job of explicit input bytes; the model gives the record and the output
  uint16_t decode(const std::vector<uint8_t>& frozen, Descriptor d, const std::vector<uint8_t>& input,
                  bool ring_doorbell = true, const std::string& what = "", bool either_ok_or_aborted = false) {
    make_room(true);
    d.tag = next_tag++;
    if (auto_profile) d.profile_id = profile_for(frozen);
    const std::vector<uint8_t> mask = pack_bits(frozen);
    d.mask_addr = place(mask, mask.size(), false, 1);
    d.in_addr = place(input, input.size(), d.flags & PCP_FLAG_IN_SG, 3);
    last_mask_addr = d.mask_addr;
    last_in_addr = d.in_addr;
    const DecodeJob job = decode_job(d, 0, mask, input, {}, build());
    last_decode = job;
    if (!job.records.empty()) {
      for (uint8_t code : job.records) cover("record code " + std::to_string(code));
      static const char* roots[] = {"internal", "rate-0", "rate-1", "REP", "SPC", "REP-SPC", "leaf IF"};
      cover(std::string("root ") + roots[job.records[0] % 7]);
      cover("profile of " + std::to_string((job.records.size() + 8191) / 8192) + " slots");
    }
    if (job.record.status == ST_OK && d.e < (1u << d.n_log2)) {
      if (d.flags & PCP_FLAG_PUNCTURE) cover("decode punctured");
      if (!(d.flags & PCP_FLAG_PUNCTURE) && (d.e & 1)) cover("decode shortened odd E");
    }
    if (job.record.status == ST_INVALID && job.reads_mask) cover("decode INVALID K against the mask");
    if (job.record.status == ST_OK && (d.flags & PCP_FLAG_OUT_CODEWORD)) cover("decode OUT_CODEWORD");
    if (job.record.status == ST_OK && (d.flags & PCP_FLAG_IN_SG)) cover("decode input scatter list");
    if (job.record.status == ST_OK && (d.flags & PCP_FLAG_OUT_SG)) cover("decode output scatter list");
    if (job.record.status == ST_OK) {
      bool saturated = !input.empty();
      for (uint8_t byte : input) saturated = saturated && (byte == 0x7F || byte == 0x80 || byte == 0x81);
      if (saturated) cover("decode saturated input");
    }
    if (!dec_expect.empty() && last_queued_n != 0 && last_queued_n != d.n_log2) cover("N changes between queued jobs");
    last_queued_n = d.n_log2;
    if (!job.modelled) fatal("%s: the model does not cover this job", what.c_str());
    Expect e;
    e.record = job.record;
    e.output = job.output;
    e.bound = job.bound;
    e.status_either_ok_or_aborted = either_ok_or_aborted;
    const size_t out_len = job.record.status == ST_OK ? job.output.size() : 16;
    d.out_addr = place({}, out_len, d.flags & PCP_FLAG_OUT_SG, 3, &e.out);
    last_out_addr = d.out_addr;
    last_out_pieces = e.out;
    e.check_output = job.record.status == ST_OK;
    n_of_tag[d.tag] = 1u << d.n_log2;
    crc_of_tag[d.tag] = d.crc_len;
    list_of_tag[d.tag] = d.list_size;
    JobInfo& j = info[d.tag];
    j.decode = true;
    j.bound = job.bound;
    j.info_bits = d.k - d.crc_len;
    j.what = what;
    j.start_cycle = tb.cycle();
    const uint16_t index = put(true, d, e);
    if (ring_doorbell) doorbell(true);
    return index;
  }

  // an encode job of explicit payload bits
  uint16_t encode(const std::vector<uint8_t>& frozen, Descriptor d, const std::vector<uint8_t>& payload_bits,
                  bool ring_doorbell = true, const std::string& what = "") {
    make_room(false);
    d.tag = next_tag++;
    const std::vector<uint8_t> mask = pack_bits(frozen);
    const std::vector<uint8_t> payload = pack_bits(payload_bits);
    d.mask_addr = place(mask, mask.size(), false, 1);
    d.in_addr = place(payload, payload.size(), d.flags & PCP_FLAG_IN_SG, 3);
    last_mask_addr = d.mask_addr;
    last_in_addr = d.in_addr;
    const EncodeJob job = encode_job(d, 0, mask, payload, build());
    last_encode = job;
    if (job.record.status == ST_OK) {
      cover("encode CRC length " + std::to_string(d.crc_len));
      if (d.e < (1u << d.n_log2) && (d.flags & PCP_FLAG_PUNCTURE)) cover("encode punctured");
      if (d.e < (1u << d.n_log2) && !(d.flags & PCP_FLAG_PUNCTURE) && (d.e & 1)) cover("encode shortened odd E");
      if (d.flags & PCP_FLAG_IN_SG) cover("encode input scatter list");
      if (d.flags & PCP_FLAG_OUT_SG) cover("encode output scatter list");
    }
    Expect e;
    e.record = job.record;
    e.output = job.output;
    const size_t out_len = job.record.status == ST_OK ? job.output.size() : 16;
    d.out_addr = place({}, out_len, d.flags & PCP_FLAG_OUT_SG, 3, &e.out);
    last_out_addr = d.out_addr;
    last_out_pieces = e.out;
    e.check_output = job.record.status == ST_OK;
    n_of_tag[d.tag] = 1u << d.n_log2;
    crc_of_tag[d.tag] = d.crc_len;
    JobInfo& j = info[d.tag];
    j.decode = false;
    j.what = what;
    j.start_cycle = tb.cycle();
    const uint16_t index = put(false, d, e);
    if (ring_doorbell) doorbell(false);
    return index;
  }

  // checks the records collected so far against the timing rules of the specification
  void check_cycles() {
    for (; records_seen < records.size(); ++records_seen) {
      const Completion& c = records[records_seen].c;
      const char* kind = c.type ? "encode" : "decode";
      if (c.status == ST_OK) cover(std::string(kind) + " OK at N=" + std::to_string(n_of_tag[c.tag]));
      if (c.status != ST_OK) cover(std::string(kind) + " " + status_name(c.status));
      if (c.type == 0 && c.status == ST_OK && (c.flags & 1)) cover("decode CRC_OK set");
      if (c.type == 0 && c.status == ST_OK && !(c.flags & 1) && crc_of_tag[c.tag]) cover("decode CRC_OK clear with CRC");
      const unsigned list_size = c.type == 0 ? list_of_tag[c.tag] : 0;
      if (list_size > 1 && c.status == ST_OK) {
        cover("list decode OK at L=" + std::to_string(list_size));
        if (c.flags & 1) cover("list decode CRC_OK set");
        if (!(c.flags & 1) && crc_of_tag[c.tag]) cover("list decode CRC_OK clear with CRC");
      }
      if (list_size > 1 && c.status == ST_ABORTED) cover("list decode ABORTED");
      if (list_size == 32 && c.status == ST_ABORTED) cover("list decode ABORTED at L=32");
      if (c.type == 0 && c.status == ST_OK && (c.chase & PCP_CPL_CHASE_PASSED)) {
        cover("Chase pattern passed at L=" + std::to_string(c.list_used));
        const unsigned patterns = (c.chase & PCP_CPL_CHASE_PATTERN_MASK) + 1u;
        if (c.attempts == patterns + 2u) cover("Chase pattern passed after the adaptive retry");
      }
      if (c.type == 0 && c.status == ST_OK && c.chase == PCP_CPL_CHASE_RAN) cover("Chase every pattern failed");
      if (c.type == 0 && c.status == ST_ABORTED && (c.chase & PCP_CPL_CHASE_RAN)) cover("Chase ABORTED during its patterns");
      note("%s record tag %08x: %s", kind, c.tag, status_name(c.status).c_str());
      auto it = info.find(c.tag);
      if (it == info.end() || c.status != ST_OK) continue;
      const JobInfo& j = it->second;
      const uint64_t elapsed = tb.cycle() - j.start_cycle;
      if (j.decode) {
        check(uint64_t(c.cycles) + c.select_cycles <= elapsed,
              "%s (tag %08x): CYCLES %u plus SELECT_CYCLES %u exceed the %llu cycles since its doorbell",
              j.what.c_str(), c.tag, c.cycles, c.select_cycles, (unsigned long long)elapsed);
        note("%s: decode cycles %u, bound %llu, ratio %.3f, select %u", j.what.c_str(), c.cycles,
             (unsigned long long)j.bound, double(c.cycles) / double(j.bound), c.select_cycles);
      } else {
        check(c.cycles <= elapsed, "%s (tag %08x): encode CYCLES %u exceed the %llu cycles since its doorbell",
              j.what.c_str(), c.tag, c.cycles, (unsigned long long)elapsed);
      }
    }
  }

  const Completion* record_of(uint32_t tag) const {
    for (const CplRecord& r : records)
      if (r.c.tag == tag) return &r.c;
    return nullptr;
  }

  // software keeps no more jobs in a ring than it holds entries
  void make_room(bool decode_ring) {
    const std::deque<Expect>& queue = decode_ring ? dec_expect : enc_expect;
    const unsigned size = (decode_ring ? dec : enc).size();
    const uint64_t end = tb.cycle() + 8000000;
    if (queue.size() >= size) doorbell(decode_ring);
    while (queue.size() >= size) {
      if (tb.cycle() > end) fatal("no room in the %s ring after 8000000 cycles", decode_ring ? "decode" : "encode");
      drain();
      tb.step(16);
    }
  }

  // waits until every queued job has its record; a timeout names the jobs still outstanding
  void finish(uint64_t limit = 8000000) {
    const uint64_t end = tb.cycle() + limit;
    unsigned got = 0;
    const unsigned count = unsigned(dec_expect.size() + enc_expect.size());
    while (!dec_expect.empty() || !enc_expect.empty()) {
      if (tb.cycle() > end) {
        std::string pending;
        for (const auto* queue : {&dec_expect, &enc_expect}) {
          for (const Expect& e : *queue) {
            auto it = info.find(e.record.tag);
            pending += "\n      " + std::string(e.decode ? "decode" : "encode") + " index " + std::to_string(e.index) +
                       " " + (it == info.end() ? std::string("") : it->second.what);
          }
        }
        fatal("%u of %u completion records after %llu cycles (CPL_PROD %u, DEC_CONS %u, ENC_CONS %u), waiting for:%s",
              got, count, (unsigned long long)limit, rd_ring(cpl, PCP_RING_PROD), rd_ring(dec, PCP_RING_CONS),
              rd_ring(enc, PCP_RING_CONS), pending.c_str());
      }
      got += drain();
      if (!dec_expect.empty() || !enc_expect.empty()) tb.step(16);
    }
    check_cycles();
  }
};

constexpr uint64_t kLimit = 8000000;

struct Frame {
  std::vector<uint8_t> payload;
  std::vector<uint8_t> codeword;
};

inline Descriptor code_desc(int n, int k, int e, int crc_len = 0, uint16_t flags = 0, int list_size = 1) {
  static const uint32_t polys[25] = {0,     0x1,    0x3,    0x3,     0x3,      0x15,     0x21,     0x09,    0x07,
                                     0x119, 0x233,  0x621,  0x80F,   0x1CF5,   0x202F,   0x4599,   0x1021,  0x1685B,
                                     0x23979, 0x6FB57, 0x8810, 0x102899, 0x308FD3, 0x540DF0, 0x864CFB};
  Descriptor d;
  d.n_log2 = uint8_t(n);
  d.list_size = uint8_t(list_size);
  d.k = uint16_t(k);
  d.e = uint16_t(e);
  d.crc_len = uint8_t(crc_len);
  d.crc_poly = polys[crc_len];
  d.crc_init = crc_len ? 0x5A5A5Au & ((1u << crc_len) - 1) : 0;
  d.flags = flags;
  return d;
}

// one frame through the block; noiseless when ebn0_db is below zero
inline Frame decode_frame(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, double ebn0_db,
                          const std::string& what, bool doorbell = true, bool either_ok_or_aborted = false) {
  Frame f;
  f.payload = random_bits(d.k - d.crc_len, env.rng);
  f.codeword = encode_codeword(attach_crc(f.payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
  const double rate = double(d.k - d.crc_len) / d.e;
  const std::vector<int8_t> llrs = ebn0_db < 0 ? noiseless(f.codeword, env.rng) : awgn(f.codeword, ebn0_db, rate, env.rng());
  env.decode(frozen, d, transmitted(llrs, d.e, d.flags & PCP_FLAG_PUNCTURE), doorbell, what, either_ok_or_aborted);
  if (ebn0_db < 0 && env.last_decode.record.status == ST_OK) {
    check(env.last_decode.codeword == f.codeword, "%s: the model does not decode its noiseless frame", what.c_str());
    const std::vector<uint8_t> info = attach_crc(f.payload, d.crc_len, d.crc_poly, d.crc_init);
    const std::vector<int> positions = info_positions(frozen);
    bool systematic = true;
    for (size_t j = 0; j < positions.size(); ++j) systematic = systematic && f.codeword[positions[j]] == info[j];
    if (systematic && !(d.flags & PCP_FLAG_OUT_CODEWORD))
      check(env.last_decode.output == pack_bits(f.payload), "%s: the model does not return the payload",
            what.c_str());
  }
  return f;
}

inline std::string name(const char* prefix, const Descriptor& d) {
  char text[96];
  std::snprintf(text, sizeof text, "%s (%u, %u) E=%u C=%u flags %x", prefix, 1u << d.n_log2, d.k, d.e, d.crc_len,
                d.flags);
  if (d.list_size > 1) return text + std::string(" L=") + std::to_string(d.list_size);
  return text;
}

// the re-encoded estimate has zero frozen bits
inline void check_codeword(const std::vector<uint8_t>& bytes, const std::vector<uint8_t>& frozen, const std::string& what) {
  const std::vector<uint8_t> estimate = unpack_bits(bytes, frozen.size());
  const std::vector<uint8_t> u = polar_transform(estimate);
  size_t wrong = 0;
  for (size_t i = 0; i < frozen.size(); ++i) wrong += (frozen[i] && u[i]) ? 1 : 0;
  check(wrong == 0, "%s: re-encoding the codeword output gives %zu nonzero frozen bits", what.c_str(), wrong);
}

}  // namespace pcp

#endif
