#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_node_list.h"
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
constexpr int kListNMaxLog2 = 12;
constexpr int kAlphaW = 8;
constexpr int kListMax = 32;
constexpr int kPathW = 5;
constexpr int kLrb = 32;
constexpr int kMagW = 7;
constexpr int kPosW = 12;
constexpr int kPenW = 19;
// cycles from the c0 of a path's last beat to its result, and from c0 to the operands
constexpr int kResLat = 12;
constexpr int kOpndCycle = 3;

enum Op : int { kOpF = 0, kOpG = 1, kOpRate1 = 2, kOpRep = 3, kOpSpc = 4, kOpRepSpc = 5, kOpLeafIf = 6, kOpRate0 = 7 };

const char* op_name(int op) {
  static const char* names[] = {"f", "g", "rate-1", "REP", "SPC", "REP-SPC", "leaf IF", "rate-0"};
  return names[op & 7];
}

constexpr int log2_ceil(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

constexpr int kLanesLog2 = log2_ceil(kLanes);

// field offsets of beat_ctl_t and node_res_t in pcp_core_pkg, counted from the least significant bit
struct BeatLayout {
  int beat_w = (kNMaxLog2 - 1 > kLanesLog2) ? kNMaxLog2 - 1 - kLanesLog2 : 1;
  int a_words = ((1 << kNMaxLog2) / 2 - 64) / kLanes;
  int a_addr_w = a_words > 1 ? log2_ceil(a_words) : 1;
  int ch_addr_w = kNMaxLog2 - 1 - kLanesLog2;
  int rd_addr_w = std::max(a_addr_w, ch_addr_w);
  int spine = 0, wr_addr = 7, wr_bank = wr_addr + a_addr_w, wr_reg = wr_bank + 1, wr_sram = wr_reg + 1,
      rd_addr = wr_sram + 1, src = rd_addr + rd_addr_w, rd_slot = src + 2, path = rd_slot + kPathW,
      last = path + kPathW, first = last + 1, word = first + 1, stage = word + beat_w, op = stage + 4,
      valid = op + 3, span = valid + 1, pack = span + kPathW, width = pack + 1;
};
const BeatLayout kBeat;

struct ResLayout {
  int lrb = 0, parity = kLrb * (kMagW + kPosW), pen1 = parity + 1, pen0 = pen1 + kPenW, op = pen0 + kPenW,
      path = op + 3, valid = path + kPathW, width = valid + 1;
};
constexpr ResLayout kRes;

using pcp::get_bits;
using pcp::put_bits;

// reference rules of the decoder specification

int hard(int alpha) { return alpha < 0 ? 1 : 0; }

// sum of abs(alpha) where the partial sum differs from the hard decision
uint64_t penalty(const std::vector<int>& alpha, const std::vector<int>& beta) {
  uint64_t sum = 0;
  for (size_t i = 0; i < alpha.size(); ++i) {
    if (beta[i] != hard(alpha[i])) sum += uint64_t(std::abs(alpha[i]));
  }
  return sum;
}

struct Expect {
  int path = 0;
  int op = 0;
  int length = 0;
  uint64_t pen0 = 0, pen1 = 0;
  int parity = 0;
  std::vector<std::pair<int, int>> weakest;  // (mag, pos), at most kLrb
  uint64_t due = 0;
  int step = 0;
};

Expect reference(int op, int path, const std::vector<int>& alpha) {
  Expect e;
  e.op = op;
  e.path = path;
  e.length = int(alpha.size());
  const size_t n = alpha.size();
  switch (op) {
    case kOpRep:
    case kOpRate0:
      e.pen0 = penalty(alpha, std::vector<int>(n, 0));
      e.pen1 = penalty(alpha, std::vector<int>(n, 1));
      break;
    case kOpLeafIf:
      e.pen0 = penalty(alpha, {0, 0});
      e.pen1 = penalty(alpha, {1, 0});
      break;
    default: {
      std::vector<std::pair<int, int>> keys;
      for (size_t i = 0; i < n; ++i) {
        keys.push_back({std::abs(alpha[i]), int(i)});
        e.parity ^= hard(alpha[i]);
      }
      std::sort(keys.begin(), keys.end());
      keys.resize(std::min<size_t>(n, kLrb));
      e.weakest = keys;
      break;
    }
  }
  return e;
}

// stimulus of one cycle, the beat in c3

struct Cycle {
  bool list = false;
  bool valid = false;
  int op = 0, stage = 0, word = 0, path = 0;
  bool first = false, last = false;
  int a[kLanes] = {};
  int b[kLanes] = {};
  bool closes = false;  // last beat of a path whose result is checked
};

enum Style : int { kUniform, kSaturated, kSmall, kEqualMag, kChannel, kFewWeak, kZero, kUpperWeak, kLateWeak, kStyles };

const char* style_name(int style) {
  static const char* names[] = {"uniform", "saturated", "small",       "equal magnitudes", "channel",
                                "few weak", "zero",      "upper weak", "last beat weak"};
  return names[style];
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vpcp_node_list>(ctx_.get());
    reset();
  }

  // the layouts above must add up to the widths of the ports that Verilator built
  bool layouts_match() const {
    const auto words = [](int bits) { return size_t((bits + 31) / 32) * sizeof(uint32_t); };
    return sizeof(dut_->res_o) == words(kRes.width) && sizeof(dut_->beat_c3_i) == words(kBeat.width);
  }

  int below(int bound) { return int(rng_() % uint64_t(bound)); }
  int range(int lo, int hi) { return lo + below(hi - lo + 1); }

  std::vector<int> alphas(int length, int style) {
    std::vector<int> values(length);
    const int mag = below(128);
    // the weak values of the last two styles sit in the upper half of the node, or in the last
    // beat of each half, so that the running and final merges keep none of the earlier entries
    const int half = length / 2;
    const int last_beat = half > kLanes ? half - kLanes : 0;
    for (int i = 0; i < length; ++i) {
      int& v = values[size_t(i)];
      const int weak = range(-6, 6);
      const int strong = below(2) ? range(40, 127) : -range(40, 127);
      switch (style) {
        case kUniform: v = range(-127, 127); break;
        case kSaturated: v = below(2) ? 127 : -127; break;
        case kSmall: v = range(-3, 3); break;
        case kEqualMag: v = below(2) ? mag : -mag; break;
        case kChannel: v = range(-31, 31); break;
        case kFewWeak: v = below(16) ? (below(2) ? range(90, 127) : -range(90, 127)) : range(-6, 6); break;
        case kUpperWeak: v = i >= half ? weak : strong; break;
        case kLateWeak: v = (i % std::max(half, 1)) >= last_beat ? weak : strong; break;
        default: v = 0; break;
      }
    }
    return values;
  }

  // one node step: every active path back to back, beats in word order; with list low the
  // step is one of an L = 1 job, and no result may come from it
  void add_step(int op, int stage, int paths, int style, const std::string& name, bool list = true) {
    const int length = 1 << stage;
    const int half = length / 2;
    const int beats = std::max(1, half / kLanes);
    int step = -1;
    if (list) {
      step = int(names_.size());
      names_.push_back(name + " " + op_name(op) + " N_v=" + std::to_string(length) + " A=" + std::to_string(paths) +
                       " " + style_name(style));
      step_failed_.push_back(false);
    }
    for (int p = 0; p < paths; ++p) {
      const std::vector<int> alpha = alphas(length, style);
      if (list) {
        Expect e = reference(op, p, alpha);
        e.step = step;
        pending_steps_.push_back(e);
      }
      for (int w = 0; w < beats; ++w) {
        Cycle c;
        c.list = list;
        c.valid = true;
        c.op = op;
        c.stage = stage;
        c.word = w;
        c.path = p;
        c.first = w == 0;
        c.last = w == beats - 1;
        for (int j = 0; j < kLanes; ++j) {
          const bool in_node = j < half;
          c.a[j] = in_node ? alpha[w * kLanes + j] : range(-128, 127);
          c.b[j] = in_node ? alpha[half + w * kLanes + j] : range(-128, 127);
        }
        c.closes = list && c.last;
        stimulus_.push_back(c);
      }
    }
  }

  // cycles between steps: idle, or beats that no list result may come from
  void add_gap(int cycles, bool list) {
    for (int i = 0; i < cycles; ++i) {
      Cycle c;
      c.list = list;
      const int kind = below(4);
      c.valid = kind != 0;
      c.op = kind == 1 ? kOpF : kind == 2 ? kOpG : below(2) ? kOpRepSpc : kOpRate1 + below(2);
      if (kind == 3 && c.op != kOpRepSpc) c.valid = false;
      c.stage = range(1, kListNMaxLog2);
      c.word = below(4);
      c.path = below(kListMax);
      c.first = below(2);
      c.last = below(2);
      for (int j = 0; j < kLanes; ++j) {
        c.a[j] = range(-127, 127);
        c.b[j] = range(-127, 127);
      }
      stimulus_.push_back(c);
    }
  }

  // node steps with list_i low; nothing may come out
  void add_l1_step(int op, int stage) {
    add_step(op, stage, 1, kUniform, "L=1", false);
  }

  // runs the queued stimulus until every result is due; returns the steps that passed and failed
  std::pair<int, int> run() {
    std::deque<Expect> expect;
    size_t next_expect = 0;
    while (!stimulus_.empty() || !expect.empty()) {
      Cycle c;
      if (!stimulus_.empty()) {
        c = stimulus_.front();
        stimulus_.pop_front();
      }
      drive(c);
      if (c.closes) {
        Expect e = pending_steps_[next_expect++];
        e.due = cycle_ + (kResLat - kOpndCycle);
        expect.push_back(e);
      }

      dut_->clk_i = 0;
      dut_->eval();
      check(expect);

      dut_->clk_i = 1;
      dut_->eval();
      ctx_->timeInc(1);
      ++cycle_;
    }
    pending_steps_.clear();
    int passed = 0, failed = 0;
    for (size_t s = first_open_; s < names_.size(); ++s) {
      step_failed_[s] ? ++failed : ++passed;
    }
    first_open_ = names_.size();
    return {passed, failed};
  }

  void fail_global(const std::string& what) {
    ++stray_;
    if (stray_ <= 20) std::printf("  cycle %" PRIu64 ": %s\n", cycle_, what.c_str());
  }

  int stray() const { return stray_; }

 private:
  void reset() {
    dut_->rst_ni = 0;
    Cycle idle;
    drive(idle);
    for (int i = 0; i < 12; ++i) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
      ctx_->timeInc(1);
      ++cycle_;
    }
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 1;
  }

  void drive(const Cycle& c) {
    // fields the node decoders do not read carry junk
    for (int i = 0; i < kBeat.width; i += 32) put_bits(dut_->beat_c3_i, i, std::min(32, kBeat.width - i), rng_());
    put_bits(dut_->beat_c3_i, kBeat.valid, 1, c.valid);
    put_bits(dut_->beat_c3_i, kBeat.op, 3, c.op);
    put_bits(dut_->beat_c3_i, kBeat.stage, 4, c.stage);
    put_bits(dut_->beat_c3_i, kBeat.word, kBeat.beat_w, c.word);
    put_bits(dut_->beat_c3_i, kBeat.first, 1, c.first);
    put_bits(dut_->beat_c3_i, kBeat.last, 1, c.last);
    put_bits(dut_->beat_c3_i, kBeat.path, kPathW, c.path);
    dut_->list_i = c.list;
    for (int j = 0; j < kLanes; ++j) {
      put_bits(dut_->opnd_a_i, j * kAlphaW, kAlphaW, uint64_t(uint8_t(int8_t(c.a[j]))));
      put_bits(dut_->opnd_b_i, j * kAlphaW, kAlphaW, uint64_t(uint8_t(int8_t(c.b[j]))));
    }
  }

  void mismatch(const Expect& e, const std::string& what) {
    if (!step_failed_[e.step]) std::printf("  %s: path %d: %s\n", names_[e.step].c_str(), e.path, what.c_str());
    step_failed_[e.step] = true;
  }

  void mismatch(const Expect& e, const char* field, uint64_t got, uint64_t want) {
    mismatch(e, std::string(field) + " " + std::to_string(got) + ", expected " + std::to_string(want));
  }

  void check(std::deque<Expect>& expect) {
    const bool valid = get_bits(dut_->res_o, kRes.valid, 1);
    const bool due = !expect.empty() && expect.front().due == cycle_;
    if (!expect.empty() && expect.front().due < cycle_) {
      mismatch(expect.front(), "no result in its cycle " + std::to_string(expect.front().due));
      expect.pop_front();
      return;
    }
    if (valid && !due) {
      fail_global("result with no path due, path " + std::to_string(get_bits(dut_->res_o, kRes.path, kPathW)) +
                  " op " + op_name(int(get_bits(dut_->res_o, kRes.op, 3))));
      return;
    }
    if (!due) return;
    const Expect e = expect.front();
    expect.pop_front();
    if (!valid) {
      mismatch(e, "no result in its cycle " + std::to_string(e.due));
      return;
    }
    const uint64_t path = get_bits(dut_->res_o, kRes.path, kPathW);
    const uint64_t op = get_bits(dut_->res_o, kRes.op, 3);
    if (path != uint64_t(e.path)) mismatch(e, "path", path, e.path);
    if (op != uint64_t(e.op)) mismatch(e, "op", op, e.op);
    if (e.op == kOpRep || e.op == kOpRate0 || e.op == kOpLeafIf) {
      const uint64_t pen0 = get_bits(dut_->res_o, kRes.pen0, kPenW);
      const uint64_t pen1 = get_bits(dut_->res_o, kRes.pen1, kPenW);
      if (pen0 != e.pen0) mismatch(e, "pen0", pen0, e.pen0);
      if (pen1 != e.pen1) mismatch(e, "pen1", pen1, e.pen1);
      return;
    }
    const uint64_t parity = get_bits(dut_->res_o, kRes.parity, 1);
    if (parity != uint64_t(e.parity)) mismatch(e, "parity", parity, e.parity);
    for (size_t k = 0; k < e.weakest.size(); ++k) {
      const int lsb = kRes.lrb + int(k) * (kMagW + kPosW);
      const uint64_t mag = get_bits(dut_->res_o, lsb, kMagW);
      const uint64_t pos = get_bits(dut_->res_o, lsb + kMagW, kPosW);
      if (mag != uint64_t(e.weakest[k].first) || pos != uint64_t(e.weakest[k].second)) {
        mismatch(e, "lrb[" + std::to_string(k) + "] (" + std::to_string(mag) + ", " + std::to_string(pos) +
                        "), expected (" + std::to_string(e.weakest[k].first) + ", " +
                        std::to_string(e.weakest[k].second) + ")");
      }
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpcp_node_list> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::deque<Cycle> stimulus_;
  std::vector<Expect> pending_steps_;
  std::vector<std::string> names_;
  std::vector<bool> step_failed_;
  size_t first_open_ = 0;
  int stray_ = 0;
};

struct Suite {
  int passed = 0;
  int failed = 0;

  void add(const char* group, std::pair<int, int> counts) {
    passed += counts.first;
    failed += counts.second;
    std::printf("nodes: %-40s %4d passed, %d failed\n", group, counts.first, counts.second);
  }
};

int min_stage(int op) {
  if (op == kOpSpc) return 2;
  return 1;
}

int max_stage(int op) { return op == kOpLeafIf ? 1 : kListNMaxLog2; }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool quick = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+quick") == 0) quick = true;
  }
  std::printf("nodes: lanes %d, n max %d, seed %" PRIu64 "\n", kLanes, 1 << kNMaxLog2, seed);

  Bench bench(seed);
  Suite suite;
  if (!bench.layouts_match()) {
    std::printf("nodes: port widths differ from the package layouts the bench assumes\n");
    std::printf("nodes: 0 passed, 1 failed\n");
    return 1;
  }
  const int ops[] = {kOpRate1, kOpSpc, kOpRep, kOpRate0, kOpLeafIf};
  const int lists[] = {2, 4, 8, 16, 32};
  const int list_kinds = int(sizeof(lists) / sizeof(lists[0]));

  // every op at every node length and list size, all paths active, each step followed by a gap
  for (int op : ops) {
    for (int stage = min_stage(op); stage <= max_stage(op); ++stage) {
      for (int list : lists) {
        for (int style = 0; style < kStyles; ++style) {
          if (quick && stage > 8 && style % 2 == 1) continue;
          bench.add_step(op, stage, list, style, "every length");
          bench.add_gap(bench.below(4), true);
        }
      }
    }
    suite.add((std::string("every length, ") + op_name(op)).c_str(), bench.run());
  }

  // short steps back to back with no gap, a result in every cycle
  {
    const int steps = quick ? 200 : 800;
    for (int i = 0; i < steps; ++i) {
      const int op = ops[bench.below(5)];
      const int stage = std::min(max_stage(op), bench.range(min_stage(op), 3));
      bench.add_step(op, stage, 1 + bench.below(kListMax), bench.below(kStyles), "back to back");
    }
    suite.add("short steps back to back", bench.run());
  }

  // random ops, lengths and active paths, with and without gaps
  {
    const int steps = quick ? 150 : 600;
    for (int i = 0; i < steps; ++i) {
      const int op = ops[bench.below(5)];
      const int stage = bench.range(min_stage(op), max_stage(op));
      const int list = lists[bench.below(list_kinds)];
      bench.add_step(op, stage, 1 + bench.below(list), bench.below(kStyles), "random");
      if (bench.below(2)) bench.add_gap(bench.below(6), true);
    }
    suite.add("random steps", bench.run());
  }

  // ties: equal magnitudes across beats and halves, where only the index decides
  {
    for (int stage = 1; stage <= kListNMaxLog2; ++stage) {
      for (int op : {kOpRate1, kOpSpc}) {
        if (stage < min_stage(op)) continue;
        for (int style : {kEqualMag, kSmall, kSaturated, kZero}) {
          bench.add_step(op, stage, 1 + bench.below(kListMax), style, "ties");
        }
      }
    }
    suite.add("ties", bench.run());
  }

  // list_i low: node beats of an L = 1 job give no result, also between list steps
  {
    for (int i = 0; i < 60; ++i) {
      const int op = ops[bench.below(5)];
      const int stage = bench.range(min_stage(op), max_stage(op));
      if (bench.below(2)) {
        bench.add_l1_step(op, stage);
      } else {
        bench.add_step(op, stage, 1 + bench.below(kListMax), bench.below(kStyles), "beside L=1");
      }
      bench.add_gap(bench.below(3), bench.below(2));
    }
    suite.add("with list_i low between", bench.run());
  }

  // every result above was claimed by a path, so none came from a gap beat or an L = 1 step
  if (bench.stray() > 0) {
    ++suite.failed;
    std::printf("nodes: %d results with no path due\n", bench.stray());
  } else {
    ++suite.passed;
  }
  std::printf("nodes: %d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed == 0 ? 0 : 1;
}
