#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vpcp_dec_core.h"
#include "pcp_model.h"
#include "port_bits.h"
#include "verilated.h"

#ifndef PCP_LANES
#define PCP_LANES 64
#endif
#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace {

constexpr int kLanes = PCP_LANES;
constexpr int kNMaxLog2 = PCP_N_MAX_LOG2;
constexpr int kNMinLog2 = 5;
constexpr int kChW = 6;
constexpr int kSlots = 4;
constexpr int kSlotWords = 512;
constexpr int kCwLat = 3;
constexpr uint8_t kStOk = 0;
constexpr uint8_t kStInvalid = 1;
constexpr uint8_t kStAborted = 5;
// cycles from the first cycle of an abort to the aborted token at the core's output
constexpr int64_t kAbortLatency = 16;

using pcp::get_bits;
using pcp::put_bits;

// field offsets of dec_token_t in pcp_pkg, counted from the least significant bit; list sizes
// and path counts are LIST_W bits
constexpr int kListW = 6;
struct TokenLayout {
  int decode_cycles = 32, chase = 64, attempts = 72, list_used = 79, buf_id = list_used + kListW + 2,
      buf_valid = buf_id + 1, prof_count = buf_id + 2, prof_order = prof_count + 3, prof_pinned = prof_order + 8,
      status = prof_pinned + 4;
  int job = status + 8;
  int list_size = job + 272, flags = list_size + kListW, adaptive = flags, chase_t = flags + 7, chase_p = flags + 10,
      crc_len = flags + 64, n_log2 = crc_len + 37, tag = n_log2 + 4, id = tag + 48;
  int frames = id + 3;
  int paths = frames + 5;
  int crc_pass = paths + kListW;
  int width = crc_pass + 32;
};
constexpr TokenLayout kTok;
constexpr int kAttemptsW = 7;

// chase_tag_t {en, t, j} and the ranked positions of both buffers, rank 0 in the low bits
constexpr int kChaseT = 6;
constexpr uint32_t kTagEn = 1u << 9;
constexpr int kTagTShift = 6;

// one decode attempt: its list size, its pattern, and the model's paths by rank
struct Attempt {
  int list = 1;
  int pattern = -1;
  std::vector<std::vector<uint8_t>> ranks;
  std::vector<uint32_t> metrics;
  uint64_t bound = 0;
};

struct Job {
  std::string name;
  int n = 0;
  int list = 1;
  int frames = 1;  // F of a packed job
  uint32_t tag = 0;
  int id = 0;
  int buf = 0;
  uint8_t status = kStOk;
  int order[kSlots] = {0, 1, 2, 3};
  std::vector<uint8_t> records;
  std::vector<uint64_t> record_words;
  std::vector<int8_t> channel;
  std::vector<uint8_t> expect;
  std::vector<std::vector<uint8_t>> ranks;  // codeword of every surviving path of the last attempt, by rank
  uint64_t table_bound = 0;
  uint64_t model_bound = 0;
  int abort_after = -1;     // cycles after the core takes the job
  bool abort_early = false; // aborted while it waits at the core's input
  int read_delay = 0;       // cycles between the hand-off and the first codeword read
  bool solo = true;         // no interlock stall expected
  // the attempts that the selector model starts, in order
  bool adaptive = false;
  int crc_len = 0;
  int chase_t = 0;
  int chase_p = 1;
  std::vector<int> ranked;      // the front end's ranked positions of the job's buffer
  std::vector<Attempt> attempts;
  bool early_decision = false;  // decided at the hand-off, before the codeword reads
  int abort_between = -1;       // aborted after this attempt, before the decision to go on
  int abort_in = -1;            // aborted in this attempt,
  int abort_in_after = 0;       // this many cycles after it starts
};

struct Result {
  bool seen = false;
  bool ok = true;
  uint8_t status = 0;
  uint32_t cycles = 0;
  int64_t abort_at = -1;
  int64_t out_at = -1;
  uint32_t prev_cycles = 0;  // decode cycles on the token of the attempt before
};

// the bound of the decoder specification, as the reference model computes it
uint64_t table_bound(const std::vector<uint8_t>& records, int n, int list) {
  return list == 1 ? pcp::bound_l1(records, n, kLanes) : pcp::bound_list(records, n, kLanes, list);
}

// the core holds a job after its attempt k while the adaptive retry or a pattern can follow
bool waits_after(const Job& job, int k) {
  int patterns = 0;
  for (int i = 0; i <= k; ++i) patterns += job.attempts[size_t(i)].pattern >= 0;
  const bool adaptive_left = job.adaptive && k == 0;
  const bool pattern_left = job.chase_t > 0 && job.crc_len > 0 && patterns < job.chase_p;
  return adaptive_left || pattern_left;
}

