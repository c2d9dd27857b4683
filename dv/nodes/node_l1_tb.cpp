#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_node_l1_tb.h"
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
constexpr int kAlphaW = 8;
constexpr int kSlots = 32;
constexpr int kPathW = 5;
constexpr int kIdxW = kNMaxLog2;
constexpr int kFramesMax = 32;
// cycles from a beat's c3 to the REP-SPC write and to the leaf records
constexpr int kRepSpcLat = 1;
constexpr int kRecordLat = 5;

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

// field offsets of beat_ctl_t and bwr_t in pcp_core_pkg, counted from the least significant bit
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

struct BwrLayout {
  int data_r = 0, data_l = kLanes, word = 2 * kLanes, stage = word + kBeat.beat_w, valid_r = stage + 4,
      valid_l = valid_r + 1, span = valid_l + 1, path = span + kPathW, pack = path + kPathW, width = pack + 1;
};
const BwrLayout kBwr;

// spc_rec_t: the index in the low bits, odd above it
constexpr int kSpcRecW = kIdxW + 1;

using pcp::get_bits;
using pcp::put_bits;

// reference rules of the decoder specification

int hard(int alpha) { return alpha < 0 ? 1 : 0; }

int sign_of(int value) { return value < 0 ? -1 : 1; }

int f_llr(int a, int b) { return sign_of(a) * sign_of(b) * std::min(std::abs(a), std::abs(b)); }

int sat_alpha(int value) { return std::min(127, std::max(-127, value)); }

int g_llr(int a, int b, int beta) { return sat_alpha(beta ? b - a : b + a); }

// REP: sign of the sum at full width
int rep_decision(const std::vector<int>& alpha) {
  int64_t sum = 0;
  for (int v : alpha) sum += v;
  return sum < 0 ? 1 : 0;
}

struct SpcRecord {
  int odd = 0;
  int idx = 0;
  bool operator==(const SpcRecord& other) const { return odd == other.odd && idx == other.idx; }
  bool operator!=(const SpcRecord& other) const { return !(*this == other); }
};

// SPC: parity of the hard decisions and the lowest index of the smallest magnitude
SpcRecord spc_decision(const std::vector<int>& alpha) {
  SpcRecord rec;
  int best = 1 << 30;
  for (size_t i = 0; i < alpha.size(); ++i) {
    rec.odd ^= hard(alpha[i]);
    if (std::abs(alpha[i]) < best) {
      best = std::abs(alpha[i]);
      rec.idx = int(i);
    }
  }
  return rec;
}

// REP-SPC of one node of 8: REP on f of the halves, then SPC on g with the REP decision
struct RepSpc {
  int left[4];
  int right[4];
};

RepSpc repspc_decision(const int* a, const int* b) {
  RepSpc out;
  std::vector<int> left(4), right(4);
  for (int i = 0; i < 4; ++i) left[size_t(i)] = f_llr(a[i], b[i]);
  const int rep = rep_decision(left);
  for (int i = 0; i < 4; ++i) right[size_t(i)] = g_llr(a[i], b[i], rep);
  const SpcRecord spc = spc_decision(right);
  for (int i = 0; i < 4; ++i) {
    out.left[i] = rep;
    out.right[i] = hard(right[size_t(i)]) ^ ((spc.odd && spc.idx == i) ? 1 : 0);
  }
  return out;
}

// one cycle of stimulus, the beat in c3

struct Update {
  bool spc = false;
  int slot = 0;
  int sign = 0;
  SpcRecord rec;
  std::string what;
};

struct Cycle {
  bool valid = false;
  int op = 0, stage = 0, word = 0, path = 0, span = 0;
  bool first = false, last = false, pack = false;
  int a[kLanes] = {};
  int b[kLanes] = {};
  std::vector<Update> updates;
  std::string what;
  int group = 0;
};

// one expected write of a node decoder
struct Write {
  bool valid = false;
  bool right_optional = false;  // leaf IF: its right half is zero and need not be written
  int pack = 0, path = 0, span = 0, stage = 0, word = 0;
  std::vector<int> lanes;  // lanes whose data is checked
  int data_l[kLanes] = {};
  int data_r[kLanes] = {};
};

// a node's lanes in a beat: frames of a packed beat own groups of half-node lanes
int group_lanes(const Cycle& c) { return c.stage >= 1 ? std::min(kLanes, 1 << (c.stage - 1)) : 1; }

