#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_llr_rank.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace {

constexpr int kNMaxLog2 = PCP_N_MAX_LOG2;
constexpr int kNMax = 1 << kNMaxLog2;
constexpr int kChunk = 16;
constexpr int kLlrW = 6;
constexpr int kSet = 6;
constexpr int kSat = 31;

using pcp::get_bits;
using pcp::put_bits;

enum Kind { RANDOM, WIDE, EQUAL, SATURATED, NARROW, COMBINED, KINDS };

const char* kind_name(int kind) {
  static const char* names[] = {"random", "wide", "equal", "saturated", "narrow", "combined"};
  return names[kind];
}

struct Frame {
  int n = 0;
  int e = 0;
  bool puncture = false;
  int kind = RANDOM;
  std::vector<int> llr;  // the N values written into the channel buffer
};

int saturate(int value) { return std::clamp(value, -kSat, kSat); }

bool sent(const Frame& frame, int pos) {
  const int first = frame.puncture ? frame.n - frame.e : 0;
  return pos >= first && pos < first + frame.e;
}

// the T lowest (|l_i|, i) over the transmitted positions
std::vector<int> reference_rank(const Frame& frame) {
  std::vector<std::pair<int, int>> keys;
  for (int pos = 0; pos < frame.n; pos++) {
    if (sent(frame, pos)) keys.emplace_back(std::abs(frame.llr[pos]), pos);
  }
  std::sort(keys.begin(), keys.end());
  std::vector<int> ranked;
  for (size_t k = 0; k < keys.size() && k < kSet; k++) ranked.push_back(keys[k].second);
  return ranked;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vpcp_llr_rank(context)) {}
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  void reset() {
    idle_inputs();
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  void idle_inputs() {
    dut_->clear_i = 0;
    dut_->clear_buf_i = 0;
    dut_->load_i = 0;
    dut_->load_buf_i = 0;
    dut_->chunk_valid_i = 0;
    dut_->chunk_idx_i = 0;
    dut_->sent_first_i = 0;
    dut_->sent_end_i = 0;
    std::memset(&dut_->chunk_llr_i, 0, sizeof(dut_->chunk_llr_i));
  }

  // inputs settle before the rising edge, so that the assertions sample them
  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    cycles_++;
  }

  std::vector<int> rank(int buffer) const {
    std::vector<int> positions;
    for (int k = 0; k < kSet; k++) {
      positions.push_back(int(get_bits(dut_->rank_o, (buffer * kSet + k) * kNMaxLog2, kNMaxLog2)));
    }
    return positions;
  }

  // Loads one frame into a buffer, with random gaps between chunks. A frame given a kill point
  // drops out of the load with chunks still in flight, as a failed or aborted load does.
  // Returns false when the other buffer's set moved or the stage did not go idle.
  bool load(const Frame& frame, int buffer, std::mt19937& rng, int gap_percent, int kill_chunk) {
    const std::vector<int> other = rank(1 - buffer);
    bool ok = true;

    idle_inputs();
    dut_->clear_i = 1;
    dut_->clear_buf_i = buffer;
    tick();
    dut_->clear_i = 0;
    for (int i = int(rng() % 3); i > 0; i--) tick();

    const int first = frame.puncture ? frame.n - frame.e : 0;
    dut_->load_i = 1;
    dut_->load_buf_i = buffer;
    dut_->sent_first_i = first;
    dut_->sent_end_i = first + frame.e;
    const int chunks = frame.n / kChunk;
    for (int chunk = 0; chunk < chunks; chunk++) {
      while (int(rng() % 100) < gap_percent) {
        dut_->chunk_valid_i = 0;
        tick();
      }
      if (chunk == kill_chunk) break;
      dut_->chunk_valid_i = 1;
      dut_->chunk_idx_i = chunk;
      for (int lane = 0; lane < kChunk; lane++) {
        put_bits(dut_->chunk_llr_i, lane * kLlrW, kLlrW, uint64_t(frame.llr[chunk * kChunk + lane]));
      }
      tick();
    }
    dut_->chunk_valid_i = 0;

    if (kill_chunk >= 0) {
      dut_->load_i = 0;
      tick();
    } else {
      int wait = 0;
      while (!dut_->idle_o && wait < 8) {
        tick();
        wait++;
      }
      if (!dut_->idle_o) {
        std::printf("  stage not idle %d cycles after the last chunk\n", wait);
        ok = false;
      }
      dut_->load_i = 0;
      tick();
    }

    if (rank(1 - buffer) != other) {
      std::printf("  the set of buffer %d changed during a load of buffer %d\n", 1 - buffer, buffer);
      ok = false;
    }
    return ok;
  }

  uint64_t cycles() const { return cycles_; }

 private:
  Vpcp_llr_rank* dut_;
  uint64_t cycles_ = 0;
};