// the record byte 0x09 as the core leaves it after attempt k: RAN and the last pattern started
uint32_t chase_byte(const Job& job, int k) {
  uint32_t byte = 0;
  for (int i = 0; i <= k; ++i) {
    if (job.attempts[size_t(i)].pattern >= 0) byte = 0x80u | uint32_t(job.attempts[size_t(i)].pattern);
  }
  return byte;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vpcp_dec_core>(ctx_.get());
    reset();
  }

  pcp::Rng& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->job_valid_i = 0;
    dut_->job_ready_i = 0;
    dut_->abort_i = 0;
    dut_->cw_rd_en_i = 0;
    dut_->cw_rd_addr_i = 0;
    dut_->cw_rd_rank_i = 0;
    dut_->sel_release_i = 0;
    dut_->decide_valid_i = 0;
    dut_->decide_retry_i = 0;
    dut_->decide_tag_i = 0;
    drive_ranks();
    dut_->eval();
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_ni = 1;
    tick();
  }

  // jobs enter in order; the selector model reads every OK codeword, then releases it, and
  // decides after every attempt at which the core holds the job
  std::vector<Result> run(std::vector<Job>& jobs, uint64_t watchdog, bool stall_out, bool serial) {
    std::vector<Result> results(jobs.size());
    std::vector<int> tokens(jobs.size(), 0);
    std::vector<uint8_t> aborting(jobs.size(), 0);
    size_t next_in = 0, next_out = 0;
    std::deque<std::pair<size_t, int>> reading;  // job and attempt
    std::deque<std::pair<uint64_t, int>> pending;
    std::vector<std::vector<uint64_t>> got;
    int read_word = 0, read_rank = 0, read_wait = 0;
    int64_t taken_at = -1;
    size_t decoding = SIZE_MAX;
    // a job held by the core after its attempt held_attempt, until the decision
    size_t holding = SIZE_MAX;
    int held_attempt = -1;
    bool decide = false;
    // a further attempt from the decision that started it
    size_t attempting = SIZE_MAX;
    int attempt_index = -1;
    int64_t attempt_at = -1;
    const uint64_t limit = cycle_ + watchdog;
    const uint64_t start = cycle_;

    while (next_out < jobs.size() || !reading.empty() || holding != SIZE_MAX) {
      if (cycle_ > limit) {
        std::printf("  watchdog after %" PRIu64 " cycles, %zu of %zu jobs out\n", watchdog, next_out,
                    jobs.size());
        for (auto& r : results) r.ok = r.ok && r.seen;
        return results;
      }

      // front end: a job is offered once its channel buffer is free
      const bool offer = next_in < jobs.size() && buf_job_[jobs[next_in].buf] == nullptr &&
                         (!serial || (next_out == next_in && reading.empty() && holding == SIZE_MAX));
      dut_->job_valid_i = offer ? 1 : 0;
      if (offer) drive_token(jobs[next_in]);
      drive_ranks();

      // an abort stays raised until the job's last token, as the job tracker holds it
      if (decoding != SIZE_MAX && jobs[decoding].abort_after >= 0 &&
          int64_t(cycle_) - taken_at >= jobs[decoding].abort_after) {
        aborting[decoding] = 1;
      }
      if (offer && jobs[next_in].abort_early) aborting[next_in] = 1;
      if (holding != SIZE_MAX && jobs[holding].abort_between == held_attempt) aborting[holding] = 1;
      if (attempting != SIZE_MAX && jobs[attempting].abort_in == attempt_index &&
          int64_t(cycle_) - attempt_at >= jobs[attempting].abort_in_after) {
        aborting[attempting] = 1;
      }
      uint32_t abort = 0;
      for (size_t i = 0; i < jobs.size(); ++i) {
        if (aborting[i]) abort |= 1u << jobs[i].id;
      }
      dut_->abort_i = abort;
      if (decoding != SIZE_MAX && aborting[decoding] && results[decoding].abort_at < 0) {
        results[decoding].abort_at = int64_t(cycle_);
      }

      // selector
      dut_->job_ready_i = (!stall_out || rng_.below(4) == 0) ? 1 : 0;
      dut_->cw_rd_en_i = 0;
      dut_->sel_release_i = 0;
      if (!reading.empty()) {
        const Job& job = jobs[reading.front().first];
        const int words = cw_words(job.n);
        const int ranks = int(job.attempts[size_t(reading.front().second)].ranks.size());
        if (read_wait > 0) {
          --read_wait;
        } else if (read_rank < ranks) {
          dut_->cw_rd_en_i = 1;
          dut_->cw_rd_addr_i = read_word;
          dut_->cw_rd_rank_i = read_rank;
          pending.push_back({cycle_ + kCwLat, read_rank});
          // the release goes with the last read, the earliest the interface allows
          if (++read_word == words) {
            read_word = 0;
            if (++read_rank == ranks) dut_->sel_release_i = 1;
          }
        }
      }

      // the decision, and the tag of the attempt it starts
      const bool go_on = decide && held_attempt + 1 < int(jobs[holding].attempts.size());
      dut_->decide_valid_i = decide ? 1 : 0;
      dut_->decide_retry_i = go_on ? 1 : 0;
      dut_->decide_tag_i = go_on ? tag_of(jobs[holding], held_attempt + 1) : 0;

      dut_->clk_i = 0;
      dut_->eval();

      if (holding != SIZE_MAX) {
        if (dut_->job_ready_o) {
          results[holding].ok = false;
          std::printf("  %s: the core is ready for the next job before the decision\n", jobs[holding].name.c_str());
        }
        if (dut_->job_valid_i) ++held_back_;
      }
      const bool decided = decide && dut_->decide_ready_o;
      // a start before the release, whose partial sums must wait for it
      if (decided && go_on && !reading.empty() && reading.front().first == holding &&
          read_rank < int(jobs[holding].attempts[size_t(reading.front().second)].ranks.size())) {
        ++early_starts_;
      }

      while (!pending.empty() && pending.front().first == cycle_) {
        const size_t rank = size_t(pending.front().second);
        if (got.size() <= rank) got.resize(rank + 1);
        got[rank].push_back(get_bits(dut_->cw_rd_data_o, 0, kLanes));
        pending.pop_front();
      }
      if (!reading.empty() && pending.empty() &&
          read_rank == int(jobs[reading.front().first].attempts[size_t(reading.front().second)].ranks.size())) {
        const size_t index = reading.front().first;
        const int k = reading.front().second;
        check_codeword(jobs[index], k, got, results[index]);
        if (holding == index && held_attempt == k && !jobs[index].early_decision) decide = true;
        got.clear();
        reading.pop_front();
        read_word = 0;
        read_rank = 0;
        if (!reading.empty()) read_wait = jobs[reading.front().first].read_delay;
      }

      const bool take_in = dut_->job_valid_i && dut_->job_ready_o;
      if (dut_->job_valid_o && next_out < jobs.size() && results[next_out].out_at < 0) {
        results[next_out].out_at = int64_t(cycle_);
      }
      if (dut_->job_valid_o && dut_->job_ready_i) {
        const size_t index = next_out;
        Job& job = jobs[index];
        Result& r = results[index];
        const int k = tokens[index]++;
        const uint8_t status = uint8_t(get_bits(dut_->job_o, kTok.status, 8));
        const uint32_t cycles = uint32_t(get_bits(dut_->job_o, kTok.decode_cycles, 32));
        const bool held = status == kStOk && k < int(job.attempts.size()) && waits_after(job, k);
        const bool more = status == kStOk && k + 1 < int(job.attempts.size());
        if (more) {
          check_attempt(job, k, r, cycles);
          r.prev_cycles = cycles;
          r.out_at = -1;
        } else {
          ++next_out;
          r.seen = true;
          r.status = status;
          r.cycles = cycles;
          check_token(job, k, r);
          buf_job_[job.buf] = nullptr;
          aborting[index] = 0;
        }
        if (held) {
          holding = index;
          held_attempt = k;
          if (job.early_decision) decide = true;
        }
        if (status == kStOk) {
          if (reading.empty()) read_wait = job.read_delay;
          reading.push_back({index, k});
        }
        if (decoding == index) decoding = SIZE_MAX;
        if (attempting == index) attempting = SIZE_MAX;
      }

      tick_edge();

      if (decided) {
        if (go_on) {
          attempting = holding;
          attempt_index = held_attempt + 1;
          attempt_at = int64_t(cycle_);
          decoding = holding;
          taken_at = int64_t(cycle_);
        }
        holding = SIZE_MAX;
        decide = false;
      }

      if (take_in) {
        if (trace_) {
          std::printf("  cycle %" PRIu64 ": %s taken\n", cycle_, jobs[next_in].name.c_str());
          std::fflush(stdout);
        }
        decoding = next_in;
        taken_at = int64_t(cycle_);
        rec_job_ = &jobs[next_in];
        buf_job_[jobs[next_in].buf] = &jobs[next_in];
        ++next_in;
      }
    }
    last_run_cycles_ = cycle_ - start;
    return results;
  }

  // +trace names each job as the core takes it, so that an assertion can be placed
  void set_trace(bool on) { trace_ = on; }
  uint64_t last_run_cycles() const { return last_run_cycles_; }
  uint64_t held_back() const { return held_back_; }
  uint64_t early_starts() const { return early_starts_; }

  void write_coverage(const char* path) {
#if VM_COVERAGE
    ctx_->coveragep()->write(path);
#else
    (void)path;
#endif
  }

 private:
  static int cw_words(int n) { return std::max(1, (1 << n) / kLanes); }

  static uint32_t tag_of(const Job& job, int k) {
    const int pattern = job.attempts[size_t(k)].pattern;
    return (pattern >= 0 ? kTagEn : 0) | (uint32_t(job.chase_t) << kTagTShift) | uint32_t(std::max(pattern, 0));
  }

  void drive_token(const Job& job) {
    for (int i = 0; i < kTok.width; i += 32) put_bits(dut_->job_i, i, std::min(32, kTok.width - i), 0);
    put_bits(dut_->job_i, kTok.id, 3, job.id);
    put_bits(dut_->job_i, kTok.tag, 32, job.tag);
    put_bits(dut_->job_i, kTok.n_log2, 4, job.n);
    put_bits(dut_->job_i, kTok.list_size, kListW, job.list);
    put_bits(dut_->job_i, kTok.frames, 5, job.frames - 1);
    put_bits(dut_->job_i, kTok.adaptive, 1, job.adaptive ? 1 : 0);
    put_bits(dut_->job_i, kTok.crc_len, 5, job.crc_len);
    put_bits(dut_->job_i, kTok.chase_t, 3, job.chase_t);
    put_bits(dut_->job_i, kTok.chase_p, 6, job.chase_p - 1);
    put_bits(dut_->job_i, kTok.status, 8, job.status);
    put_bits(dut_->job_i, kTok.buf_valid, 1, 1);
    put_bits(dut_->job_i, kTok.buf_id, 1, job.buf);
    uint32_t order = 0;
    for (int s = 0; s < kSlots; ++s) order |= uint32_t(job.order[s]) << (2 * s);
    put_bits(dut_->job_i, kTok.prof_order, 8, order);
    put_bits(dut_->job_i, kTok.prof_count, 3, (job.records.size() + 8191) / 8192);
    put_bits(dut_->job_i, kTok.prof_pinned, 4, 0xF);
  }

  // a held buffer shows its job's ranked positions, with junk past them; a free one is loading
  void drive_ranks() {
    for (int b = 0; b < 2; ++b) {
      const Job* job = buf_job_[b];
      for (int r = 0; r < kChaseT; ++r) {
        uint64_t pos = rng_.below(1u << kNMaxLog2);
        if (job != nullptr && r < int(job->ranked.size())) pos = uint64_t(job->ranked[size_t(r)]);
        put_bits(dut_->ch_rank_i, unsigned((b * kChaseT + r) * kNMaxLog2), kNMaxLog2, pos);
      }
    }
  }

  bool token_fields(const Job& job, Result& r, int attempts, int list_used, uint32_t chase, int paths) {
    const int got_attempts = int(get_bits(dut_->job_o, kTok.attempts, kAttemptsW));
    const int got_list_used = int(get_bits(dut_->job_o, kTok.list_used, kListW));
    const uint32_t got_chase = uint32_t(get_bits(dut_->job_o, kTok.chase, 8));
    const int got_paths = int(get_bits(dut_->job_o, kTok.paths, kListW));
    if (got_attempts == attempts && got_list_used == list_used && got_chase == chase &&
        (paths < 0 || got_paths == paths)) {
      return true;
    }
    r.ok = false;
    std::printf("  %s: attempts %d, list used %d, chase %02x, paths %d, expected %d, %d, %02x, %d\n", job.name.c_str(),
                got_attempts, got_list_used, got_chase, got_paths, attempts, list_used, chase, paths);
    return false;
  }

  // a packed job runs one path, while the selector reads one codeword for each frame
  static int paths_of(const Job& job, const Attempt& attempt) {
    return job.frames > 1 ? 1 : int(attempt.ranks.size());
  }

  uint64_t bounds_through(const Job& job, int k) {
    uint64_t sum = 0;
    for (int i = 0; i <= k; ++i) sum += job.attempts[size_t(i)].bound;
    return sum;
  }

  // the token of an attempt after which the job goes on
  void check_attempt(const Job& job, int k, Result& r, uint32_t cycles) {
    const Attempt& attempt = job.attempts[size_t(k)];
    token_fields(job, r, k + 1, attempt.list, chase_byte(job, k), paths_of(job, attempt));
    const uint64_t bound = bounds_through(job, k);
    if (job.solo ? cycles != bound : cycles < bound) {
      r.ok = false;
      std::printf("  %s: attempt %d in %u cycles in all, bounds %" PRIu64 "\n", job.name.c_str(), k + 1, cycles, bound);
    }
  }

  // the job's last token, after its last attempt or an abort; token k is the job's k-th
  void check_token(const Job& job, int k, Result& r) {
    const uint32_t tag = uint32_t(get_bits(dut_->job_o, kTok.tag, 32));
    if (tag != job.tag) {
      r.ok = false;
      std::printf("  %s: token tag %08x, expected %08x\n", job.name.c_str(), tag, job.tag);
    }
    if (job.frames > 1 && int(get_bits(dut_->job_o, kTok.frames, 5)) != job.frames - 1) {
      r.ok = false;
      std::printf("  %s: token frames field %d, expected %d\n", job.name.c_str(),
                  int(get_bits(dut_->job_o, kTok.frames, 5)), job.frames - 1);
    }
    uint8_t expect = job.status;
    if (job.status == kStOk &&
        (job.abort_after >= 0 || job.abort_early || job.abort_between >= 0 || job.abort_in >= 0)) {
      expect = kStAborted;
    }
    if (r.status != expect) {
      r.ok = false;
      std::printf("  %s: status %u, expected %u\n", job.name.c_str(), r.status, expect);
    }
    if (r.abort_at >= 0 && r.out_at - r.abort_at > kAbortLatency) {
      r.ok = false;
      std::printf("  %s: aborted token out %" PRId64 " cycles after the abort, limit %" PRId64 "\n", job.name.c_str(),
                  r.out_at - r.abort_at, kAbortLatency);
    }
    if (job.status != kStOk) {
      if (get_bits(dut_->job_o, kTok.decode_cycles, 32) != 0) {
        r.ok = false;
        std::printf("  %s: a job passed through has decode cycles\n", job.name.c_str());
      }
      return;
    }
    if (job.abort_early || job.abort_after >= 0) return;

    bool cycles = true;
    uint64_t low = 0, high = 0;
    if (job.abort_between >= 0) {
      // the decision found the job aborted, so no attempt started after the last token
      const int a = job.abort_between;
      token_fields(job, r, a + 1, job.attempts[size_t(a)].list, chase_byte(job, a), -1);
      low = high = r.prev_cycles;
      cycles = k == a + 1 && r.cycles == r.prev_cycles;
    } else if (job.abort_in >= 0) {
      const int a = job.abort_in;
      token_fields(job, r, a + 1, job.attempts[size_t(a)].list, chase_byte(job, a), -1);
      low = r.prev_cycles;
      high = r.prev_cycles + job.attempts[size_t(a)].bound + kAbortLatency;
      cycles = k == a && r.cycles >= low && r.cycles <= high;
    } else if (k + 1 != int(job.attempts.size())) {
      r.ok = false;
      std::printf("  %s: last token after attempt %d of %zu\n", job.name.c_str(), k + 1, job.attempts.size());
      return;
    } else {
      const Attempt& last = job.attempts.back();
      token_fields(job, r, k + 1, last.list, chase_byte(job, k), paths_of(job, last));
      low = high = bounds_through(job, k);
      // without an interlock stall every charge is issued back to back
      cycles = job.solo ? r.cycles == low : r.cycles >= low;
      if (!job.solo) high = UINT64_MAX;
    }
    if (!cycles) {
      r.ok = false;
      std::printf("  %s: token %d with decode cycles %u, expected %" PRIu64 " to %" PRIu64 "\n", job.name.c_str(), k + 1,
                  r.cycles, low, high);
    }
  }

  void check_codeword(const Job& job, int k, const std::vector<std::vector<uint64_t>>& got, Result& r) {
    const Attempt& attempt = job.attempts[size_t(k)];
    const int length = 1 << job.n;
    for (size_t rank = 0; rank < attempt.ranks.size(); ++rank) {
      const std::vector<uint8_t>& expect = attempt.ranks[rank];
      int errors = 0, first = -1;
      for (int i = 0; i < length; ++i) {
        if (int((got[rank][i / kLanes] >> (i % kLanes)) & 1) != expect[i]) {
          if (first < 0) first = i;
          ++errors;
        }
      }
      if (length < kLanes && (got[rank][0] >> length) != 0) {
        if (first < 0) first = length;
        ++errors;
      }
      if (errors && job.frames > 1) {
        r.ok = false;
        std::printf("  %s: frame %zu of %d: %d codeword bits differ, first at %d\n", job.name.c_str(), rank,
                    job.frames, errors, first);
      } else if (errors) {
        r.ok = false;
        std::printf("  %s: attempt %d, rank %zu of %zu (metric %u): %d codeword bits differ, first at %d\n",
                    job.name.c_str(), k + 1, rank, attempt.ranks.size(),
                    attempt.metrics.empty() ? 0u : attempt.metrics[rank], errors, first);
      }
    }
  }

  uint64_t record_word(uint32_t addr) {
    if (rec_job_ == nullptr) return rng_.next();
    const int slot = int(addr / kSlotWords);
    for (int segment = 0; segment < kSlots; ++segment) {
      if (rec_job_->order[segment] != slot) continue;
      const size_t w = size_t(segment) * kSlotWords + addr % kSlotWords;
      if (w < rec_job_->record_words.size()) return rec_job_->record_words[w];
    }
    return rng_.next();
  }

  int8_t channel_llr(int buf, int half, uint32_t word, int lane) {
    const Job* job = buf_job_[buf];
    if (job == nullptr) return int8_t(int(rng_.below(63)) - 31);
    const size_t length = job->channel.size();
    const size_t offset = size_t(word) * kLanes + lane;
    if (offset >= length / 2) return int8_t(int(rng_.below(63)) - 31);
    return job->channel[half * (length / 2) + offset];
  }

  void tick_edge() {
    const bool rec_en = dut_->rec_rd_en_o;
    const uint32_t rec_addr = dut_->rec_rd_addr_o;
    const bool ch_en = dut_->ch_rd_en_o;
    const int ch_buf = dut_->ch_rd_buf_o;
    const uint32_t ch_addr = dut_->ch_rd_addr_o;

    dut_->clk_i = 1;
    dut_->eval();
    ++cycle_;
    ctx_->time(cycle_);

    // registered memories, RAM_RD_LAT = 2, junk when nothing was read
    rec_pipe_[1] = rec_pipe_[0];
    rec_pipe_[0] = rec_en ? record_word(rec_addr) : rng_.next();
    dut_->rec_rd_data_i = rec_pipe_[1];

    std::memcpy(ch_pipe_[1], ch_pipe_[0], sizeof ch_pipe_[0]);
    for (int h = 0; h < 2; ++h) {
      for (int j = 0; j < kLanes; ++j) {
        ch_pipe_[0][h * kLanes + j] = ch_en ? channel_llr(ch_buf, h, ch_addr, j) : int8_t(int(rng_.below(63)) - 31);
      }
    }
    for (int k = 0; k < 2 * kLanes; ++k) put_bits(dut_->ch_rd_data_i, k * kChW, kChW, uint64_t(ch_pipe_[1][k]));
  }

 public:
  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    tick_edge();
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpcp_dec_core> dut_;
  pcp::Rng rng_;
  uint64_t cycle_ = 0;
  uint64_t last_run_cycles_ = 0;
  bool trace_ = false;
  uint64_t held_back_ = 0;
  uint64_t early_starts_ = 0;
  const Job* rec_job_ = nullptr;
  const Job* buf_job_[2] = {nullptr, nullptr};
  uint64_t rec_pipe_[2] = {0, 0};
  int8_t ch_pipe_[2][2 * kLanes] = {};
};