std::vector<int> live_lanes(const Cycle& c) {
  const int per = group_lanes(c);
  const int groups = c.pack ? c.span + 1 : 1;
  std::vector<int> lanes;
  for (int j = 0; j < std::min(kLanes, per * groups); ++j) lanes.push_back(j);
  return lanes;
}

Write expect_rate1(const Cycle& c) {
  Write w;
  if (!c.valid || (c.op != kOpRate1 && c.op != kOpSpc)) return w;
  w.valid = true;
  w.pack = c.pack;
  w.path = c.path;
  w.span = c.span;
  w.stage = c.stage - 1;
  w.word = c.word;
  w.lanes = live_lanes(c);
  for (int j : w.lanes) {
    w.data_l[j] = hard(c.a[j]) ^ hard(c.b[j]);
    w.data_r[j] = hard(c.b[j]);
  }
  return w;
}

Write expect_repspc(const Cycle& c) {
  Write w;
  if (!c.valid || c.op != kOpRepSpc) return w;
  w.valid = true;
  w.pack = c.pack;
  w.path = c.path;
  w.span = c.span;
  w.stage = 2;
  w.word = c.word;
  w.lanes = live_lanes(c);
  for (size_t g = 0; g < w.lanes.size() / 4; ++g) {
    const RepSpc node = repspc_decision(&c.a[g * 4], &c.b[g * 4]);
    for (int i = 0; i < 4; ++i) {
      w.data_l[g * 4 + size_t(i)] = node.left[i];
      w.data_r[g * 4 + size_t(i)] = node.right[i];
    }
  }
  return w;
}

Write expect_leaf_if(const Cycle& c) {
  Write w;
  if (!c.valid || c.op != kOpLeafIf) return w;
  w.valid = true;
  w.right_optional = true;
  w.pack = c.pack;
  w.path = c.path;
  w.span = c.span;
  w.stage = 0;
  w.word = c.word;
  w.lanes = live_lanes(c);
  for (int j : w.lanes) {
    w.data_l[j] = hard(f_llr(c.a[j], c.b[j]));
    w.data_r[j] = 0;
  }
  return w;
}

enum Style : int {
  kUniform,
  kSaturated,
  kSmall,
  kEqualMag,
  kChannel,
  kFewWeak,
  kZero,
  kUpperWeak,
  kLateWeak,
  kStyles
};