Frame make_frame(std::mt19937& rng, int n, int e, bool puncture, int kind) {
  Frame frame;
  frame.n = n;
  frame.e = e;
  frame.puncture = puncture;
  frame.kind = kind;
  frame.llr.resize(n);

  const int level = int(rng() % (kSat + 1));
  for (int pos = 0; pos < n; pos++) {
    const int sign = (rng() & 1) ? -1 : 1;
    int value = 0;
    switch (kind) {
      case RANDOM: value = int(rng() % (2 * kSat + 1)) - kSat; break;
      case WIDE: value = saturate(int(int8_t(rng()))); break;
      case EQUAL: value = sign * level; break;
      case SATURATED: value = sign * kSat; break;
      case NARROW: value = sign * int(rng() % 3); break;
      default: {
        // the front end's combining sum: a saturated channel byte plus a stored byte
        const int channel = sent(frame, pos) ? saturate(int(int8_t(rng()))) : (puncture ? 0 : kSat);
        value = saturate(channel + int(int8_t(rng())));
        break;
      }
    }
    // removed positions hold the forced value, or any value after combining
    if (!sent(frame, pos) && kind != COMBINED) value = puncture ? 0 : kSat;
    frame.llr[pos] = value;
  }
  return frame;
}

bool check(const Frame& frame, const std::vector<int>& got) {
  const std::vector<int> want = reference_rank(frame);
  bool match = true;
  for (size_t k = 0; k < want.size(); k++) match = match && got[k] == want[k];
  if (!match) {
    std::printf("  N = %d, E = %d, %s, %s frame:", frame.n, frame.e, frame.puncture ? "punctured" : "shortened",
                kind_name(frame.kind));
    for (size_t k = 0; k < want.size(); k++) std::printf(" %d/%d", got[k], want[k]);
    std::printf(" (got/expected)\n");
  }
  return match;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint32_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 0));
  }
  const bool quick = context->commandArgsPlusMatch("quick")[0] != 0;
  std::mt19937 rng(seed);

  int passed = 0;
  int failed = 0;
  auto record = [&](bool ok) { ok ? passed++ : failed++; };

  {
    Bench bench(context.get());
    bench.reset();

    // buffers start empty, so both read as position 0
    bool empty = true;
    for (int buffer = 0; buffer < 2; buffer++) {
      for (int pos : bench.rank(buffer)) empty = empty && pos == 0;
    }
    if (!empty) std::printf("  a set is not empty after reset\n");
    record(empty);

    std::vector<int> sizes;
    for (int log2 = 5; log2 <= kNMaxLog2; log2++) sizes.push_back(1 << log2);

    // every length and kind, with E at its limits and in between
    int buffer = 0;
    for (int n : sizes) {
      std::vector<int> lengths = {n, 1, kSet - 1, kSet, kSet + 1, n - 1, 1 + int(rng() % n)};
      if (quick) lengths = {n, kSet, 1 + int(rng() % n)};
      for (int kind = 0; kind < KINDS; kind++) {
        for (size_t i = 0; i < lengths.size(); i++) {
          for (bool puncture : {false, true}) {
            const Frame frame = make_frame(rng, n, std::clamp(lengths[i], 1, n), puncture, kind);
            bool ok = bench.load(frame, buffer, rng, (i % 2) ? 30 : 0, -1);
            ok = check(frame, bench.rank(buffer)) && ok;
            record(ok);
            buffer ^= 1;
          }
        }
      }
    }

    // random traffic on both buffers, some loads dropped part way
    const int frames = quick ? 300 : 1500;
    std::vector<Frame> held(2);
    std::vector<bool> valid(2, false);
    for (int i = 0; i < frames; i++) {
      const int max_log2 = std::min(kNMaxLog2, 11);
      const int n = 1 << (5 + int(rng() % (max_log2 - 4)));
      const int e = (rng() % 4 == 0) ? n : 1 + int(rng() % n);
      const Frame frame = make_frame(rng, n, e, rng() & 1, int(rng() % KINDS));
      const int target = int(rng() & 1);
      const bool kill = rng() % 8 == 0;
      const int kill_chunk = kill ? int(rng() % (n / kChunk + 1)) : -1;
      bool ok = bench.load(frame, target, rng, int(rng() % 40), kill_chunk);
      if (kill) {
        valid[target] = false;
      } else {
        held[target] = frame;
        valid[target] = true;
      }
      // both sets stay those of their own last complete load
      for (int b = 0; b < 2; b++) {
        if (valid[b]) ok = check(held[b], bench.rank(b)) && ok;
      }
      record(ok);
    }

    std::printf("rank: %d cycles, seed %u, N up to %d\n", int(bench.cycles()), seed, kNMax);
  }

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  if (context->gotError()) failed++;
  std::printf("rank: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