// masks

std::vector<uint8_t> random_mask(pcp::Rng& rng, int n, uint32_t frozen_per_256) {
  std::vector<uint8_t> frozen(size_t(1) << n);
  for (auto& f : frozen) f = rng.below(256) < frozen_per_256 ? 1 : 0;
  return frozen;
}

// aligned blocks of 2^m, each a random node pattern, so every kind appears at that length
std::vector<uint8_t> block_mask(pcp::Rng& rng, int n, int m) {
  const size_t length = size_t(1) << n, block = size_t(1) << m;
  std::vector<uint8_t> frozen(length);
  for (size_t base = 0; base < length; base += block) {
    int kind = int(rng.below(7));
    if (kind == 4 && m < 2) kind = 1;
    if (kind == 5 && m != 3) kind = 0;
    if (kind == 6 && m != 1) kind = 2;
    for (size_t i = 0; i < block; ++i) {
      uint8_t f = 0;
      switch (kind) {
        case 0: f = 1; break;                                 // rate-0
        case 1: f = 0; break;                                 // rate-1
        case 2: f = i + 1 < block ? 1 : 0; break;             // REP
        case 3: f = rng.below(2); break;                      // anything
        case 4: f = i == 0 ? 1 : 0; break;                    // SPC
        case 5: f = (0xE8 >> (7 - i)) & 1; break;             // REP-SPC, F F F I F I I I
        case 6: f = i == 1 ? 1 : 0; break;                    // leaf IF
      }
      frozen[base + i] = f;
    }
  }
  return frozen;
}

std::string mask_kind_name(const std::vector<uint8_t>& frozen) {
  const int k = pcp::mask_weight(frozen);
  return "K=" + std::to_string(k);
}

// llrs

std::vector<int8_t> random_llrs(pcp::Rng& rng, int n, int style) {
  const size_t length = size_t(1) << n;
  std::vector<int8_t> llrs(length);
  for (auto& v : llrs) {
    switch (style) {
      case 0: v = int8_t(rng.below(2) ? 31 : -31); break;                              // saturated
      case 1: v = int8_t(int(rng.below(63)) - 31); break;                              // uniform
      case 2: v = int8_t(rng.below(4) == 0 ? 0 : int(rng.below(7)) - 3); break;        // weak, zeros
      default: v = int8_t(rng.below(8) == 0 ? -31 : 31); break;                        // mostly zero bits
    }
  }
  return llrs;
}

std::vector<int8_t> noisy_codeword(pcp::Rng& rng, const std::vector<uint8_t>& frozen, double ebn0) {
  std::vector<uint8_t> u(frozen.size());
  for (size_t i = 0; i < u.size(); ++i) u[i] = frozen[i] ? 0 : uint8_t(rng.below(2));
  const std::vector<uint8_t> x = pcp::polar_transform(u);
  const double rate = std::max(1, pcp::mask_weight(frozen)) / double(frozen.size());
  const std::vector<double> rx = pcp::bpsk_awgn(x, ebn0, rate, rng);
  std::vector<int8_t> q = pcp::quantize(rx, 8.0);
  for (auto& v : q) v = int8_t(pcp::sat_channel(v));
  return q;
}

// packed jobs

constexpr int kFrameCounts[] = {2, 3, 7, 31, 32};

int ceil_pow2(int value) {
  int p = 1;
  while (p < value) p <<= 1;
  return p;
}

// N up to 4,096 and P·N within the build's N_MAX
bool packed_fits(int n, int frames) {
  return n <= 12 && (int64_t(ceil_pow2(frames)) << n) <= (int64_t(1) << kNMaxLog2);
}

// the channel buffer of a packed job: frame f's first half from offset f·N/2 of the low half,
// its second half from the same offset of the high half
std::vector<int8_t> packed_channel(const std::vector<std::vector<int8_t>>& frames) {
  const size_t half = frames.front().size() / 2;
  std::vector<int8_t> buffer(2 * half * frames.size());
  for (size_t f = 0; f < frames.size(); ++f) {
    std::copy(frames[f].begin(), frames[f].begin() + long(half), buffer.begin() + long(f * half));
    std::copy(frames[f].begin() + long(half), frames[f].end(), buffer.begin() + long((frames.size() + f) * half));
  }
  return buffer;
}

std::vector<int8_t> noiseless_frame(pcp::Rng& rng, const std::vector<uint8_t>& frozen) {
  std::vector<uint8_t> u(frozen.size());
  for (size_t i = 0; i < u.size(); ++i) u[i] = frozen[i] ? 0 : uint8_t(rng.below(2));
  return pcp::noiseless_llrs(pcp::polar_transform(u), 1 + int(rng.below(31)));
}

struct Suite {
  int passed = 0;
  int failed = 0;
  bool fail_fast = false;
  uint32_t next_tag = 1;
  int next_buf = 0;
  int next_id = 0;

  Job make(pcp::Rng& rng, const std::string& name, int n, const std::vector<uint8_t>& frozen,
           const std::vector<int8_t>& channel, int list = 1) {
    Job job;
    job.name = name;
    job.n = n;
    job.list = list;
    job.tag = next_tag++;
    job.id = next_id;
    next_id = (next_id + 1) % 8;
    job.buf = next_buf;
    next_buf ^= 1;
    job.records = pcp::compile_profile(frozen);
    job.record_words = pcp::pack_records(job.records);
    // a random slot order exercises the slot indirection of the record port
    for (int s = 0; s < kSlots; ++s) job.order[s] = s;
    for (int s = kSlots - 1; s > 0; --s) std::swap(job.order[s], job.order[rng.below(s + 1)]);
    job.channel = channel;
    // the buffer of a job without patterns shows ranked positions too, which must stay unused
    job.ranked = pcp::chase_rank(channel, n, 1 << n, false, kChaseT);
    job.attempts = {attempt(job, channel, list, -1)};
    job.ranks = job.attempts[0].ranks;
    job.expect = job.ranks.front();
    job.table_bound = job.attempts[0].bound;
    job.model_bound = job.table_bound;
    return job;
  }

  // F frames of one shape at L = 1, each expected as the same frame decoded alone
  Job make_packed(pcp::Rng& rng, const std::string& name, int n, const std::vector<uint8_t>& frozen,
                  const std::vector<std::vector<int8_t>>& frames) {
    Job job;
    job.name = name + " F=" + std::to_string(frames.size());
    job.n = n;
    job.frames = int(frames.size());
    job.tag = next_tag++;
    job.id = next_id;
    next_id = (next_id + 1) % 8;
    job.buf = next_buf;
    next_buf ^= 1;
    job.records = pcp::compile_profile(frozen);
    job.record_words = pcp::pack_records(job.records);
    for (int s = 0; s < kSlots; ++s) job.order[s] = s;
    for (int s = kSlots - 1; s > 0; --s) std::swap(job.order[s], job.order[rng.below(s + 1)]);
    job.channel = packed_channel(frames);
    job.ranked = pcp::chase_rank(frames.front(), n, 1 << n, false, kChaseT);
    Attempt a;
    for (const auto& frame : frames) a.ranks.push_back(pcp::decode_l1(frame, job.records, n));
    a.bound = pcp::bound_packed(job.records, n, kLanes, job.frames);
    job.attempts = {a};
    job.ranks = a.ranks;
    job.expect = a.ranks.front();
    job.table_bound = a.bound;
    job.model_bound = a.bound;
    return job;
  }

  static Attempt attempt(const Job& job, const std::vector<int8_t>& channel, int list, int pattern) {
    Attempt a;
    a.list = list;
    a.pattern = pattern;
    if (list == 1) {
      a.ranks = {pcp::decode_l1(channel, job.records, job.n)};
    } else {
      const pcp::ListResult result = pcp::decode_list(channel, job.records, job.n, list);
      a.ranks = result.codewords;
      a.metrics = result.metrics;
    }
    a.bound = table_bound(job.records, job.n, list);
    return a;
  }

  // the descriptor's list size is Lmax; the first attempt runs at L = 1, and the retry at Lmax
  Job make_adaptive(pcp::Rng& rng, const std::string& name, int n, const std::vector<uint8_t>& frozen,
                    const std::vector<int8_t>& channel, int list, bool retry) {
    Job job = make(rng, name, n, frozen, channel, list);
    job.adaptive = true;
    job.crc_len = 8;
    job.attempts = {attempt(job, channel, 1, -1)};
    if (retry) job.attempts.push_back(attempt(job, channel, list, -1));
    job.ranks = job.attempts.back().ranks;
    job.expect = job.ranks.front();
    return job;
  }

  // a job with T and P whose selector model runs the given number of patterns; fewer than P
  // means that the last one passed, and none that the last regular attempt passed
  Job make_chase(pcp::Rng& rng, const std::string& name, int n, const std::vector<uint8_t>& frozen,
                 const std::vector<int8_t>& channel, int list, bool adaptive, int t, int p, int patterns) {
    Job job = adaptive ? make_adaptive(rng, name, n, frozen, channel, list, true) : make(rng, name, n, frozen, channel, list);
    job.crc_len = 1 + int(rng.below(24));
    job.chase_t = t;
    job.chase_p = p;
    const int length = 1 << n;
    const int e = t + int(rng.below(uint32_t(length - t + 1)));
    job.ranked = pcp::chase_rank(channel, n, e, rng.below(2) == 1, t);
    for (int j = 0; j < patterns; ++j) {
      job.attempts.push_back(attempt(job, pcp::chase_apply(channel, job.ranked, j), job.attempts.back().list, j));
    }
    job.ranks = job.attempts.back().ranks;
    job.expect = job.ranks.front();
    return job;
  }

  // a case the run must reach: a failure where it never came about, else the line that says what was seen
  void reached(bool seen, const std::string& missing, const std::string& report) {
    if (seen) {
      ++passed;
      std::printf("core: %s\n", report.c_str());
    } else {
      ++failed;
      std::printf("  %s\n", missing.c_str());
    }
  }

  void tally(const std::vector<Job>& jobs, const std::vector<Result>& results, bool verbose) {
    for (size_t i = 0; i < jobs.size(); ++i) {
      const bool ok = results[i].seen && results[i].ok;
      ok ? ++passed : ++failed;
      if (verbose || !ok) {
        std::printf("  %-44s %s  cycles %6u  bound %6" PRIu64 "\n", jobs[i].name.c_str(), ok ? "pass" : "FAIL",
                    results[i].cycles, jobs[i].table_bound);
      }
    }
    // a mutant run ends at the first set of jobs with a failure
    if (fail_fast && failed > 0) {
      std::printf("core: %d passed, %d failed\n", passed, failed);
      std::exit(1);
    }
  }
};

uint64_t watchdog_for(const std::vector<Job>& jobs) {
  uint64_t cycles = 2000;
  for (const auto& j : jobs) {
    for (const auto& a : j.attempts) {
      cycles += 4 * a.bound + 4 * (a.ranks.size() + 1) * ((uint64_t(1) << j.n) / kLanes + 1) + 500;
    }
  }
  return cycles;
}

// the longest code at list size L: the specification's 4,096, and L·N within the build's N_MAX
int list_n_max(int list) {
  int log2 = 0;
  while ((1 << log2) < list) ++log2;
  return std::min(12, kNMaxLog2 - log2);
}

// pairs of sibling blocks of 2^m, the left one forking and the right one a leaf of the given kind
std::vector<uint8_t> right_leaf_mask(pcp::Rng& rng, int n, int m, int kind) {
  const size_t length = size_t(1) << n, block = size_t(1) << m;
  std::vector<uint8_t> frozen(length);
  for (size_t base = 0; base < length; base += 2 * block) {
    const bool rate1_left = base == 0 || rng.below(2) == 0;
    for (size_t i = 0; i < block; ++i) frozen[base + i] = rate1_left ? 0 : uint8_t(rng.below(256) < 90);
    for (size_t i = 0; i < block; ++i) {
      uint8_t f = 0;
      switch (kind) {
        case pcp::REC_REP: f = i + 1 < block ? 1 : 0; break;
        case pcp::REC_SPC: f = i == 0 ? 1 : 0; break;
        default: f = 0; break;
      }
      frozen[base + block + i] = f;
    }
  }
  return frozen;
}