struct Group {
  std::string name;
  int passed = 0;
  int failed = 0;
  int shown = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vpcp_node_l1_tb>(ctx_.get());
    reset();
  }

  // the layouts above must add up to the widths of the ports that Verilator built
  bool layouts_match() const {
    const auto words = [](int bits) { return size_t((bits + 31) / 32) * sizeof(uint32_t); };
    const auto sized = [&](size_t size, int bits) { return size == words(bits); };
    return sized(sizeof(dut_->beat_c3_i), kBeat.width) && sized(sizeof(dut_->rate1_bwr_o), kBwr.width) &&
           sized(sizeof(dut_->repspc_bwr_o), kBwr.width) && sized(sizeof(dut_->leaf_if_bwr_o), kBwr.width) &&
           sized(sizeof(dut_->rep_sign_o), kSlots) && sized(sizeof(dut_->spc_flip_o), kSlots * kSpcRecW) &&
           sized(sizeof(dut_->opnd_a_i), kLanes * kAlphaW);
  }

  int below(int bound) { return int(rng_() % uint64_t(bound)); }
  int range(int lo, int hi) { return lo + below(hi - lo + 1); }
  int junk() { return range(-128, 127); }

  int open_group(const std::string& name) {
    groups_.push_back(Group{name});
    return int(groups_.size()) - 1;
  }

  const std::vector<Group>& groups() const { return groups_; }

  void set_trace(bool on) { trace_ = on; }

  // node vector of length 2^stage, first half then second half
  std::vector<int> alphas(int stage, int style) {
    const int length = 1 << stage;
    std::vector<int> values(size_t(length), 0);
    const int mag = below(128);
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

  // a node vector whose sum is target, every value within [-127, 127]
  std::vector<int> alphas_summing(int stage, int64_t target) {
    std::vector<int> values = alphas(stage, below(2) ? kUniform : kSmall);
    int64_t sum = 0;
    for (int v : values) sum += v;
    for (size_t i = 0; i < values.size() && sum != target; ++i) {
      const int64_t want = std::min<int64_t>(127, std::max<int64_t>(-127, values[i] + (target - sum)));
      sum += want - values[i];
      values[i] = int(want);
    }
    return values;
  }

  // the record a node leaves in its slot
  static Update record_of(int op, int slot, const std::vector<int>& alpha) {
    Update u;
    u.slot = slot;
    if (op == kOpRep) {
      u.sign = rep_decision(alpha);
    } else {
      u.spc = true;
      u.rec = spc_decision(alpha);
    }
    return u;
  }

  // current record of a slot, after every update queued so far
  bool differs_from_queued(const Update& u) const {
    const auto it = queued_.find({u.spc, u.slot});
    if (it == queued_.end()) return true;
    return u.spc ? it->second.rec != u.rec : it->second.sign != u.sign;
  }

  // an unpacked node in slot path: its beats in word order, back to back; a node cut short by an
  // abort stops before its last beat and leaves no record
  void add_node(int group, int op, int stage, int path, const std::vector<int>& alpha, int issued = -1) {
    const int half = 1 << (stage - 1);
    const int beats = std::max(1, half / kLanes);
    const int live = std::min(half, kLanes);
    for (int w = 0; w < (issued < 0 ? beats : std::min(issued, beats - 1)); ++w) {
      Cycle c;
      c.group = group;
      c.valid = true;
      c.op = op;
      c.stage = stage;
      c.word = w;
      c.path = path;
      c.first = w == 0;
      c.last = w == beats - 1;
      for (int j = 0; j < kLanes; ++j) {
        c.a[j] = j < live ? alpha[size_t(w * kLanes + j)] : junk();
        c.b[j] = j < live ? alpha[size_t(half + w * kLanes + j)] : junk();
      }
      c.what = std::string(op_name(op)) + " N_v=" + std::to_string(1 << stage) + " slot " + std::to_string(path) +
               " beat " + std::to_string(w) + "/" + std::to_string(beats);
      if (c.last && (op == kOpRep || op == kOpSpc)) {
        Update u = record_of(op, path, alpha);
        u.what = c.what;
        note(u);
        c.updates.push_back(u);
      }
      stimulus_.push_back(c);
    }
  }

  // a packed step of F frames: G frames a beat, frame k of beat b in slot b * G + k
  void add_packed(int group, int op, int stage, int frames, const std::vector<std::vector<int>>& alpha,
                  int idle_between = 0) {
    const int half = 1 << (stage - 1);
    const int per_beat = 2 * kLanes / (1 << stage);
    for (int base = 0; base < frames; base += per_beat) {
      const int count = std::min(per_beat, frames - base);
      Cycle c;
      c.group = group;
      c.valid = true;
      c.op = op;
      c.stage = stage;
      c.word = 0;
      c.path = base;
      c.span = count - 1;
      c.pack = true;
      c.first = c.last = true;
      for (int j = 0; j < kLanes; ++j) {
        c.a[j] = junk();
        c.b[j] = junk();
      }
      c.what = std::string("packed ") + op_name(op) + " N_v=" + std::to_string(1 << stage) + " F=" +
               std::to_string(frames) + " path " + std::to_string(base) + " span " + std::to_string(count - 1);
      for (int k = 0; k < count; ++k) {
        const std::vector<int>& node = alpha[size_t(base + k)];
        for (int i = 0; i < half; ++i) {
          c.a[k * half + i] = node[size_t(i)];
          c.b[k * half + i] = node[size_t(half + i)];
        }
        if (op == kOpRep || op == kOpSpc) {
          Update u = record_of(op, base + k, node);
          u.what = c.what + " frame " + std::to_string(base + k);
          note(u);
          c.updates.push_back(u);
        }
      }
      stimulus_.push_back(c);
      if (base + count < frames) add_idle(idle_between);
    }
  }

  // beats that write nothing and change no record
  void add_idle(int cycles, bool other_ops = false) {
    for (int i = 0; i < cycles; ++i) {
      Cycle c;
      c.group = stimulus_.empty() ? 0 : stimulus_.back().group;
      c.valid = other_ops && below(4) != 0;
      static const int others[] = {kOpF, kOpG, kOpRate0};
      c.op = c.valid ? others[below(3)] : below(8);
      c.stage = range(1, kNMaxLog2);
      c.word = below(4);
      c.path = below(kSlots);
      c.span = below(kSlots);
      c.pack = below(2);
      c.first = below(2);
      c.last = below(2);
      // a valid beat keeps to the packing rule, an idle one need not
      if (c.valid && c.pack) {
        c.stage = range(1, std::min(kLanesLog2, kNMaxLog2));
        c.word = 0;
        c.path = below(kSlots);
        c.span = below(kSlots - c.path);
        c.first = c.last = true;
      } else if (c.valid) {
        c.span = 0;
      }
      for (int j = 0; j < kLanes; ++j) {
        c.a[j] = junk();
        c.b[j] = junk();
      }
      c.what = c.valid ? std::string(op_name(c.op)) + " beat" : "idle cycle";
      stimulus_.push_back(c);
    }
  }

  // runs the queued stimulus until every record is due
  void run() {
    while (!stimulus_.empty() || !pending_.empty() || prev_.valid) {
      Cycle c;
      c.group = current_group_;
      c.what = "idle cycle";
      if (!stimulus_.empty()) {
        c = stimulus_.front();
        stimulus_.pop_front();
      }
      current_group_ = c.group;
      if (trace_ && c.valid) {
        std::printf("  trace %" PRIu64 ": %s op %d stage %d word %d first %d last %d path %d span %d pack %d\n", cycle_,
                    c.what.c_str(), c.op, c.stage, c.word, c.first, c.last, c.path, c.span, c.pack);
      }
      drive(c);
      dut_->clk_i = 0;
      dut_->eval();

      // the three writes of a cycle are one check
      bool writes_ok = check_write(c, "rate-1", expect_rate1(c), dut_->rate1_bwr_o);
      writes_ok &= check_write(c, "leaf IF", expect_leaf_if(c), dut_->leaf_if_bwr_o);
      if (started_) writes_ok &= check_write(prev_, "REP-SPC", expect_repspc(prev_), dut_->repspc_bwr_o);
      if (writes_ok) pass(c.group);
      for (const Update& u : c.updates) pending_.push_back({cycle_ + kRecordLat, c.group, false, u});
      check_tables();

      prev_ = c;
      started_ = true;
      dut_->clk_i = 1;
      dut_->eval();
      ctx_->timeInc(1);
      ++cycle_;
    }
  }

 private:
  struct Pending {
    uint64_t due;
    int group;
    bool failed;
    Update update;
  };

  void note(const Update& u) { queued_[{u.spc, u.slot}] = u; }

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
    dut_->eval();
    // records that no node has written yet are whatever reset left, and must then hold
    for (int s = 0; s < kSlots; ++s) {
      rep_[s] = read_sign(s);
      spc_[s] = read_spc(s);
      queued_[{false, s}] = Update{false, s, rep_[s], SpcRecord{}, ""};
      queued_[{true, s}] = Update{true, s, 0, spc_[s], ""};
    }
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
    put_bits(dut_->beat_c3_i, kBeat.span, kPathW, c.span);
    put_bits(dut_->beat_c3_i, kBeat.pack, 1, c.pack);
    for (int j = 0; j < kLanes; ++j) {
      put_bits(dut_->opnd_a_i, j * kAlphaW, kAlphaW, uint64_t(uint8_t(int8_t(c.a[j]))));
      put_bits(dut_->opnd_b_i, j * kAlphaW, kAlphaW, uint64_t(uint8_t(int8_t(c.b[j]))));
    }
  }

  int read_sign(int slot) const { return int(get_bits(dut_->rep_sign_o, slot, 1)); }

  SpcRecord read_spc(int slot) const {
    SpcRecord rec;
    rec.idx = int(get_bits(dut_->spc_flip_o, slot * kSpcRecW, kIdxW));
    rec.odd = int(get_bits(dut_->spc_flip_o, slot * kSpcRecW + kIdxW, 1));
    return rec;
  }

  void fail(int group, const std::string& what) {
    Group& g = groups_[size_t(group)];
    ++g.failed;
    if (g.shown < 12) {
      ++g.shown;
      std::printf("  cycle %" PRIu64 ": %s\n", cycle_, what.c_str());
    }
  }

  void pass(int group) { ++groups_[size_t(group)].passed; }

  template <class Port>
  bool check_write(const Cycle& c, const char* unit, const Write& want, const Port& port) {
    const int valid_l = int(get_bits(port, kBwr.valid_l, 1));
    const int valid_r = int(get_bits(port, kBwr.valid_r, 1));
    std::string bad;
    const auto field = [&](const char* name, int got, int expected) {
      if (got != expected) {
        bad += std::string(" ") + name + " " + std::to_string(got) + " (expected " + std::to_string(expected) + ")";
      }
    };
    if (!want.valid) {
      field("valid_l", valid_l, 0);
      field("valid_r", valid_r, 0);
    } else {
      field("valid_l", valid_l, 1);
      if (!want.right_optional) field("valid_r", valid_r, 1);
      field("pack", int(get_bits(port, kBwr.pack, 1)), want.pack);
      field("path", int(get_bits(port, kBwr.path, kPathW)), want.path);
      field("span", int(get_bits(port, kBwr.span, kPathW)), want.span);
      field("stage", int(get_bits(port, kBwr.stage, 4)), want.stage);
      field("word", int(get_bits(port, kBwr.word, kBeat.beat_w)), want.word);
      int wrong_l = -1, wrong_r = -1;
      for (int j : want.lanes) {
        if (wrong_l < 0 && int(get_bits(port, kBwr.data_l + j, 1)) != want.data_l[j]) wrong_l = j;
        if (valid_r && wrong_r < 0 && int(get_bits(port, kBwr.data_r + j, 1)) != want.data_r[j]) wrong_r = j;
      }
      if (wrong_l >= 0) {
        bad += " data_l lane " + std::to_string(wrong_l) + " " + std::to_string(1 - want.data_l[wrong_l]) +
               " (expected " + std::to_string(want.data_l[wrong_l]) + ", a " + std::to_string(c.a[wrong_l]) + ", b " +
               std::to_string(c.b[wrong_l]) + ")";
      }
      if (wrong_r >= 0) {
        bad += " data_r lane " + std::to_string(wrong_r) + " " + std::to_string(1 - want.data_r[wrong_r]) +
               " (expected " + std::to_string(want.data_r[wrong_r]) + ", a " + std::to_string(c.a[wrong_r]) + ", b " +
               std::to_string(c.b[wrong_r]) + ")";
      }
    }
    if (bad.empty()) return true;
    fail(c.group, std::string(unit) + " write of " + c.what + ":" + bad);
    return false;
  }

  static std::string show(const SpcRecord& rec) {
    return "{odd " + std::to_string(rec.odd) + ", idx " + std::to_string(rec.idx) + "}";
  }

  void check_tables() {
    // records due now become visible; those due next cycle must not be visible yet
    std::vector<bool> rep_due(kSlots, false), spc_due(kSlots, false);
    for (Pending& p : pending_) {
      if (p.due != cycle_) continue;
      (p.update.spc ? spc_due : rep_due)[size_t(p.update.slot)] = true;
      if (p.update.spc) {
        spc_[p.update.slot] = p.update.rec;
      } else {
        rep_[p.update.slot] = p.update.sign;
      }
    }
    for (Pending& p : pending_) {
      const int slot = p.update.slot;
      const bool due_now = (p.update.spc ? spc_due : rep_due)[size_t(slot)];
      if (p.due == cycle_ + 1 && !due_now) {
        if (p.update.spc ? read_spc(slot) != spc_[slot] : read_sign(slot) != rep_[slot]) {
          p.failed = true;
          fail(p.group, std::string(p.update.spc ? "SPC" : "REP") + " record of " + p.update.what +
                            " visible a cycle early");
        }
      } else if (p.due == cycle_) {
        // a wrong record is taken as the slot's value from here on, so that it fails once
        if (p.update.spc) {
          if (read_spc(slot) != p.update.rec) {
            p.failed = true;
            fail(p.group, "SPC record of " + p.update.what + ": " + show(read_spc(slot)) + ", expected " +
                              show(p.update.rec));
            spc_[slot] = read_spc(slot);
          }
        } else if (read_sign(slot) != p.update.sign) {
          p.failed = true;
          fail(p.group, "REP record of " + p.update.what + ": sign " + std::to_string(read_sign(slot)) + ", expected " +
                            std::to_string(p.update.sign));
          rep_[slot] = read_sign(slot);
        }
        if (!p.failed) pass(p.group);
      }
    }
    pending_.erase(std::remove_if(pending_.begin(), pending_.end(), [&](const Pending& p) { return p.due <= cycle_; }),
                   pending_.end());

    // no other slot changes
    for (int s = 0; s < kSlots; ++s) {
      if (!rep_due[size_t(s)] && read_sign(s) != rep_[s]) {
        fail(current_group_, "REP record of slot " + std::to_string(s) + " changed to " + std::to_string(read_sign(s)) +
                                 " with no node due");
        rep_[s] = read_sign(s);
      }
      if (!spc_due[size_t(s)] && read_spc(s) != spc_[s]) {
        fail(current_group_, "SPC record of slot " + std::to_string(s) + " changed to " + show(read_spc(s)) +
                                 ", was " + show(spc_[s]) + ", with no node due");
        spc_[s] = read_spc(s);
      }
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpcp_node_l1_tb> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::deque<Cycle> stimulus_;
  std::vector<Pending> pending_;
  std::map<std::pair<bool, int>, Update> queued_;
  Cycle prev_;
  bool started_ = false;
  bool trace_ = false;
  int current_group_ = 0;
  int rep_[kSlots] = {};
  SpcRecord spc_[kSlots];
  std::vector<Group> groups_;
};

int min_stage(int op) {
  switch (op) {
    case kOpSpc: return 2;
    case kOpRepSpc: return 3;
    default: return 1;
  }
}

int max_stage(int op) {
  switch (op) {
    case kOpRepSpc: return 3;
    case kOpLeafIf: return 1;
    default: return kNMaxLog2;
  }
}

// frames of one beat of a packed node of stage m
int frames_per_beat(int stage) { return 2 * kLanes / (1 << stage); }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool trace = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+trace") == 0) trace = true;
  }
  std::printf("nodes: L = 1 node decoders, lanes %d, n max %d, seed %" PRIu64 "\n", kLanes, 1 << kNMaxLog2, seed);

  Bench bench(seed);
  bench.set_trace(trace);
  if (!bench.layouts_match()) {
    std::printf("nodes: port widths differ from the package layouts the bench assumes\n");
    std::printf("nodes: 0 passed, 1 failed\n");
    return 1;
  }
  const int ops[] = {kOpRate1, kOpRep, kOpSpc, kOpRepSpc, kOpLeafIf};

  // unpacked nodes of every length, several frames back to back in slots 0 and up
  for (int op : ops) {
    const int group = bench.open_group(std::string("unpacked ") + op_name(op) + ", every length");
    for (int stage = min_stage(op); stage <= max_stage(op); ++stage) {
      for (int style = 0; style < kStyles; ++style) {
        const int frames = 1 + bench.below(3);
        for (int f = 0; f < frames; ++f) bench.add_node(group, op, stage, f, bench.alphas(stage, style));
        bench.add_idle(bench.below(3));
      }
    }
    bench.run();
  }

  // packed steps of every G, partial last beats with junk above span
  for (int op : ops) {
    const int group = bench.open_group(std::string("packed ") + op_name(op) + ", every G");
    for (int stage = min_stage(op); stage <= std::min(max_stage(op), kLanesLog2); ++stage) {
      const int per = frames_per_beat(stage);
      std::vector<int> counts = {2, 3, per - 1, per, per + 1, 2 * per - 1, kFramesMax, 1 + bench.below(kFramesMax)};
      for (int frames : counts) {
        if (frames < 2 || frames > kFramesMax) continue;
        for (int style = 0; style < kStyles; ++style) {
          std::vector<std::vector<int>> alpha;
          for (int f = 0; f < frames; ++f) alpha.push_back(bench.alphas(stage, style));
          bench.add_packed(group, op, stage, frames, alpha);
          bench.add_idle(bench.below(2));
        }
      }
    }
    bench.run();
  }

  // ties, zeros and saturated values, one style for every frame or a different one each
  {
    const int group = bench.open_group("ties and saturation");
    for (int op : {kOpSpc, kOpRep, kOpRate1, kOpRepSpc, kOpLeafIf}) {
      for (int stage = min_stage(op); stage <= max_stage(op); ++stage) {
        for (int style : {kEqualMag, kSmall, kSaturated, kZero}) {
          bench.add_node(group, op, stage, bench.below(kSlots), bench.alphas(stage, style));
          if (stage > kLanesLog2) continue;
          const int frames = 2 + bench.below(kFramesMax - 1);
          std::vector<std::vector<int>> alpha;
          for (int f = 0; f < frames; ++f) {
            alpha.push_back(bench.alphas(stage, bench.below(2) ? style : bench.below(kStyles)));
          }
          bench.add_packed(group, op, stage, frames, alpha);
        }
      }
    }
    bench.run();
  }

  // SPC parity odd in some frames of a beat and even in others
  {
    const int group = bench.open_group("SPC parity per frame");
    for (int round = 0; round < 40; ++round) {
      const int stage = bench.range(2, std::min(kLanesLog2, kNMaxLog2));
      const int frames = 2 + bench.below(kFramesMax - 1);
      std::vector<std::vector<int>> alpha;
      for (int f = 0; f < frames; ++f) {
        std::vector<int> node = bench.alphas(stage, bench.below(kStyles));
        // force the parity of every frame to a pattern of its own
        const int want = (f + round) % 3 == 0 ? 1 : (f % 2);
        int parity = 0;
        for (int v : node) parity ^= hard(v);
        if (parity != want) node[size_t(bench.below(int(node.size())))] *= -1;
        parity = 0;
        for (int v : node) parity ^= hard(v);
        if (parity != want) {
          for (int& v : node) {
            if (v == 0) {
              v = -1 - bench.below(5);
              break;
            }
          }
        }
        alpha.push_back(node);
      }
      bench.add_packed(group, kOpSpc, stage, frames, alpha);
    }
    bench.run();
  }

  // REP sums near zero and at full scale
  {
    const int group = bench.open_group("REP sums near zero and full scale");
    for (int stage = 1; stage <= kNMaxLog2; ++stage) {
      const int64_t full = int64_t(127) << stage;
      for (int64_t target : {int64_t(-1), int64_t(0), int64_t(1), -full, full, -full + 1, full - 1}) {
        bench.add_node(group, kOpRep, stage, bench.below(kSlots), bench.alphas_summing(stage, target));
      }
      if (stage > kLanesLog2) continue;
      for (int round = 0; round < 4; ++round) {
        const int frames = 2 + bench.below(kFramesMax - 1);
        std::vector<std::vector<int>> alpha;
        for (int f = 0; f < frames; ++f) {
          const int64_t choices[] = {-1, 0, 1, -(int64_t(127) << stage), int64_t(127) << stage};
          alpha.push_back(bench.alphas_summing(stage, choices[bench.below(5)]));
        }
        bench.add_packed(group, kOpRep, stage, frames, alpha);
      }
    }
    bench.run();
  }

  // every record changes its value, so the cycle it becomes visible in is seen
  {
    const int group = bench.open_group("record cycle, changing values");
    for (int round = 0; round < 300; ++round) {
      const int op = bench.below(2) ? kOpRep : kOpSpc;
      const bool packed = bench.below(2);
      const int top = packed ? std::min(kLanesLog2, kNMaxLog2) : std::min(kNMaxLog2, kLanesLog2 + 3);
      const int stage = bench.range(min_stage(op), top);
      const int frames = packed ? 2 + bench.below(kFramesMax - 1) : 1;
      const int base = packed ? 0 : bench.below(kSlots);
      std::vector<std::vector<int>> alpha;
      for (int f = 0; f < frames; ++f) {
        std::vector<int> node;
        for (int tries = 0; tries < 20; ++tries) {
          node = bench.alphas(stage, bench.below(kStyles));
          if (bench.differs_from_queued(Bench::record_of(op, base + f, node))) break;
        }
        alpha.push_back(node);
      }
      if (packed) {
        bench.add_packed(group, op, stage, frames, alpha);
      } else {
        bench.add_node(group, op, stage, base, alpha[0]);
      }
      bench.add_idle(bench.below(3) == 0 ? bench.below(7) : 0);
    }
    bench.run();
  }

  // idle cycles between the beats of a packed step; the beats of an unpacked node stay back to back
  {
    const int group = bench.open_group("idle cycles between packed beats");
    for (int round = 0; round < 120; ++round) {
      const int op = ops[bench.below(5)];
      const int stage = bench.range(min_stage(op), std::min(max_stage(op), kLanesLog2));
      const int frames = 2 + bench.below(kFramesMax - 1);
      std::vector<std::vector<int>> alpha;
      for (int f = 0; f < frames; ++f) alpha.push_back(bench.alphas(stage, bench.below(kStyles)));
      bench.add_packed(group, op, stage, frames, alpha, 1 + bench.below(3));
      if (bench.below(2)) {
        bench.add_node(group, op, stage, bench.below(kSlots), bench.alphas(stage, bench.below(kStyles)));
      }
    }
    bench.run();
  }

  // records of one slot written in consecutive cycles, unpacked and packed
  {
    const int group = bench.open_group("one slot in consecutive cycles");
    for (int round = 0; round < 200; ++round) {
      const int op = bench.below(2) ? kOpRep : kOpSpc;
      const int stage = bench.range(min_stage(op), std::min(kLanesLog2 + 1, kNMaxLog2));
      const int slot = bench.below(kSlots);
      const int repeats = 2 + bench.below(4);
      for (int r = 0; r < repeats; ++r) {
        if (stage <= kLanesLog2 && bench.below(2)) {
          const int frames = 2 + bench.below(std::min(kFramesMax, frames_per_beat(stage)) - 1);
          std::vector<std::vector<int>> alpha;
          for (int f = 0; f < frames; ++f) alpha.push_back(bench.alphas(stage, bench.below(kStyles)));
          bench.add_packed(group, op, stage, frames, alpha);
        } else {
          const int other = kOpRep + kOpSpc - op;
          const int kind = (stage >= min_stage(other) && bench.below(3) == 0) ? other : op;
          bench.add_node(group, kind, stage, slot, bench.alphas(stage, bench.below(kStyles)));
        }
      }
      bench.add_idle(bench.below(3));
    }
    bench.run();
  }

  // nodes cut short before their last beat, then whole nodes of the same slot
  {
    const int group = bench.open_group("nodes cut short");
    for (int round = 0; round < 100; ++round) {
      const int op = ops[bench.below(5)];
      if (max_stage(op) < kLanesLog2 + 2) continue;
      const int stage = bench.range(kLanesLog2 + 2, std::min(max_stage(op), kLanesLog2 + 5));
      const int slot = bench.below(kSlots);
      bench.add_node(group, op, stage, slot, bench.alphas(stage, bench.below(kStyles)), 1 + bench.below(3));
      bench.add_idle(bench.below(20));
      bench.add_node(group, op, stage, slot, bench.alphas(stage, bench.below(kStyles)));
      bench.add_idle(bench.below(3));
    }
    bench.run();
  }

  // beats of other steps and invalid beats with node fields write nothing
  {
    const int group = bench.open_group("other beats between nodes");
    for (int round = 0; round < 150; ++round) {
      const int op = ops[bench.below(5)];
      const int stage = bench.range(min_stage(op), std::min(max_stage(op), kLanesLog2 + 2));
      bench.add_node(group, op, stage, bench.below(kSlots), bench.alphas(stage, bench.below(kStyles)));
      bench.add_idle(1 + bench.below(4), true);
    }
    bench.run();
  }

  // random steps, packed and unpacked, back to back or with gaps
  {
    const int group = bench.open_group("random steps");
    for (int round = 0; round < 600; ++round) {
      const int op = ops[bench.below(5)];
      const int stage = bench.range(min_stage(op), max_stage(op));
      const int frames = 1 + bench.below(kFramesMax);
      if (stage <= kLanesLog2 && frames > 1) {
        std::vector<std::vector<int>> alpha;
        for (int f = 0; f < frames; ++f) alpha.push_back(bench.alphas(stage, bench.below(kStyles)));
        bench.add_packed(group, op, stage, frames, alpha, bench.below(4) == 0 ? bench.below(2) : 0);
      } else {
        const int count = stage > 10 ? 1 : std::min(frames, 4);
        for (int f = 0; f < count; ++f) bench.add_node(group, op, stage, f, bench.alphas(stage, bench.below(kStyles)));
      }
      if (bench.below(2)) bench.add_idle(bench.below(4), bench.below(2));
    }
    bench.run();
  }

  int passed = 0, failed = 0;
  for (const Group& g : bench.groups()) {
    std::printf("nodes: %-40s %6d passed, %d failed\n", g.name.c_str(), g.passed, g.failed);
    passed += g.passed;
    failed += g.failed;
  }
  std::printf("nodes: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