const char* leaf_name(int kind) {
  switch (kind) {
    case pcp::REC_REP: return "REP";
    case pcp::REC_SPC: return "SPC";
    default: return "rate-1";
  }
}

void run_set(Bench& bench, Suite& suite, std::vector<Job>& jobs, bool stall_out, bool verbose = false) {
  bool serial = true;
  for (const auto& j : jobs) serial = serial && j.solo;
  std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), stall_out, serial);
  suite.tally(jobs, results, verbose);
}

// An abort at every cycle of an N = 32 job (every third in a quick run), each followed by a job of
// 2^after_lengths lengths and list sizes 1 to 2^(after_lists - 1). The next job holds no codeword
// reads behind it, so its charge is exact. Gives the longest wait from an abort to its token.
int64_t abort_sweep(Bench& bench, Suite& suite, const std::vector<uint8_t>& frozen, int list, const std::string& label,
                    const std::string& suffix, uint32_t after_lists, uint32_t after_lengths, bool quick) {
  pcp::Rng& rng = bench.rng();
  const int n = kNMinLog2;
  const Job probe = suite.make(rng, "abort probe", n, frozen, random_llrs(rng, n, 1), list);
  // the job is still in decode a few cycles past its bound, while its records are fetched
  const int span = int(probe.table_bound) + 4;
  int64_t worst = 0;
  for (int at = 0; at < span; at += quick ? 3 : 1) {
    std::vector<Job> jobs;
    Job job = suite.make(rng, label + " abort at " + std::to_string(at) + suffix, n, frozen, random_llrs(rng, n, 1),
                         list);
    job.abort_after = at;
    job.solo = false;
    jobs.push_back(job);
    const int after_list = 1 << rng.below(after_lists);
    const int after_n = kNMinLog2 + int(rng.below(after_lengths));
    const std::string after_name = "after " + label + " abort at " + std::to_string(at) + " L=" +
                                   std::to_string(after_list);
    Job after = suite.make(rng, after_name, after_n, random_mask(rng, after_n, 100), random_llrs(rng, after_n, 1),
                           after_list);
    jobs.push_back(after);
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), false, false);
    suite.tally(jobs, results, false);
    if (results[0].abort_at >= 0 && results[0].out_at >= 0) {
      worst = std::max(worst, results[0].out_at - results[0].abort_at);
    }
  }
  return worst;
}

// an adaptive job on a constructed code of random K, retried at Lmax or released after its first attempt
Job adaptive_job(Suite& suite, pcp::Rng& rng, int n, int list, bool retry) {
  const int k = 1 + int(rng.below((1u << n) - 1));
  std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
  return suite.make_adaptive(rng,
                             std::string("adaptive ") + (retry ? "retry" : "release") + " K=" + std::to_string(k) +
                                 " n=" + std::to_string(n) + " L=" + std::to_string(list),
                             n, code, noisy_codeword(rng, code, 1.0 + 0.5 * rng.below(6)), list, retry);
}

// a job with Chase patterns on a noisy frame of a constructed code
Job chase_job(Suite& suite, pcp::Rng& rng, int n, int k, int list, bool adaptive, int t, int p, int patterns) {
  const std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
  return suite.make_chase(rng,
                          std::string(adaptive ? "chase adaptive" : "chase") + " T=" + std::to_string(t) + " P=" +
                              std::to_string(p) + " run " + std::to_string(patterns) + " n=" + std::to_string(n) +
                              " L=" + std::to_string(list),
                          n, code, noisy_codeword(rng, code, 0.5 * rng.below(5)), list, adaptive, t, p, patterns);
}

// single-path decoding and lists of up to 8 paths
void run_released_sizes(Bench& bench, Suite& suite, bool quick) {
  pcp::Rng& rng = bench.rng();

  // dependent f chains down the left spine and g chains down the right spine to length 2
  for (int n = kNMinLog2; n <= kNMaxLog2; ++n) {
    std::vector<Job> jobs;
    std::vector<uint8_t> left = random_mask(rng, n, 128);
    left[0] = 0;
    left[1] = 1;
    jobs.push_back(suite.make(rng, "left spine n=" + std::to_string(n), n, left, random_llrs(rng, n, 1)));
    std::vector<uint8_t> right = random_mask(rng, n, 40);
    right[right.size() - 2] = 0;
    right[right.size() - 1] = 1;
    jobs.push_back(suite.make(rng, "right spine n=" + std::to_string(n), n, right, random_llrs(rng, n, 0)));
    std::vector<uint8_t> both = random_mask(rng, n, 200);
    both[0] = 0;
    both[1] = 1;
    both[both.size() - 2] = 0;
    both[both.size() - 1] = 1;
    jobs.push_back(suite.make(rng, "both spines n=" + std::to_string(n), n, both, random_llrs(rng, n, 2)));
    run_set(bench, suite, jobs, false);
  }

  // every node kind at the root
  for (int n = kNMinLog2; n <= kNMaxLog2; ++n) {
    const size_t length = size_t(1) << n;
    std::vector<Job> jobs;
    std::vector<uint8_t> all_info(length, 0), rep(length, 1), spc(length, 0), none(length, 1);
    rep[length - 1] = 0;
    spc[0] = 1;
    for (int style = 0; style < 3; ++style) {
      const std::string tail = " n=" + std::to_string(n) + " llr " + std::to_string(style);
      jobs.push_back(suite.make(rng, "root rate-1" + tail, n, all_info, random_llrs(rng, n, style)));
      jobs.push_back(suite.make(rng, "root REP" + tail, n, rep, random_llrs(rng, n, style)));
      jobs.push_back(suite.make(rng, "root SPC" + tail, n, spc, random_llrs(rng, n, style)));
    }
    jobs.push_back(suite.make(rng, "root rate-0 n=" + std::to_string(n), n, none, random_llrs(rng, n, 1)));
    run_set(bench, suite, jobs, true);
  }

  // every node kind at every length below the root
  for (int n = kNMinLog2; n <= kNMaxLog2; ++n) {
    std::vector<Job> jobs;
    for (int m = 1; m < n; ++m) {
      if (quick && n > 12 && m % 3 != 0) continue;
      const int style = int(rng.below(4));
      jobs.push_back(suite.make(rng, "blocks of 2^" + std::to_string(m) + " n=" + std::to_string(n), n,
                                block_mask(rng, n, m), random_llrs(rng, n, style)));
    }
    run_set(bench, suite, jobs, false);
  }

  // random masks and constructed codes at every length, noisy and saturated channels
  for (int n = kNMinLog2; n <= kNMaxLog2; ++n) {
    std::vector<Job> jobs;
    const int count = quick ? 2 : (n <= 10 ? 8 : 3);
    for (int i = 0; i < count; ++i) {
      const uint32_t density = rng.below(257);
      std::vector<uint8_t> frozen = random_mask(rng, n, density);
      jobs.push_back(suite.make(rng, "random " + mask_kind_name(frozen) + " n=" + std::to_string(n), n, frozen,
                                random_llrs(rng, n, int(rng.below(4)))));
      const int k = 1 + int(rng.below((1u << n) - 1));
      std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
      jobs.push_back(suite.make(rng, "constructed K=" + std::to_string(k) + " n=" + std::to_string(n), n, code,
                                noisy_codeword(rng, code, 1.0 + 0.5 * rng.below(8))));
    }
    run_set(bench, suite, jobs, true);
  }

  // back to back, switching N, every llr saturated, codeword reads held back
  {
    std::vector<Job> jobs;
    const int count = quick ? 8 : 24;
    for (int i = 0; i < count; ++i) {
      const int n = kNMinLog2 + int(rng.below(kNMaxLog2 - kNMinLog2 + 1));
      std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      Job job = suite.make(rng, "back to back " + std::to_string(i) + " n=" + std::to_string(n), n, frozen,
                           random_llrs(rng, n, 0));
      job.read_delay = int(rng.below(3)) == 0 ? int(rng.below(4000)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    // a pass-through job keeps its place in the order
    jobs[jobs.size() / 2].status = kStInvalid;
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
    int held = 0;
    for (size_t i = 0; i < jobs.size(); ++i) held += results[i].status == kStOk && results[i].cycles > jobs[i].table_bound;
    suite.reached(held > 0, "back to back: no job waited for a codeword release, the interlock went untested",
                  "back to back: " + std::to_string(held) + " of " + std::to_string(jobs.size()) +
                      " jobs waited for the previous codeword release");
  }

  // abort in mid-decode, followed by a normal job
  {
    std::vector<Job> jobs;
    for (int i = 0; i < 6; ++i) {
      const int n = kNMaxLog2 - int(rng.below(4));
      std::vector<uint8_t> frozen = random_mask(rng, n, 100);
      Job job = suite.make(rng, "abort " + std::to_string(i) + " n=" + std::to_string(n), n, frozen,
                           random_llrs(rng, n, 1));
      job.abort_after = int(rng.below(uint32_t(job.table_bound)));
      job.solo = false;
      jobs.push_back(job);
      Job after = suite.make(rng, "after abort " + std::to_string(i), n, random_mask(rng, n, 128),
                             random_llrs(rng, n, 0));
      after.solo = false;
      jobs.push_back(after);
    }
    jobs[2].abort_after = -1;
    jobs[2].abort_early = true;
    run_set(bench, suite, jobs, true);
  }

  // abort inside a long root step, an f step and a REP node, each followed by a normal job
  {
    const int n = kNMaxLog2;
    const size_t length = size_t(1) << n;
    std::vector<uint8_t> rep(length, 1);
    rep[length - 1] = 0;
    std::vector<Job> jobs;
    Job f_step = suite.make(rng, "abort in root f step", n, random_mask(rng, n, 128), random_llrs(rng, n, 1));
    Job rep_node = suite.make(rng, "abort in root REP", n, rep, random_llrs(rng, n, 1));
    for (Job* job : {&f_step, &rep_node}) {
      job->abort_after = 40;
      job->solo = false;
      jobs.push_back(*job);
      Job after = suite.make(rng, "after " + job->name, n, random_mask(rng, n, 128), random_llrs(rng, n, 0));
      after.solo = false;
      jobs.push_back(after);
    }
    run_set(bench, suite, jobs, false);
  }

  // list decoding at every length the build accepts, random masks and constructed codes
  for (int list : {2, 4, 8}) {
    for (int n = kNMinLog2; n <= list_n_max(list); ++n) {
      std::vector<Job> jobs;
      const int count = quick ? 1 : (n <= 9 ? 4 : 2);
      const std::string tail = " n=" + std::to_string(n) + " L=" + std::to_string(list);
      for (int i = 0; i < count; ++i) {
        std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
        jobs.push_back(suite.make(rng, "list random " + mask_kind_name(frozen) + tail, n, frozen,
                                  random_llrs(rng, n, int(rng.below(4))), list));
        const int k = 1 + int(rng.below((1u << n) - 1));
        std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
        jobs.push_back(suite.make(rng, "list constructed K=" + std::to_string(k) + tail, n, code,
                                  noisy_codeword(rng, code, 1.0 + 0.5 * rng.below(8)), list));
        jobs.push_back(suite.make(rng, "list blocks of 2^" + std::to_string(1 + i % (n - 1)) + tail, n,
                                  block_mask(rng, n, 1 + i % (n - 1)), random_llrs(rng, n, 1), list));
      }
      run_set(bench, suite, jobs, true);
    }
  }

  // REP, rate-1 and SPC leaves as right children after the list has forked
  for (int list : {2, 4, 8}) {
    const int top = list_n_max(list);
    for (int kind : {int(pcp::REC_REP), int(pcp::REC_RATE1), int(pcp::REC_SPC)}) {
      std::vector<Job> jobs;
      for (int m = kind == pcp::REC_SPC ? 2 : 1; m < top; ++m) {
        if (quick && m % 2 == 0) continue;
        const int low = std::max(kNMinLog2, m + 1);
        const int n = low + int(rng.below(uint32_t(top - low + 1)));
        jobs.push_back(suite.make(rng,
                                  std::string("right ") + leaf_name(kind) + " of 2^" + std::to_string(m) + " n=" +
                                      std::to_string(n) + " L=" + std::to_string(list),
                                  n, right_leaf_mask(rng, n, m, kind), random_llrs(rng, n, 1 + int(rng.below(2))),
                                  list));
      }
      run_set(bench, suite, jobs, false);
    }
  }

  // rate-1, REP and SPC roots at the longest list code
  for (int list : {2, 4, 8}) {
    if (quick && list != 8) continue;
    const int n = list_n_max(list);
    const size_t length = size_t(1) << n;
    std::vector<uint8_t> all_info(length, 0), rep(length, 1), spc(length, 0);
    rep[length - 1] = 0;
    spc[0] = 1;
    std::vector<Job> jobs;
    for (int style = 0; style < 3; ++style) {
      const std::string tail = " n=" + std::to_string(n) + " L=" + std::to_string(list) + " llr " + std::to_string(style);
      jobs.push_back(suite.make(rng, "list root rate-1" + tail, n, all_info, random_llrs(rng, n, style), list));
      jobs.push_back(suite.make(rng, "list root REP" + tail, n, rep, random_llrs(rng, n, style), list));
      jobs.push_back(suite.make(rng, "list root SPC" + tail, n, spc, random_llrs(rng, n, style), list));
    }
    run_set(bench, suite, jobs, true);
  }

  // back to back, switching L and N, codeword reads held back
  {
    std::vector<Job> jobs;
    const int count = quick ? 12 : 40;
    const int sizes[] = {1, 2, 4, 8};
    for (int i = 0; i < count; ++i) {
      const int list = sizes[rng.below(4)];
      const int top = list == 1 ? kNMaxLog2 : list_n_max(list);
      const int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
      std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      Job job = suite.make(rng, "list back to back " + std::to_string(i) + " n=" + std::to_string(n) +
                                    " L=" + std::to_string(list),
                           n, frozen, random_llrs(rng, n, int(rng.below(4))), list);
      job.read_delay = int(rng.below(3)) == 0 ? int(rng.below(2000)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    jobs[jobs.size() / 3].status = kStInvalid;
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
    int held = 0;
    for (size_t i = 0; i < jobs.size(); ++i) {
      held += jobs[i].list > 1 && results[i].status == kStOk && results[i].cycles > jobs[i].table_bound;
    }
    suite.reached(held > 0, "list back to back: no list job waited for a codeword release, the interlock went untested",
                  "list back to back: " + std::to_string(held) + " of " + std::to_string(jobs.size()) +
                      " jobs waited for the previous codeword release");
  }

  // abort at every cycle of an L = 8 job, candidate steps included, with the next job waiting
  {
    std::vector<uint8_t> frozen(size_t(1) << kNMinLog2, 0);
    frozen[frozen.size() / 2] = 1;
    const int64_t worst = abort_sweep(bench, suite, frozen, 8, "list", "", 4, 3, quick);
    std::printf("core: list abort: worst %" PRId64 " cycles from the abort to the token, limit %" PRId64 "\n", worst,
                kAbortLatency);
  }

  // adaptive jobs alone: a retry at Lmax or a release after the first attempt, decode cycles summed exactly
  {
    std::vector<Job> jobs;
    const int count = quick ? 6 : 18;
    for (int i = 0; i < count; ++i) {
      const int list = 2 << (i % 3);
      const int n = kNMinLog2 + int(rng.below(uint32_t(list_n_max(list) - kNMinLog2 + 1)));
      jobs.push_back(adaptive_job(suite, rng, n, list, i % 4 != 3));
    }
    run_set(bench, suite, jobs, true);
  }

  // adaptive and plain jobs back to back: the next job waits at the core's input until the decision
  {
    std::vector<Job> jobs;
    const int count = quick ? 10 : 30;
    const int sizes[] = {1, 2, 4, 8};
    const uint64_t held_before = bench.held_back();
    for (int i = 0; i < count; ++i) {
      const int list = sizes[rng.below(4)];
      const int top = list == 1 ? kNMaxLog2 : list_n_max(list);
      const int n = kNMinLog2 + int(rng.below(uint32_t(std::min(top, 11) - kNMinLog2 + 1)));
      std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      const std::string name = "adaptive mix " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                               std::to_string(list);
      Job job = list > 1 && i % 2 == 0
                    ? suite.make_adaptive(rng, name, n, frozen, random_llrs(rng, n, int(rng.below(4))), list,
                                          rng.below(3) != 0)
                    : suite.make(rng, name, n, frozen, random_llrs(rng, n, int(rng.below(4))), list);
      job.read_delay = int(rng.below(3)) == 0 ? int(rng.below(1500)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
    const uint64_t held = bench.held_back() - held_before;
    suite.reached(held > 0,
                  "adaptive mix: no job waited at the input while a retry was possible, the hold went untested",
                  "adaptive mix: the next job waited " + std::to_string(held) + " cycles while a retry was possible");
  }

  // adaptive aborts: between the attempts and at points of the retry, each followed by a plain job
  {
    std::vector<Job> jobs;
    for (int i = 0; i < 8; ++i) {
      const int list = 2 << (i % 3);
      const int n = std::min(9, list_n_max(list));
      std::vector<uint8_t> frozen = random_mask(rng, n, 110);
      Job job = suite.make_adaptive(rng, "adaptive abort " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                                             std::to_string(list),
                                    n, frozen, random_llrs(rng, n, 1), list, true);
      if (i % 4 == 0) {
        job.abort_between = 0;
      } else {
        job.abort_in = 1;
        job.abort_in_after = int(rng.below(uint32_t(job.table_bound)));
      }
      job.solo = false;
      jobs.push_back(job);
      Job after = suite.make(rng, "after adaptive abort " + std::to_string(i), n, random_mask(rng, n, 128),
                             random_llrs(rng, n, 0), 1 << rng.below(4));
      after.solo = false;
      jobs.push_back(after);
    }
    run_set(bench, suite, jobs, true);
  }

  // pattern attempts at every list size on noisy frames, alone, so decode cycles sum exactly
  {
    int changed = 0, patterns_run = 0;
    for (int list : {1, 2, 4, 8}) {
      std::vector<Job> jobs;
      const int count = quick ? 3 : 8;
      const int top = list == 1 ? std::min(kNMaxLog2, 11) : std::min(list_n_max(list), 9);
      for (int i = 0; i < count; ++i) {
        const int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
        const int k = 1 + int(rng.below((1u << n) - 1));
        const int t = 1 + int(rng.below(kChaseT));
        const int p = 1 + int(rng.below(std::min(1u << t, n > 7 ? 12u : 64u)));
        // every third job runs out of patterns, the others pass at a random one or before any
        const int patterns = i % 3 == 0 ? p : int(rng.below(uint32_t(p)));
        const bool adaptive = list > 1 && i % 2 == 1;
        const Job job = chase_job(suite, rng, n, k, list, adaptive, t, p, patterns);
        const size_t regular = adaptive ? 1 : 0;
        for (size_t a = regular + 1; a < job.attempts.size(); ++a) {
          ++patterns_run;
          changed += job.attempts[a].ranks.front() != job.attempts[regular].ranks.front();
        }
        jobs.push_back(job);
      }
      run_set(bench, suite, jobs, true);
    }
    // a pattern that decodes as the regular attempt did cannot show a missing override
    suite.reached(changed > 0, "chase: no pattern changed the decoded codeword, the override went untested",
                  "chase: " + std::to_string(changed) + " of " + std::to_string(patterns_run) +
                      " patterns decoded another codeword than their regular attempt");
  }

  // every attempt a job can have: the adaptive retry and 64 patterns, and 64 patterns at L = 1
  {
    std::vector<Job> jobs;
    const int n = kNMinLog2;
    const std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, 16, 2.0);
    jobs.push_back(suite.make_chase(rng, "chase 66 attempts n=32 L=2", n, code, noisy_codeword(rng, code, 0.0), 2, true,
                                    kChaseT, 64, 64));
    jobs.push_back(suite.make_chase(rng, "chase 65 attempts n=32 L=1", n, code, noisy_codeword(rng, code, 0.0), 1, false,
                                    kChaseT, 64, 64));
    run_set(bench, suite, jobs, true);
  }

  // decisions at the hand-off, so that a pattern starts while the selector still reads the
  // codeword of the attempt before it, and waits for the release to write partial sums
  {
    std::vector<Job> jobs;
    const int count = quick ? 6 : 16;
    for (int i = 0; i < count; ++i) {
      const int list = 1 << rng.below(4);
      const int top = list == 1 ? std::min(kNMaxLog2, 11) : std::min(list_n_max(list), 9);
      const int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
      const int t = 1 + int(rng.below(kChaseT));
      const int p = 1 + int(rng.below(std::min(1u << t, 8u)));
      const std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      Job job = suite.make_chase(rng,
                                 "chase early decision " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                                     std::to_string(list),
                                 n, frozen, random_llrs(rng, n, int(rng.below(4))), list, list > 1 && i % 3 == 0, t,
                                 p, int(rng.below(uint32_t(p + 1))));
      job.early_decision = true;
      job.read_delay = int(rng.below(3)) == 0 ? int(rng.below(300)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    const uint64_t early_before = bench.early_starts();
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
    const uint64_t early = bench.early_starts() - early_before;
    suite.reached(early > 0,
                  "chase early decision: no attempt started before the codeword release, the hold went untested",
                  "chase early decision: " + std::to_string(early) + " attempts started before the codeword release");
  }

  // Chase jobs and jobs without patterns back to back on the two buffers, switching N, each
  // next job entering as soon as the Chase job ends while its last codeword is still read
  {
    std::vector<Job> jobs;
    const int count = quick ? 10 : 30;
    for (int i = 0; i < count; ++i) {
      const int list = 1 << rng.below(4);
      const int top = list == 1 ? std::min(kNMaxLog2, 11) : std::min(list_n_max(list), 10);
      int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
      if (!jobs.empty() && n == jobs.back().n) n = n == kNMinLog2 ? n + 1 : n - 1;
      const std::string name = "chase back to back " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                               std::to_string(list);
      const std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      const std::vector<int8_t> channel = random_llrs(rng, n, int(rng.below(4)));
      Job job;
      if (i % 2 == 0 || rng.below(4) == 0) {
        const int t = 1 + int(rng.below(kChaseT));
        const int p = 1 + int(rng.below(std::min(1u << t, 6u)));
        job = suite.make_chase(rng, name + " T=" + std::to_string(t), n, frozen, channel, list, false, t, p,
                               int(rng.below(uint32_t(p + 1))));
      } else {
        job = suite.make(rng, name, n, frozen, channel, list);
      }
      job.read_delay = int(rng.below(4)) == 0 ? int(rng.below(200)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
  }

  // aborts in a pattern attempt and between two attempts, each followed by a plain job
  {
    std::vector<Job> jobs;
    const int count = quick ? 6 : 16;
    for (int i = 0; i < count; ++i) {
      const int list = 1 << (i % 4);
      const int n = std::min(8, list_n_max(std::max(list, 2)));
      const int t = 2 + int(rng.below(kChaseT - 1));
      const int p = 2 + int(rng.below((1u << t) - 1));
      const bool adaptive = list > 1 && i % 3 == 1;
      const int patterns = 1 + int(rng.below(uint32_t(std::min(p, 6))));
      const std::vector<uint8_t> frozen = random_mask(rng, n, 110);
      Job job = suite.make_chase(rng,
                                 "chase abort " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                                     std::to_string(list),
                                 n, frozen, random_llrs(rng, n, 1), list, adaptive, t, p, patterns);
      const int first_pattern = adaptive ? 2 : 1;
      const int last = int(job.attempts.size()) - 1;
      if (i % 4 == 3 && last > first_pattern) {
        job.abort_between = first_pattern + int(rng.below(uint32_t(last - first_pattern)));
        job.name += " between";
      } else {
        job.abort_in = first_pattern + int(rng.below(uint32_t(last - first_pattern + 1)));
        job.abort_in_after = int(rng.below(uint32_t(job.attempts[size_t(job.abort_in)].bound)));
        job.name += " in pattern " + std::to_string(job.attempts[size_t(job.abort_in)].pattern);
      }
      job.solo = false;
      jobs.push_back(job);
      Job after = suite.make(rng, "after chase abort " + std::to_string(i), n, random_mask(rng, n, 128),
                             random_llrs(rng, n, 0), 1 << rng.below(4));
      after.solo = false;
      jobs.push_back(after);
    }
    run_set(bench, suite, jobs, true);
  }

  // performance: (2048, 1723) at L = 4 with a constructed mask
  if (list_n_max(4) >= 11) {
    std::vector<Job> jobs;
    const std::vector<uint8_t> code = pcp::frozen_bhattacharyya(11, 1723, 2.0);
    jobs.push_back(suite.make(rng, "perf (2048, 1723) L=4", 11, code, noisy_codeword(rng, code, 3.0), 4));
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), false, true);
    suite.tally(jobs, results, false);
    std::printf("core: perf (2048, 1723) L=4: decode cycles %u, bound %" PRIu64 ", ratio %.4f\n", results[0].cycles,
                jobs[0].table_bound, double(results[0].cycles) / double(jobs[0].table_bound));
  }

  // performance: (32768, 29492) at L = 1 with a constructed mask
  if (kNMaxLog2 >= 15) {
    std::vector<Job> jobs;
    const std::vector<uint8_t> code = pcp::frozen_bhattacharyya(15, 29492, 2.0);
    jobs.push_back(suite.make(rng, "perf (32768, 29492)", 15, code, noisy_codeword(rng, code, 4.0)));
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), false, true);
    suite.tally(jobs, results, false);
    const Job& job = jobs[0];
    std::printf("core: perf (32768, 29492) L=1: decode cycles %u, model bound %" PRIu64
                ", ratio %.4f; table bound %" PRIu64 ", ratio %.4f\n",
                results[0].cycles, job.model_bound, double(results[0].cycles) / double(job.model_bound),
                job.table_bound, double(results[0].cycles) / double(job.table_bound));

    // back to back frames, each codeword read at one word a cycle while the next frame decodes
    std::vector<Job> frames;
    for (int i = 0; i < 4; ++i) {
      Job frame = suite.make(rng, "perf back to back " + std::to_string(i), 15, code, noisy_codeword(rng, code, 4.0));
      frame.solo = false;
      frames.push_back(frame);
    }
    results = bench.run(frames, watchdog_for(frames), false, false);
    suite.tally(frames, results, false);
    uint64_t worst = 0;
    for (const auto& r : results) worst = std::max<uint64_t>(worst, r.cycles);
    std::printf("core: perf back to back: worst decode cycles %" PRIu64 ", ratio %.4f to the table bound, "
                "%" PRIu64 " cycles for %zu frames\n",
                worst, double(worst) / double(job.table_bound), bench.last_run_cycles(), frames.size());
  }
}

// lists of 16 and 32 paths, and the list sizes below them where a case needs a comparison
std::vector<int> long_lists() { return {16, 32}; }

// every aligned block of 8 a REP-SPC node, so that the list forks in both halves of every node
std::vector<uint8_t> repspc_mask(pcp::Rng& rng, int n, uint32_t random_per_256) {
  const size_t length = size_t(1) << n;
  std::vector<uint8_t> frozen(length);
  for (size_t base = 0; base < length; base += 8) {
    const bool random = rng.below(256) < random_per_256;
    for (size_t i = 0; i < 8; ++i) frozen[base + i] = random ? uint8_t(rng.below(2)) : uint8_t((0xE8 >> (7 - i)) & 1);
  }
  return frozen;
}

// N = 32 with u0 the only information bit: the leaf IF at [0, 1] forks, and the penalties of the
// trailing rate-0 leaves decide the final order. The order right after the fork is worked out
// here from the f chain and the leaf IF penalties; the final rank 0 has x0 = u0.
bool dr37_reversed(const std::vector<int8_t>& channel, const std::vector<uint8_t>& rank0) {
  std::vector<int> alpha(channel.begin(), channel.end());
  while (alpha.size() > 2) {
    const size_t half = alpha.size() / 2;
    std::vector<int> left(half);
    for (size_t i = 0; i < half; ++i) left[i] = pcp::f_min_sum(alpha[i], alpha[i + half]);
    alpha = left;
  }
  auto penalty = [](int a, int beta) { return (a < 0 ? 1 : 0) != beta ? std::abs(a) : 0; };
  const int metric0 = penalty(alpha[0], 0) + penalty(alpha[1], 0);
  const int metric1 = penalty(alpha[0], 1) + penalty(alpha[1], 0);
  const int first = metric1 < metric0 ? 1 : 0;
  return rank0[0] != first;
}

void run_long_lists(Bench& bench, Suite& suite, bool quick) {
  pcp::Rng& rng = bench.rng();

  // random masks, constructed codes and node blocks at every length the build accepts
  for (int list : long_lists()) {
    for (int n = kNMinLog2; n <= list_n_max(list); ++n) {
      std::vector<Job> jobs;
      const std::string tail = " n=" + std::to_string(n) + " L=" + std::to_string(list);
      const int count = quick || n > 8 ? 1 : 2;
      for (int i = 0; i < count; ++i) {
        std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
        jobs.push_back(suite.make(rng, "list random " + mask_kind_name(frozen) + tail, n, frozen,
                                  random_llrs(rng, n, int(rng.below(4))), list));
        const int k = 1 + int(rng.below((1u << n) - 1));
        std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
        jobs.push_back(suite.make(rng, "list constructed K=" + std::to_string(k) + tail, n, code,
                                  noisy_codeword(rng, code, 0.5 * rng.below(8)), list));
        const int m = 1 + int(rng.below(uint32_t(n - 1)));
        jobs.push_back(suite.make(rng, "list blocks of 2^" + std::to_string(m) + tail, n, block_mask(rng, n, m),
                                  random_llrs(rng, n, 1), list));
      }
      run_set(bench, suite, jobs, true);
    }
  }

  // rate-1, REP and SPC roots at the longest code of each list size: 31 candidate steps at
  // L = 32, and K = N - 1 at N = 1,024, where every survivor of the root forks from path 0 (DR-35)
  for (int list : long_lists()) {
    const int n = list_n_max(list);
    const size_t length = size_t(1) << n;
    std::vector<uint8_t> all_info(length, 0), rep(length, 1), spc(length, 0);
    rep[length - 1] = 0;
    spc[0] = 1;
    std::vector<Job> jobs;
    for (int style = 0; style < 3; ++style) {
      if (quick && style != 1) continue;
      const std::string tail = " n=" + std::to_string(n) + " L=" + std::to_string(list) + " llr " + std::to_string(style);
      jobs.push_back(suite.make(rng, "list root rate-1" + tail, n, all_info, random_llrs(rng, n, style), list));
      jobs.push_back(suite.make(rng, "list root REP" + tail, n, rep, random_llrs(rng, n, style), list));
      jobs.push_back(suite.make(rng, "list root SPC" + tail, n, spc, random_llrs(rng, n, style), list));
    }
    run_set(bench, suite, jobs, true);
  }

  // REP, rate-1 and SPC leaves as right children after the list has forked, so that every
  // survivor reads its origin's leaf storage and sibling beta through its copied row
  for (int list : long_lists()) {
    const int top = list_n_max(list);
    for (int kind : {int(pcp::REC_REP), int(pcp::REC_RATE1), int(pcp::REC_SPC)}) {
      std::vector<Job> jobs;
      for (int m = kind == pcp::REC_SPC ? 2 : 1; m < top; ++m) {
        if (quick && m % 2 == 0) continue;
        const int low = std::max(kNMinLog2, m + 1);
        const int n = low + int(rng.below(uint32_t(std::min(top, low + 2) - low + 1)));
        jobs.push_back(suite.make(rng,
                                  std::string("right ") + leaf_name(kind) + " of 2^" + std::to_string(m) + " n=" +
                                      std::to_string(n) + " L=" + std::to_string(list),
                                  n, right_leaf_mask(rng, n, m, kind), random_llrs(rng, n, 1 + int(rng.below(2))),
                                  list));
      }
      run_set(bench, suite, jobs, false);
    }
  }

  // REP-SPC nodes forking in both halves of every node
  for (int list : long_lists()) {
    std::vector<Job> jobs;
    for (int n : {kNMinLog2, kNMinLog2 + 2, list_n_max(list)}) {
      if (n > list_n_max(list)) continue;
      const std::string tail = " n=" + std::to_string(n) + " L=" + std::to_string(list);
      jobs.push_back(suite.make(rng, "REP-SPC everywhere" + tail, n, repspc_mask(rng, n, 0),
                                random_llrs(rng, n, 1), list));
      jobs.push_back(suite.make(rng, "REP-SPC mixed" + tail, n, repspc_mask(rng, n, 96),
                                random_llrs(rng, n, int(rng.below(4))), list));
    }
    run_set(bench, suite, jobs, true);
  }

  // DR-37: the order that the selector reads must follow the trailing rate-0 leaves
  {
    const int n = kNMinLog2;
    std::vector<uint8_t> frozen(size_t(1) << n, 1);
    frozen[0] = 0;
    for (int list : {2, 8, 32}) {
      std::vector<Job> jobs;
      int reversed = 0, kept = 0;
      for (int tries = 0; tries < 4000 && (reversed < 3 || kept < 1); ++tries) {
        Job job = suite.make(rng, "DR-37 n=32 K=1 L=" + std::to_string(list), n, frozen, random_llrs(rng, n, 1), list);
        const bool flip = dr37_reversed(job.channel, job.ranks.front());
        if (flip ? reversed >= 3 : kept >= 1) continue;
        job.name += flip ? " reversed" : " kept";
        (flip ? reversed : kept) += 1;
        jobs.push_back(job);
      }
      if (reversed == 0) {
        ++suite.failed;
        std::printf("  DR-37 L=%d: no frame whose trailing rate-0 leaves reverse the order\n", list);
      }
      run_set(bench, suite, jobs, true, true);
    }
  }

  // back to back, switching L and N, each L = 16 or 32 job behind one whose codeword reads are
  // held back, so that its partial-sum writes wait for the release of 32 latched paths
  {
    std::vector<Job> jobs;
    const int count = quick ? 10 : 24;
    const int sizes[] = {1, 2, 4, 8, 16, 32};
    for (int i = 0; i < count; ++i) {
      const int list = i % 2 == 1 ? 16 << rng.below(2) : sizes[rng.below(6)];
      const int top = list == 1 ? std::min(kNMaxLog2, 11) : std::min(list_n_max(list), 10);
      const int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
      std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      Job job = suite.make(rng, "long list back to back " + std::to_string(i) + " n=" + std::to_string(n) +
                                    " L=" + std::to_string(list),
                           n, frozen, random_llrs(rng, n, int(rng.below(4))), list);
      job.read_delay = i % 2 == 0 ? 300 + int(rng.below(1500)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
    suite.tally(jobs, results, false);
    int held = 0, long_jobs = 0;
    for (size_t i = 0; i < jobs.size(); ++i) {
      long_jobs += jobs[i].list >= 16;
      held += jobs[i].list >= 16 && results[i].status == kStOk && results[i].cycles > jobs[i].table_bound;
    }
    suite.reached(held > 0, "long list back to back: no L = 16 or 32 job waited for a codeword release",
                  "long list back to back: " + std::to_string(held) + " of " + std::to_string(long_jobs) +
                      " jobs at L = 16 or 32 waited for a codeword release");
  }

  // abort at every cycle of L = 32 jobs, in the candidate steps and row copies of a rate-1 root
  // with 31 steps and of rate-1 and SPC halves, each followed by a waiting job whose charge is exact
  {
    const std::vector<uint8_t> root(size_t(1) << kNMinLog2, 0);
    std::vector<uint8_t> halves = root;
    halves[halves.size() / 2] = 1;
    int64_t worst = abort_sweep(bench, suite, root, 32, "L=32", " root", 6, 2, quick);
    worst = std::max(worst, abort_sweep(bench, suite, halves, 32, "L=32", " halves", 6, 2, quick));
    std::printf("core: L=32 abort: worst %" PRId64 " cycles from the abort to the token, limit %" PRId64 "\n", worst,
                kAbortLatency);
  }

  // adaptive jobs at Lmax 16 and 32: a retry or a release, alone, and aborts between the
  // attempts and inside the retry, each followed by a plain job
  {
    std::vector<Job> jobs;
    const int count = quick ? 4 : 8;
    for (int i = 0; i < count; ++i) {
      const int list = 16 << (i % 2);
      const int n = kNMinLog2 + int(rng.below(uint32_t(std::min(list_n_max(list), 9) - kNMinLog2 + 1)));
      jobs.push_back(adaptive_job(suite, rng, n, list, i % 4 != 3));
    }
    run_set(bench, suite, jobs, true);

    jobs.clear();
    for (int i = 0; i < 4; ++i) {
      const int list = 16 << (i % 2);
      const int n = std::min(8, list_n_max(list));
      Job job = suite.make_adaptive(rng, "adaptive abort " + std::to_string(i) + " n=" + std::to_string(n) + " L=" +
                                             std::to_string(list),
                                    n, random_mask(rng, n, 110), random_llrs(rng, n, 1), list, true);
      if (i < 2) {
        job.abort_between = 0;
      } else {
        job.abort_in = 1;
        job.abort_in_after = int(rng.below(uint32_t(job.attempts[1].bound)));
      }
      job.solo = false;
      jobs.push_back(job);
      int after_list = 1 << rng.below(6);
      while (after_list > 1 && list_n_max(after_list) < n) after_list /= 2;
      Job after = suite.make(rng, "after adaptive abort " + std::to_string(i), n, random_mask(rng, n, 128),
                             random_llrs(rng, n, 0), after_list);
      after.solo = false;
      jobs.push_back(after);
    }
    run_set(bench, suite, jobs, true);
  }

  // Chase patterns at the list size of the last regular attempt, L = 16 or 32 or the retry at
  // Lmax, alone so that decode cycles sum exactly
  {
    std::vector<Job> jobs;
    const int count = quick ? 4 : 8;
    for (int i = 0; i < count; ++i) {
      const int list = 16 << (i % 2);
      const int n = kNMinLog2 + int(rng.below(uint32_t(std::min(list_n_max(list), 8) - kNMinLog2 + 1)));
      const int k = 1 + int(rng.below((1u << n) - 1));
      const int t = 1 + int(rng.below(kChaseT));
      const int p = 1 + int(rng.below(std::min(1u << t, 6u)));
      const int patterns = i % 3 == 0 ? p : int(rng.below(uint32_t(p)));
      jobs.push_back(chase_job(suite, rng, n, k, list, i % 2 == 0, t, p, patterns));
    }
    run_set(bench, suite, jobs, true);
  }

  // the decode cycles of the longest lists against the bound, the ratio that the bound implies
  for (int list : long_lists()) {
    const int n = list_n_max(list);
    const int k = (1 << n) * 3 / 4;
    std::vector<Job> jobs;
    const std::vector<uint8_t> code = pcp::frozen_bhattacharyya(n, k, 2.0);
    jobs.push_back(suite.make(rng, "perf (" + std::to_string(1 << n) + ", " + std::to_string(k) + ") L=" +
                                       std::to_string(list),
                              n, code, noisy_codeword(rng, code, 3.0), list));
    std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), false, true);
    suite.tally(jobs, results, false);
    std::printf("core: perf (%d, %d) L=%d: decode cycles %u, bound %" PRIu64 ", ratio %.4f\n", 1 << n, k, list,
                results[0].cycles, jobs[0].table_bound, double(results[0].cycles) / double(jobs[0].table_bound));
  }
}

// the nodes of a schedule in record order, each with its length
struct Node {
  uint8_t kind = 0;
  int length = 0;
};

void walk_nodes(const std::vector<uint8_t>& records, size_t& next, int length, std::vector<Node>& nodes) {
  const uint8_t kind = records.at(next++);
  nodes.push_back({kind, length});
  if (kind != pcp::REC_INTERNAL) return;
  walk_nodes(records, next, length / 2, nodes);
  walk_nodes(records, next, length / 2, nodes);
}

std::vector<Node> schedule_nodes(const std::vector<uint8_t>& records, int n) {
  std::vector<Node> nodes;
  size_t next = 0;
  walk_nodes(records, next, 1 << n, nodes);
  return nodes;
}

// steps of a packed job placed in decode cycles by the charges of the packed cycle bound
enum StepClass { kOtherStep, kPackedStep, kFrameStep };

struct Step {
  uint64_t start = 0;
  uint64_t end = 0;
  StepClass kind = kOtherStep;
};

uint64_t div_up(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

void walk_steps(const std::vector<uint8_t>& records, size_t& next, uint64_t length, uint64_t frames,
                std::vector<Step>& steps) {
  const uint8_t kind = records.at(next++);
  const uint64_t lanes = kLanes;
  const StepClass shape = length <= lanes ? kPackedStep : kFrameStep;
  const uint64_t words = div_up(frames * length, 2 * lanes);
  auto add = [&](uint64_t cycles, StepClass c) {
    const uint64_t start = steps.empty() ? 0 : steps.back().end;
    steps.push_back({start, start + cycles, c});
  };
  switch (kind) {
    case pcp::REC_INTERNAL: {
      const uint64_t step = div_up(frames * (length / 2), lanes);
      add(step, shape);
      walk_steps(records, next, length / 2, frames, steps);
      add(step, shape);
      walk_steps(records, next, length / 2, frames, steps);
      break;
    }
    case pcp::REC_RATE0: add(1, kOtherStep); break;
    case pcp::REC_RATE1: add(length >= 256 ? std::max<uint64_t>(words, 3) : words, shape); break;
    case pcp::REC_REP:
    case pcp::REC_SPC: add(words + 4, shape); break;
    case pcp::REC_REPSPC: add(div_up(frames * 8, 2 * lanes) + 1, kPackedStep); break;
    default: add(div_up(frames * 2, 2 * lanes), kPackedStep); break;
  }
}

std::vector<Step> packed_steps(const std::vector<uint8_t>& records, int n, int frames) {
  std::vector<Step> steps;
  size_t next = 0;
  walk_steps(records, next, uint64_t(1) << n, uint64_t(frames), steps);
  return steps;
}

// The last leaf lies on the right spine, and the last 2^s bits of the codeword are the partial
// sum of the spine's node of 2^s, so its alpha follows from the channel and the decoded codeword.
// Gives 1 when that SPC leaf flips its weakest position, 0 when not, and -1 when the decoded
// leaf is not the SPC rule's result for that alpha.
int last_spc_flip(const std::vector<int8_t>& channel, const std::vector<uint8_t>& codeword, size_t length) {
  std::vector<int> alpha(channel.begin(), channel.end());
  std::vector<uint8_t> beta = codeword;
  while (alpha.size() > length) {
    const size_t half = alpha.size() / 2;
    std::vector<int> right(half);
    for (size_t i = 0; i < half; ++i) right[i] = pcp::g_sum(alpha[i], alpha[i + half], beta[i] ^ beta[i + half]);
    alpha = right;
    beta.erase(beta.begin(), beta.begin() + long(half));
  }
  std::vector<uint8_t> leaf(length);
  uint8_t parity = 0;
  size_t weakest = 0;
  for (size_t i = 0; i < length; ++i) {
    leaf[i] = alpha[i] < 0 ? 1 : 0;
    parity ^= leaf[i];
    if (std::abs(alpha[i]) < std::abs(alpha[weakest])) weakest = i;
  }
  if (parity) leaf[weakest] ^= 1;
  return leaf == beta ? parity : -1;
}

std::vector<int> frame_counts(int n) {
  std::vector<int> counts;
  for (int f : kFrameCounts) {
    if (packed_fits(n, f)) counts.push_back(f);
  }
  return counts;
}

std::vector<std::vector<int8_t>> random_frames(pcp::Rng& rng, int n, int frames, int style) {
  std::vector<std::vector<int8_t>> out;
  for (int i = 0; i < frames; ++i) out.push_back(random_llrs(rng, n, style < 0 ? int(rng.below(4)) : style));
  return out;
}

// a small job of any kind, F = 1 or packed, that must decode exactly after an abort
Job follow_up(Suite& suite, pcp::Rng& rng, const std::string& name, int kind) {
  const int n = kNMinLog2 + int(rng.below(3));
  const std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
  if (kind == 0) {
    const std::vector<int> counts = frame_counts(n);
    const int f = counts[rng.below(uint32_t(counts.size()))];
    return suite.make_packed(rng, name + " n=" + std::to_string(n), n, frozen, random_frames(rng, n, f, -1));
  }
  const int list = kind == 1 ? 1 : 2 << rng.below(4);
  return suite.make(rng, name + " n=" + std::to_string(n) + " L=" + std::to_string(list), n, frozen,
                    random_llrs(rng, n, int(rng.below(4))), list);
}

const char* record_name(int kind) {
  switch (kind) {
    case pcp::REC_INTERNAL: return "internal";
    case pcp::REC_RATE0: return "rate-0";
    case pcp::REC_RATE1: return "rate-1";
    case pcp::REC_REP: return "REP";
    case pcp::REC_SPC: return "SPC";
    case pcp::REC_REPSPC: return "REP-SPC";
    default: return "leaf IF";
  }
}

void run_packed(Bench& bench, Suite& suite, bool quick) {
  pcp::Rng& rng = bench.rng();
  int lanes_log2 = 0;
  while ((1 << lanes_log2) < kLanes) ++lanes_log2;

  // noiseless and noisy frames at every length and frame count that the build takes
  int walk_errors = 0;
  for (int n = kNMinLog2; n <= 12; ++n) {
    std::vector<Job> jobs;
    for (int f : frame_counts(n)) {
      for (int draw = 0; draw < (quick ? 2 : 4); ++draw) {
        const int noisy = draw % 2;
        std::vector<uint8_t> frozen;
        if ((f + draw / 2 + noisy) % 2 == 0) {
          frozen = random_mask(rng, n, rng.below(257));
        } else {
          frozen = pcp::frozen_bhattacharyya(n, 1 + int(rng.below(1u << n)), 2.0);
        }
        std::vector<std::vector<int8_t>> frames;
        for (int i = 0; i < f; ++i) {
          frames.push_back(noisy ? noisy_codeword(rng, frozen, 0.5 * rng.below(9)) : noiseless_frame(rng, frozen));
        }
        const std::string name = std::string(noisy ? "packed noisy " : "packed noiseless ") + mask_kind_name(frozen) +
                                 " n=" + std::to_string(n);
        jobs.push_back(suite.make_packed(rng, name, n, frozen, frames));
        const std::vector<Step> steps = packed_steps(jobs.back().records, n, f);
        walk_errors += steps.back().end != jobs.back().table_bound;
      }
    }
    if (!jobs.empty()) run_set(bench, suite, jobs, true);
  }
  suite.reached(walk_errors == 0, "packed: the step walk of the testbench differs from the model's bound",
                "packed: the step walk of every job totals the model's bound");

  // DR-40: REP, SPC and rate-1 roots, whose reductions must stay within each frame
  {
    int split = 0;
    for (int n = kNMinLog2; n <= kNMinLog2 + 1; ++n) {
      const size_t length = size_t(1) << n;
      std::vector<uint8_t> all_info(length, 0), rep(length, 1), spc(length, 0);
      rep[length - 1] = 0;
      spc[0] = 1;
      std::vector<Job> jobs;
      for (int f : {2, 3, 32}) {
        if (!packed_fits(n, f)) continue;
        for (int style = 0; style < 2; ++style) {
          const std::string tail = " n=" + std::to_string(n) + (style ? " weak llrs" : " mixed llrs");
          for (int root = 0; root < 3; ++root) {
            std::vector<std::vector<int8_t>> frames;
            for (int i = 0; i < f; ++i) frames.push_back(random_llrs(rng, n, style ? 2 : i % 3));
            const std::vector<uint8_t>& frozen = root == 0 ? all_info : root == 1 ? rep : spc;
            jobs.push_back(suite.make_packed(rng, std::string(root == 0 ? "packed root rate-1" : root == 1 ?
                                                              "packed root REP" : "packed root SPC") + tail,
                                             n, frozen, frames));
            if (root == 1) {
              int ones = 0;
              for (const auto& cw : jobs.back().ranks) ones += cw.back();
              split += ones > 0 && ones < f;
            }
          }
        }
      }
      run_set(bench, suite, jobs, true);
    }
    suite.reached(split > 0, "packed roots: no REP root job had frames of both decisions",
                  "packed roots: " + std::to_string(split) + " REP root jobs had frames of both decisions");
  }

  // DR-39: noisy frames whose last leaf is an SPC node of 4 or 8, flipped in some frames and not others
  {
    int flipped = 0, kept = 0, jobs_mixed = 0, jobs_made = 0, rule_errors = 0;
    for (int n = kNMinLog2; n <= kNMinLog2 + 2; ++n) {
      std::vector<Job> jobs;
      for (int m = 2; m <= 3; ++m) {
        for (int f : frame_counts(n)) {
          if (quick && f == 31) continue;
          const size_t length = size_t(1) << n, leaf = size_t(1) << m;
          std::vector<uint8_t> frozen;
          for (int tries = 0; tries < 100; ++tries) {
            frozen = tries % 2 ? random_mask(rng, n, rng.below(257))
                               : pcp::frozen_bhattacharyya(n, int(length / 4 + rng.below(uint32_t(length / 2))), 2.0);
            for (size_t i = length - leaf; i < length; ++i) frozen[i] = i == length - leaf ? 1 : 0;
            const std::vector<Node> nodes = schedule_nodes(pcp::compile_profile(frozen), n);
            if (nodes.back().kind == pcp::REC_SPC && nodes.back().length == int(leaf)) break;
          }
          Job job;
          int job_flips = 0, job_kept = 0;
          for (int tries = 0; tries < 60; ++tries) {
            std::vector<std::vector<int8_t>> frames;
            for (int i = 0; i < f; ++i) frames.push_back(noisy_codeword(rng, frozen, -1.0 + 0.5 * rng.below(7)));
            job = suite.make_packed(rng, "packed SPC(" + std::to_string(leaf) + ") last n=" + std::to_string(n), n,
                                    frozen, frames);
            job_flips = job_kept = 0;
            for (int i = 0; i < f; ++i) {
              const int flip = last_spc_flip(frames[size_t(i)], job.ranks[size_t(i)], leaf);
              rule_errors += flip < 0;
              (flip == 1 ? job_flips : job_kept) += 1;
            }
            if (job_flips > 0 && job_kept > 0) break;
          }
          const Node last = schedule_nodes(job.records, n).back();
          rule_errors += last.kind != pcp::REC_SPC || last.length != int(leaf);
          job.name += " flips " + std::to_string(job_flips);
          flipped += job_flips;
          kept += job_kept;
          jobs_mixed += job_flips > 0 && job_kept > 0;
          ++jobs_made;
          jobs.push_back(job);
        }
      }
      run_set(bench, suite, jobs, true);
    }
    suite.reached(rule_errors == 0 && jobs_mixed == jobs_made,
                  "packed SPC leaves: " + std::to_string(jobs_mixed) + " of " + std::to_string(jobs_made) +
                      " jobs had frames with and without a flip, " + std::to_string(rule_errors) +
                      " leaves disagreed with the SPC rule",
                  "packed SPC leaves: " + std::to_string(flipped) + " frames flipped and " + std::to_string(kept) +
                      " kept their parity in " + std::to_string(jobs_made) + " jobs, each with both");
  }

  // every node kind at every packed length
  for (int m = 1; m <= lanes_log2; ++m) {
    const int length = 1 << m;
    std::vector<int> kinds = {pcp::REC_RATE0, pcp::REC_RATE1, pcp::REC_REP};
    if (length == 2) kinds.push_back(pcp::REC_LEAF_IF);
    if (length >= 4) kinds.push_back(pcp::REC_SPC);
    if (length >= 4) kinds.push_back(pcp::REC_INTERNAL);
    if (length == 8) kinds.push_back(pcp::REC_REPSPC);
    std::vector<int> seen(8, 0);
    std::vector<Job> jobs;
    for (int i = 0; i < 12; ++i) {
      bool all = true;
      for (int kind : kinds) all = all && seen[size_t(kind)] > 0;
      if (all && i >= (quick ? 1 : 2)) break;
      const int f = kFrameCounts[rng.below(5)];
      const int low = std::max(kNMinLog2, m + 1);
      int high = std::min(10, low + 2);
      while (high > low && !packed_fits(high, f)) --high;
      if (!packed_fits(low, f)) continue;
      const int n = low + int(rng.below(uint32_t(high - low + 1)));
      const std::vector<uint8_t> frozen = block_mask(rng, n, m);
      jobs.push_back(suite.make_packed(rng, "packed blocks of 2^" + std::to_string(m) + " n=" + std::to_string(n), n,
                                       frozen, random_frames(rng, n, f, -1)));
      for (const Node& node : schedule_nodes(jobs.back().records, n)) {
        if (node.length == length) ++seen[node.kind];
      }
    }
    run_set(bench, suite, jobs, false);
    std::string missing, found;
    for (int kind : kinds) {
      const std::string name = std::string(record_name(kind)) + " " + std::to_string(seen[size_t(kind)]);
      (seen[size_t(kind)] ? found : missing) += (seen[size_t(kind)] ? found : missing).empty() ? name : ", " + name;
    }
    suite.reached(missing.empty(),
                  "packed blocks of " + std::to_string(length) + ": no node of kind " + missing,
                  "packed blocks of " + std::to_string(length) + ": nodes by kind " + found);
  }

  // aborts: at the load of the token, and at every cycle of jobs with per-frame and packed steps,
  // each followed by a job that decodes exactly
  {
    const int shapes[][2] = {{lanes_log2 + 2, 3}, {kNMinLog2, 32}};
    std::vector<int> landed(3, 0);
    int at_load = 0;
    int64_t worst = 0;
    for (const auto& shape : shapes) {
      const int n = shape[0], f = shape[1];
      if (!packed_fits(n, f)) continue;
      const std::vector<uint8_t> frozen = random_mask(rng, n, 100);
      const std::string tail = " n=" + std::to_string(n);
      const Job probe = suite.make_packed(rng, "abort probe", n, frozen, random_frames(rng, n, f, 1));
      const std::vector<Step> steps = packed_steps(probe.records, n, f);
      const int span = int(probe.table_bound) + 4;
      for (int at = -1; at < span; ++at) {
        std::vector<Job> jobs;
        Job job = suite.make_packed(rng, "packed abort at " + std::to_string(at) + tail, n,
                                    frozen, random_frames(rng, n, f, 1));
        job.abort_early = at < 0;
        job.abort_after = at;
        job.solo = false;
        jobs.push_back(job);
        jobs.push_back(follow_up(suite, rng, "after packed abort at " + std::to_string(at), (at + 3) % 3));
        std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), false, false);
        suite.tally(jobs, results, false);
        if (results[0].abort_at >= 0 && results[0].out_at >= 0) {
          worst = std::max(worst, results[0].out_at - results[0].abort_at);
        }
        // the step in progress when the abort took hold, from the decode cycles of the aborted token
        const uint64_t decoded = results[0].cycles;
        if (at < 0 || decoded == 0) {
          ++at_load;
        } else {
          for (const Step& step : steps) {
            if (decoded - 1 >= step.start && decoded - 1 < step.end) ++landed[size_t(step.kind)];
          }
        }
      }
    }
    std::printf("core: packed abort: %d before the first step, %d in packed steps, %d in per-frame steps, %d in "
                "rate-0 leaves; worst %" PRId64 " cycles from the abort to the token, limit %" PRId64 "\n",
                at_load, landed[kPackedStep], landed[kFrameStep], landed[kOtherStep], worst, kAbortLatency);
  }

  // back to back with every llr saturated: a packed job, an L = 32 job and a job at N_MAX, both orders
  if (kNMaxLog2 >= 15) {
    for (int order = 0; order < 2; ++order) {
      std::vector<Job> jobs;
      jobs.push_back(suite.make_packed(rng, "packed back to back n=5", kNMinLog2,
                                       random_mask(rng, kNMinLog2, rng.below(257)),
                                       random_frames(rng, kNMinLog2, 32, 0)));
      jobs.push_back(suite.make(rng, "list back to back n=10 L=32", 10, random_mask(rng, 10, rng.below(257)),
                                random_llrs(rng, 10, 0), 32));
      jobs.push_back(suite.make(rng, "back to back n=15", 15, random_mask(rng, 15, rng.below(257)),
                                random_llrs(rng, 15, 0)));
      if (order) std::reverse(jobs.begin(), jobs.end());
      for (auto& job : jobs) job.solo = false;
      std::vector<Result> results = bench.run(jobs, watchdog_for(jobs), true, false);
      suite.tally(jobs, results, true);
    }
  }

  // packed jobs of any frame count and single-frame jobs back to back, codeword reads held back
  {
    std::vector<Job> jobs;
    const int count = quick ? 16 : 40;
    for (int i = 0; i < count; ++i) {
      const bool packed = i % 3 != 2;
      const int list = packed ? 1 : 1 << rng.below(4);
      const int top = std::min(kNMaxLog2 - 1, list == 1 ? 12 : list_n_max(list));
      const int n = kNMinLog2 + int(rng.below(uint32_t(top - kNMinLog2 + 1)));
      const std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(257));
      const std::string name = "mixed back to back " + std::to_string(i) + " n=" + std::to_string(n);
      Job job;
      if (packed) {
        const int most = std::min(pcp::FRAMES_MAX, 1 << (kNMaxLog2 - n));
        const int f = 2 + int(rng.below(uint32_t(most - 1)));
        job = suite.make_packed(rng, name, n, frozen, random_frames(rng, n, f, -1));
      } else {
        job = suite.make(rng, name + " L=" + std::to_string(list), n, frozen, random_llrs(rng, n, int(rng.below(4))),
                         list);
      }
      job.read_delay = rng.below(3) == 0 ? int(rng.below(1500)) : 0;
      job.solo = false;
      jobs.push_back(job);
    }
    // a packed job passed through keeps its place in the order
    jobs[4].status = kStInvalid;
    uint64_t watchdog = watchdog_for(jobs);
    for (const auto& job : jobs) watchdog += uint64_t(job.read_delay);
    std::vector<Result> results = bench.run(jobs, watchdog, true, false);
    suite.tally(jobs, results, false);
    int held = 0;
    for (size_t i = 0; i < jobs.size(); ++i) {
      held += jobs[i].frames > 1 && results[i].status == kStOk && results[i].cycles > jobs[i].table_bound;
    }
    suite.reached(held > 0, "mixed back to back: no packed job waited for a codeword release",
                  "mixed back to back: " + std::to_string(held) + " packed jobs waited for a codeword release");
  }

  // a job behind one whose codeword the selector still holds, packed on either side
  {
    std::vector<Job> jobs;
    for (int pair = 0; pair < 4; ++pair) {
      const bool packed_first = pair >= 2;
      for (int side = 0; side < 2; ++side) {
        const bool packed = (side == 0) == packed_first || pair == 3;
        const int n = packed ? kNMinLog2 + int(rng.below(3)) : kNMinLog2 + 2 + int(rng.below(3));
        const std::vector<uint8_t> frozen = random_mask(rng, n, rng.below(200));
        const std::string name = std::string(side ? "behind a held codeword " : "held codeword ") +
                                 std::to_string(pair) + " n=" + std::to_string(n);
        if (packed) {
          const std::vector<int> counts = frame_counts(n);
          jobs.push_back(suite.make_packed(rng, name, n, frozen,
                                           random_frames(rng, n, counts[rng.below(uint32_t(counts.size()))], -1)));
        } else {
          jobs.push_back(suite.make(rng, name + " L=" + std::to_string(pair == 1 ? 8 : 1), n, frozen,
                                    random_llrs(rng, n, int(rng.below(4))), pair == 1 ? 8 : 1));
        }
      }
      Job& held = jobs[jobs.size() - 2];
      held.read_delay = int(4 * jobs.back().table_bound) + 200;
    }
    uint64_t watchdog = watchdog_for(jobs);
    for (auto& job : jobs) {
      job.solo = false;
      watchdog += uint64_t(job.read_delay);
    }
    std::vector<Result> results = bench.run(jobs, watchdog, false, false);
    suite.tally(jobs, results, false);
    int packed_waited = 0, after_packed_waited = 0;
    for (size_t i = 1; i < jobs.size(); i += 2) {
      const bool waited = results[i].status == kStOk && results[i].cycles > jobs[i].table_bound;
      packed_waited += waited && jobs[i].frames > 1;
      after_packed_waited += waited && jobs[i - 1].frames > 1;
    }
    suite.reached(packed_waited > 0 && after_packed_waited > 0,
                  "held codeword: a packed job or a job behind one never waited for the codeword release",
                  "held codeword: " + std::to_string(packed_waited) + " packed jobs and " +
                      std::to_string(after_packed_waited) + " jobs behind packed ones waited for the release");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool quick = false;
  bool long_only = false;
  bool fail_fast = false;
  bool packed = false;
  bool trace = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+quick") == 0) quick = true;
    if (std::strcmp(argv[i], "+part=long") == 0) long_only = true;
    if (std::strcmp(argv[i], "+fail_fast") == 0) fail_fast = true;
    if (std::strcmp(argv[i], "+packed") == 0) packed = true;
    if (std::strcmp(argv[i], "+trace") == 0) trace = true;
  }
  std::printf("core: lanes %d, n max %d, seed %" PRIu64 "%s\n", kLanes, 1 << kNMaxLog2, seed,
              packed ? ", packed jobs only" : long_only ? ", lists of 16 and 32 paths only" : "");

  Bench bench(seed);
  bench.set_trace(trace);
  Suite suite;
  suite.fail_fast = fail_fast;

  if (packed) {
    run_packed(bench, suite, quick);
  } else {
    if (!long_only) run_released_sizes(bench, suite, quick);
    run_long_lists(bench, suite, quick);
  }

  bench.write_coverage("coverage.dat");
  std::printf("core: %d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed == 0 ? 0 : 1;
}
