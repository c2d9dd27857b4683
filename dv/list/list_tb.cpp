#include <algorithm>
#include <array>
#include <cstdarg>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vpcp_list.h"
#include "pcp_model.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace {

// field widths of pcp_core_pkg at the build's N_MAX
constexpr int kStages = PCP_N_MAX_LOG2;
constexpr int kListMax = 32;
constexpr int kLrbMax = 32;
constexpr int kPathW = 5;
constexpr int kActiveW = kPathW + 1;
constexpr int kStageW = 4;
constexpr int kOpW = 3;
constexpr int kPenW = 7 + 12;
constexpr int kMagW = 7;
constexpr int kPosW = 12;
constexpr int kLrbW = kPosW + kMagW;
constexpr int kRowW = 3 * kStages * kPathW;
constexpr int kRecW = 1 + kPathW + kLrbMax;
constexpr int kResLat = 12;
constexpr uint32_t kMetricMax = 65535;
// cycles after the last node result by which order_o must be valid
constexpr uint64_t kOrderSettle = 2;
constexpr uint64_t kPenMax = (uint64_t(1) << kPenW) - 1;

// a candidate step and the row copy after the last one, by list size
int cand_cycles(int list_size) { return list_size > 8 ? 6 : 4; }
int copy_cycles(int list_size) { return list_size > 8 ? 4 : 0; }

int log2_of(int value) {
  int n = 0;
  while ((1 << n) < value) ++n;
  return n;
}

enum Op { OP_F = 0, OP_G = 1, OP_RATE1 = 2, OP_REP = 3, OP_SPC = 4, OP_REPSPC = 5, OP_LEAF_IF = 6, OP_RATE0 = 7 };

const char* op_name(int op) {
  static const char* names[] = {"F", "G", "RATE1", "REP", "SPC", "REPSPC", "LEAF_IF", "RATE0"};
  return names[op & 7];
}

bool forks(int op) { return op == OP_REP || op == OP_RATE1 || op == OP_SPC || op == OP_LEAF_IF; }
bool has_result(int op) { return forks(op) || op == OP_RATE0; }

// candidate steps of a list phase
int phase_steps(int op, int stage, int list_size) {
  const int length = 1 << stage;
  switch (op) {
    case OP_RATE1:
      return std::min(list_size - 1, length);
    case OP_SPC:
      return std::min(list_size, length) - 1;
    default:
      return 1;
  }
}

uint32_t metric_add(uint32_t metric, uint64_t penalty) {
  return uint32_t(std::min<uint64_t>(kMetricMax, uint64_t(metric) + penalty));
}

// an SPC step inverts q_t and q_0, so q_0 gives back its magnitude when it is already inverted
uint32_t spc_penalty(int magnitude, int weakest, bool weakest_inverted) {
  return uint32_t(weakest_inverted ? magnitude - weakest : magnitude + weakest);
}

// candidates 2p + b ordered by (metric, index); the min(L, 2A) lowest, in that order
std::vector<int> survivors_of(const std::vector<uint32_t>& metric0, const std::vector<uint32_t>& metric1,
                              int list_size) {
  std::vector<std::pair<uint32_t, int>> keys;
  for (size_t p = 0; p < metric0.size(); ++p) {
    keys.emplace_back(metric0[p], int(2 * p));
    keys.emplace_back(metric1[p], int(2 * p + 1));
  }
  std::sort(keys.begin(), keys.end());
  std::vector<int> kept;
  for (size_t i = 0; i < keys.size() && int(i) < list_size; ++i) kept.push_back(keys[i].second);
  return kept;
}

// paths by (metric, path index)
std::vector<int> ranked_paths(const std::vector<uint32_t>& metrics) {
  std::vector<int> order(metrics.size());
  for (size_t p = 0; p < order.size(); ++p) order[p] = int(p);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return metrics[a] < metrics[b]; });
  return order;
}

using pcp::get_bits;
using pcp::put_bits;

struct Lrb {
  int pos = 0;
  int mag = 0;
};

struct Result {
  int path = 0;
  int op = 0;
  uint64_t pen0 = 0;
  uint64_t pen1 = 0;
  bool parity = false;
  Lrb lrb[kLrbMax];
};

struct Row {
  int alpha[kStages];
  int bl[kStages];
  int br[kStages];
};

bool same_row(const Row& a, const Row& b) {
  for (int s = 0; s < kStages; ++s) {
    if (a.alpha[s] != b.alpha[s] || a.bl[s] != b.bl[s] || a.br[s] != b.br[s]) return false;
  }
  return true;
}

// the list manager as its unit contract states it: every step moves whole histories, rows included
class Contract {
 public:
  int list_size = 2;
  int active = 1;
  uint32_t metric[kListMax] = {};
  Row rows[kListMax];
  uint8_t value[kListMax] = {};
  uint32_t flips[kListMax] = {};
  int src[kListMax] = {};
  bool src_known = false;
  Lrb lrb[kListMax][kLrbMax];
  bool parity[kListMax] = {};
  bool lrb_known[kListMax] = {};
  uint64_t pen0[kListMax] = {};
  uint64_t pen1[kListMax] = {};

  void start(int size) {
    list_size = size;
    active = 1;
    src_known = false;
    for (int p = 0; p < kListMax; ++p) {
      metric[p] = 0;
      value[p] = 0;
      flips[p] = 0;
      src[p] = 0;
      lrb_known[p] = false;
      for (int s = 0; s < kStages; ++s) rows[p].alpha[s] = rows[p].bl[s] = rows[p].br[s] = p;
    }
  }

  void set(int path, int op, int stage) {
    Row& row = rows[path];
    switch (op) {
      case OP_F:
        row.alpha[stage - 1] = path;
        break;
      case OP_G:
        row.alpha[stage - 1] = path;
        row.bl[stage - 1] = path;
        break;
      case OP_RATE1:
      case OP_SPC:
        row.bl[stage - 1] = path;
        row.br[stage - 1] = path;
        break;
      case OP_LEAF_IF:
        row.bl[0] = path;
        break;
      default:
        break;
    }
  }

  void result(const Result& res) {
    switch (res.op) {
      case OP_RATE0:
        metric[res.path] = metric_add(metric[res.path], res.pen0);
        break;
      case OP_REP:
      case OP_LEAF_IF:
        pen0[res.path] = res.pen0;
        pen1[res.path] = res.pen1;
        break;
      case OP_RATE1:
      case OP_SPC:
        for (int t = 0; t < kLrbMax; ++t) lrb[res.path][t] = res.lrb[t];
        parity[res.path] = res.parity;
        lrb_known[res.path] = true;
        break;
      default:
        break;
    }
  }

  // the first `steps` candidate steps of a list phase
  void phase(int op, int stage, int steps) {
    if (steps == 0) return;
    for (int p = 0; p < kListMax; ++p) {
      value[p] = 0;
      flips[p] = 0;
    }
    // the ranked positions of a path are those of the slot that ran its node step
    for (int p = 0; p < active; ++p) src[p] = rows[p].br[stage - 1];
    src_known = op == OP_RATE1 || op == OP_SPC;
    std::vector<uint32_t> metric0, metric1;
    if (op == OP_REP || op == OP_LEAF_IF) {
      for (int p = 0; p < active; ++p) {
        metric0.push_back(metric_add(metric[p], pen0[p]));
        metric1.push_back(metric_add(metric[p], pen1[p]));
      }
      for (int i : survive(metric0, metric1)) value[i] = 1;
      return;
    }
    if (op == OP_SPC) {
      for (int p = 0; p < active; ++p) {
        if (parity[src[p]]) {
          metric[p] = metric_add(metric[p], lrb[src[p]][0].mag);
          flips[p] |= 1;
        }
      }
    }
    const int first = op == OP_SPC ? 1 : 0;
    for (int t = first; t < first + steps; ++t) {
      metric0.clear();
      metric1.clear();
      for (int p = 0; p < active; ++p) {
        const Lrb* ranked = lrb[src[p]];
        const uint32_t added =
            op == OP_RATE1 ? uint32_t(ranked[t].mag) : spc_penalty(ranked[t].mag, ranked[0].mag, flips[p] & 1);
        metric0.push_back(metric[p]);
        metric1.push_back(metric_add(metric[p], added));
      }
      for (int i : survive(metric0, metric1)) {
        flips[i] |= 1u << t;
        if (op == OP_SPC) flips[i] ^= 1;
      }
    }
  }

  std::vector<int> order() const { return ranked_paths(std::vector<uint32_t>(metric, metric + active)); }

 private:
  // returns the survivors that took b = 1
  std::vector<int> survive(const std::vector<uint32_t>& metric0, const std::vector<uint32_t>& metric1) {
    const std::vector<int> survivors = survivors_of(metric0, metric1, list_size);
    Row next_rows[kListMax];
    uint8_t next_value[kListMax];
    uint32_t next_flips[kListMax], next_metric[kListMax];
    int next_src[kListMax];
    std::vector<int> taken;
    for (size_t i = 0; i < survivors.size(); ++i) {
      const int p = survivors[i] >> 1;
      next_rows[i] = rows[p];
      next_value[i] = value[p];
      next_flips[i] = flips[p];
      next_src[i] = src[p];
      next_metric[i] = (survivors[i] & 1) ? metric1[p] : metric0[p];
      if (survivors[i] & 1) taken.push_back(int(i));
    }
    active = int(survivors.size());
    for (int i = 0; i < active; ++i) {
      rows[i] = next_rows[i];
      value[i] = next_value[i];
      flips[i] = next_flips[i];
      src[i] = next_src[i];
      metric[i] = next_metric[i];
    }
    return taken;
  }
};

struct Step {
  int op;
  int stage;
};

enum PenMode { PEN_SMALL, PEN_ZERO, PEN_SATURATED, PEN_WIDE, PEN_MIXED };
enum AbortAt { ABORT_WAIT, ABORT_STEP, ABORT_COPY };

struct Job {
  std::string name;
  int list_size = 2;
  std::vector<Step> steps;
  PenMode pens = PEN_SMALL;
  int max_beats = 1;
  // abort in list phase abort_phase, abort_offset cycles into its wait, into candidate step
  // abort_step, or into the row copy
  int abort_phase = -1;
  AbortAt abort_at = ABORT_STEP;
  int abort_step = 0;
  int abort_offset = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), dut_(new Vpcp_list) {
    Verilated::threadContextp()->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    clear_inputs();
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_ni = 1;
    for (int i = 0; i < 2; ++i) tick();
  }

  pcp::Rng& rng() { return rng_; }

  struct Counts {
    uint64_t cycles = 0;
    uint64_t states = 0;
    uint64_t orders = 0;
    uint64_t flip_slots = 0;
    uint64_t phases = 0;
  };
  const Counts& counts() const { return counts_; }

  // returns the failures of the job, empty when it passed
  std::vector<std::string> run(const Job& job) {
    failures_.clear();
    job_ = &job;
    if (dut_->busy_o) fail("busy before the job's start");

    // start
    clear_inputs();
    dut_->start_i = 1;
    dut_->list_log2_i = log2_of(job.list_size);
    model_.start(job.list_size);
    rows_known_ = true;
    const int cand = cand_cycles(job.list_size);
    const int copy = copy_cycles(job.list_size);
    cycle_step();

    size_t step = 0;
    int path = 0, beat = 0, beats = 1, active = 1;
    uint64_t next_free = cycle_;
    int phases = 0;
    bool aborted = false;
    busy_from_ = busy_to_ = 0;
    pending_.clear();
    phase_at_ = 0;
    while (true) {
      clear_inputs();
      dut_->abort_i = abort_level_;
      const bool issuing = !aborted && step < job.steps.size() && cycle_ >= next_free;
      if (issuing) {
        const Step& current = job.steps[step];
        if (path == 0 && beat == 0) {
          active = model_.active;
          beats = 1 + int(rng_.below(job.max_beats));
        }
        if (beat == 0) {
          put_set(path, current.op, current.stage);
          deferred_sets_.push_back({path, current.op, current.stage});
        }
        if (beat == beats - 1) {
          if (has_result(current.op)) pending_.emplace(cycle_ + kResLat, make_result(path, current));
          if (path == active - 1 && forks(current.op)) {
            const int total = phase_steps(current.op, current.stage, job.list_size);
            int run_steps = total;
            busy_to_ = cycle_ + kResLat + uint64_t(cand) * total + copy;
            if (phases == job.abort_phase) {
              // a step that has begun ends with its write, while the wait and the copy stop at once
              const uint64_t steps_at = cycle_ + kResLat + 1;
              if (job.abort_at == ABORT_WAIT) {
                run_steps = 0;
                abort_at_ = cycle_ + 1 + job.abort_offset;
                busy_to_ = abort_at_;
              } else if (job.abort_at == ABORT_STEP) {
                run_steps = std::min(total, job.abort_step + 1);
                abort_at_ = steps_at + uint64_t(cand) * (run_steps - 1) + job.abort_offset;
                busy_to_ = steps_at + uint64_t(cand) * run_steps - 1;
              } else {
                abort_at_ = steps_at + uint64_t(cand) * total + job.abort_offset;
                busy_to_ = abort_at_;
              }
              aborted = true;
              // the rows of a long list are copied only by a copy that runs to its end
              if (copy != 0) rows_known_ = false;
            }
            put_cmd(current.op, current.stage);
            busy_from_ = cycle_ + 1;
            phase_at_ = cycle_ + kResLat;
            phase_op_ = current.op;
            phase_stage_ = current.stage;
            phase_run_ = run_steps;
            next_free = busy_to_ + 1;
            ++phases;
          }
        }
        if (++beat == beats) {
          beat = 0;
          if (++path == active) {
            path = 0;
            ++step;
          }
        }
      }
      const bool done = (aborted || step >= job.steps.size()) && pending_.empty() && cycle_ > busy_to_ + 2 &&
                        cycle_ > abort_at_ + 2 && cycle_ > last_result_ + kOrderSettle;
      if (done) break;
      if (cycle_ == abort_at_) abort_level_ = true;
      dut_->abort_i = abort_level_;
      // a rate-0 result after the aborted phase must not reach the metrics
      if (aborted && abort_at_ != 0 && cycle_ == busy_to_ + 2) {
        Result stray;
        stray.op = OP_RATE0;
        stray.pen0 = kPenMax;
        put_result(stray);
        last_result_ = cycle_;
      }
      auto due = pending_.find(cycle_);
      if (due != pending_.end()) {
        put_result(due->second);
        last_result_ = cycle_;
        if (!(aborted && cycle_ >= abort_at_)) deferred_results_.push_back(due->second);
        pending_.erase(due);
      }
      cycle_step();
    }

    // final state, then idle cycles with abort dropped
    check_state(true);
    abort_level_ = false;
    abort_at_ = 0;
    clear_inputs();
    for (int i = 0; i < 2; ++i) cycle_step();
    return failures_;
  }

 private:
  void fail(const char* fmt, ...) {
    if (failures_.size() >= 6) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    failures_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  }

  Result make_result(int path, const Step& step) {
    Result res;
    res.path = path;
    res.op = step.op;
    const PenMode mode = job_->pens == PEN_MIXED ? PenMode(rng_.below(4)) : job_->pens;
    auto pen = [&]() -> uint64_t {
      switch (mode) {
        case PEN_ZERO:
          return 0;
        case PEN_SATURATED:
          return kPenMax;
        case PEN_WIDE:
          return rng_.below(uint32_t(kPenMax + 1));
        default:
          return rng_.below(16);
      }
    };
    res.pen0 = pen();
    res.pen1 = pen();
    res.parity = rng_.below(2);
    const int length = 1 << step.stage;
    const int real = std::min(length, kLrbMax);
    std::vector<int> positions;
    while (int(positions.size()) < real) {
      const int pos = int(rng_.below(length));
      if (std::find(positions.begin(), positions.end(), pos) == positions.end()) positions.push_back(pos);
    }
    std::vector<std::pair<int, int>> keys;
    for (int pos : positions) {
      const int mag = mode == PEN_ZERO ? 0 : mode == PEN_SATURATED ? 127 : int(rng_.below(mode == PEN_SMALL ? 6 : 128));
      keys.emplace_back(mag, pos);
    }
    std::sort(keys.begin(), keys.end());
    for (int t = 0; t < kLrbMax; ++t) {
      if (t < real) {
        res.lrb[t].mag = keys[t].first;
        res.lrb[t].pos = keys[t].second;
      } else {
        res.lrb[t].mag = int(rng_.below(128));
        res.lrb[t].pos = int(rng_.below(1 << kPosW));
      }
    }
    return res;
  }

  void clear_inputs() {
    dut_->start_i = 0;
    dut_->abort_i = 0;
    std::memset(&dut_->set_i, 0, sizeof dut_->set_i);
    std::memset(&dut_->res_i, 0, sizeof dut_->res_i);
    std::memset(&dut_->cmd_i, 0, sizeof dut_->cmd_i);
  }

  // ptr_set_t fields from the top are valid, path, op and stage
  void put_set(int path, int op, int stage) {
    put_bits(dut_->set_i, 0, kStageW, stage);
    put_bits(dut_->set_i, kStageW, kOpW, op);
    put_bits(dut_->set_i, kStageW + kOpW, kPathW, path);
    put_bits(dut_->set_i, kStageW + kOpW + kPathW, 1, 1);
  }

  void put_cmd(int op, int stage) {
    put_bits(dut_->cmd_i, 0, kStageW, stage);
    put_bits(dut_->cmd_i, kStageW, kOpW, op);
    put_bits(dut_->cmd_i, kStageW + kOpW, 1, 1);
  }

  // node_res_t fields from the top are valid, path, op, pen0, pen1, parity and lrb[31..0]
  void put_result(const Result& res) {
    int lsb = 0;
    for (int t = 0; t < kLrbMax; ++t) {
      put_bits(dut_->res_i, lsb, kMagW, res.lrb[t].mag);
      put_bits(dut_->res_i, lsb + kMagW, kPosW, res.lrb[t].pos);
      lsb += kLrbW;
    }
    put_bits(dut_->res_i, lsb, 1, res.parity);
    put_bits(dut_->res_i, lsb + 1, kPenW, res.pen1);
    put_bits(dut_->res_i, lsb + 1 + kPenW, kPenW, res.pen0);
    put_bits(dut_->res_i, lsb + 1 + 2 * kPenW, kOpW, res.op);
    put_bits(dut_->res_i, lsb + 1 + 2 * kPenW + kOpW, kPathW, res.path);
    put_bits(dut_->res_i, lsb + 1 + 2 * kPenW + kOpW + kPathW, 1, 1);
  }

  void check_state(bool final) {
    ++counts_.states;
    const int active = int(get_bits(dut_->active_o, 0, kActiveW));
    if (active != model_.active) fail("active_o %d, expected %d", active, model_.active);
    for (int p = 0; p < model_.active && rows_known_; ++p) {
      Row row;
      for (int s = 0; s < kStages; ++s) {
        row.br[s] = int(get_bits(dut_->ptr_o, p * kRowW + s * kPathW, kPathW));
        row.bl[s] = int(get_bits(dut_->ptr_o, p * kRowW + (kStages + s) * kPathW, kPathW));
        row.alpha[s] = int(get_bits(dut_->ptr_o, p * kRowW + (2 * kStages + s) * kPathW, kPathW));
      }
      if (!same_row(row, model_.rows[p])) {
        std::string seen, expected;
        for (int s = kStages - 1; s >= 0; --s) {
          seen += std::to_string(row.alpha[s]) + "/" + std::to_string(row.bl[s]) + "/" + std::to_string(row.br[s]) + " ";
          expected += std::to_string(model_.rows[p].alpha[s]) + "/" + std::to_string(model_.rows[p].bl[s]) + "/" +
                      std::to_string(model_.rows[p].br[s]) + " ";
        }
        fail("row %d (alpha/bl/br by stage from the top) %s, expected %s", p, seen.c_str(), expected.c_str());
      }
    }
    // a path that has not been active in this job keeps the pointers of its start, every stage on its own slot,
    // because only survivors' rows are copied and only active paths issue steps
    for (int p = model_.active; p < kListMax && rows_known_; ++p) {
      for (int s = 0; s < kStages; ++s) {
        const int br = int(get_bits(dut_->ptr_o, p * kRowW + s * kPathW, kPathW));
        const int bl = int(get_bits(dut_->ptr_o, p * kRowW + (kStages + s) * kPathW, kPathW));
        const int alpha = int(get_bits(dut_->ptr_o, p * kRowW + (2 * kStages + s) * kPathW, kPathW));
        if (br != p || bl != p || alpha != p) {
          fail("inactive row %d at stage %d names %d/%d/%d, expected its own slot", p, s, alpha, bl, br);
          break;
        }
      }
    }
    for (int p = 0; p < model_.active; ++p) {
      const uint32_t flips = uint32_t(get_bits(dut_->rec_o, p * kRecW, kLrbMax));
      const int src = int(get_bits(dut_->rec_o, p * kRecW + kLrbMax, kPathW));
      const int value = int(get_bits(dut_->rec_o, p * kRecW + kLrbMax + kPathW, 1));
      if (flips != model_.flips[p] || value != model_.value[p]) {
        fail("record %d value %d flips %08x, expected value %d flips %08x", p, value, flips, model_.value[p],
             model_.flips[p]);
      }
      if (model_.src_known && src != model_.src[p]) fail("record %d src %d, expected %d", p, src, model_.src[p]);
    }
    for (int slot = 0; slot < kListMax; ++slot) {
      if (!model_.lrb_known[slot]) continue;
      ++counts_.flip_slots;
      for (int t = 0; t < kLrbMax; ++t) {
        const int pos = int(get_bits(dut_->flip_pos_o, (slot * kLrbMax + t) * kPosW, kPosW));
        if (pos != model_.lrb[slot][t].pos) {
          fail("flip_pos[%d][%d] %d, expected %d", slot, t, pos, model_.lrb[slot][t].pos);
          break;
        }
      }
    }
    const bool order_valid = dut_->order_valid_o;
    if (final && !order_valid) fail("order_valid_o low at the end of the job");
    if (order_valid) {
      ++counts_.orders;
      const std::vector<int> expected = model_.order();
      for (int r = 0; r < model_.active; ++r) {
        const int path = int(get_bits(dut_->order_o, r * kPathW, kPathW));
        if (path != expected[r]) {
          std::string metrics;
          for (int p = 0; p < model_.active; ++p) metrics += " " + std::to_string(model_.metric[p]);
          fail("order_o[%d] %d, expected %d (metrics%s)", r, path, expected[r], metrics.c_str());
          break;
        }
      }
    }
  }

  // one clock cycle: check the outputs against the contract, then the clock edge
  void cycle_step() {
    dut_->eval();
    const bool busy_expected = cycle_ >= busy_from_ && cycle_ <= busy_to_;
    if (bool(dut_->busy_o) != busy_expected) {
      fail("busy_o %d, expected %d (phase busy from %" PRIu64 " to %" PRIu64 ")", int(dut_->busy_o), busy_expected,
           busy_from_, busy_to_);
    }
    const bool in_phase = phase_at_ != 0 && cycle_ >= busy_from_ && cycle_ <= busy_to_;
    if (!in_phase && busy_from_ != 0 && !dut_->start_i) check_state(false);
    tick();
    for (const auto& set : deferred_sets_) model_.set(set[0], set[1], set[2]);
    for (const Result& res : deferred_results_) model_.result(res);
    deferred_sets_.clear();
    deferred_results_.clear();
    if (phase_at_ != 0 && cycle_ == phase_at_ + 1) {
      model_.phase(phase_op_, phase_stage_, phase_run_);
      ++counts_.phases;
    }
    if (Verilated::threadContextp()->gotError()) {
      Verilated::threadContextp()->gotError(false);
      fail("assertion failed in the design");
    }
  }

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    ++cycle_;
    ++counts_.cycles;
  }

  pcp::Rng rng_;
  std::unique_ptr<Vpcp_list> dut_;
  Contract model_;
  Counts counts_;
  const Job* job_ = nullptr;
  std::vector<std::string> failures_;
  std::vector<std::array<int, 3>> deferred_sets_;
  std::vector<Result> deferred_results_;
  std::map<uint64_t, Result> pending_;
  uint64_t cycle_ = 0;
  uint64_t busy_from_ = 0;
  uint64_t busy_to_ = 0;
  uint64_t phase_at_ = 0;
  uint64_t abort_at_ = 0;
  uint64_t last_result_ = 0;
  bool abort_level_ = false;
  bool rows_known_ = true;
  int phase_op_ = 0;
  int phase_stage_ = 0;
  int phase_run_ = 0;
};

// steps of a compiled schedule as the sequencer issues them, REP-SPC expanded
void schedule(const std::vector<uint8_t>& records, size_t& next, int stage, int forced, std::vector<Step>& steps) {
  const int kind = forced >= 0 ? forced : records.at(next++);
  switch (kind) {
    case pcp::REC_INTERNAL:
    case pcp::REC_REPSPC:
      steps.push_back({OP_F, stage});
      schedule(records, next, stage - 1, kind == pcp::REC_REPSPC ? pcp::REC_REP : -1, steps);
      steps.push_back({OP_G, stage});
      schedule(records, next, stage - 1, kind == pcp::REC_REPSPC ? pcp::REC_SPC : -1, steps);
      break;
    case pcp::REC_RATE0:
      steps.push_back({OP_RATE0, stage});
      break;
    case pcp::REC_RATE1:
      steps.push_back({OP_RATE1, stage});
      break;
    case pcp::REC_REP:
      steps.push_back({OP_REP, stage});
      break;
    case pcp::REC_SPC:
      steps.push_back({OP_SPC, stage});
      break;
    case pcp::REC_LEAF_IF:
      steps.push_back({OP_LEAF_IF, stage});
      break;
    default:
      break;
  }
}

std::vector<Step> tree_steps(const std::vector<uint8_t>& frozen) {
  std::vector<Step> steps;
  const std::vector<uint8_t> records = pcp::compile_profile(frozen);
  size_t next = 0;
  int n = 0;
  while ((size_t(1) << n) < frozen.size()) ++n;
  schedule(records, next, n, -1, steps);
  return steps;
}

std::vector<uint8_t> random_mask(pcp::Rng& rng, int n) {
  std::vector<uint8_t> frozen(size_t(1) << n);
  const uint32_t density = 1 + rng.below(7);
  for (auto& bit : frozen) bit = rng.below(8) < density;
  return frozen;
}

Job make_job(const std::string& name, int list_size, std::vector<Step> steps, PenMode pens, int max_beats) {
  Job job;
  job.name = name;
  job.list_size = list_size;
  job.steps = std::move(steps);
  job.pens = pens;
  job.max_beats = max_beats;
  return job;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool quick = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+quick") == 0) quick = true;
  }
  std::printf("list: stages %d, seed %" PRIu64 "\n", kStages, seed);

  Bench bench(seed);
  pcp::Rng& rng = bench.rng();
  std::vector<Job> jobs;
  const int sizes[] = {2, 4, 8, 16, 32};

  // a single path issues steps and takes rate-0 results, with no list phase
  jobs.push_back(make_job("no fork L=1", 1,
                          {{OP_F, 5}, {OP_F, 4}, {OP_RATE0, 3}, {OP_G, 4}, {OP_RATE0, 3}, {OP_G, 5}, {OP_RATE0, 4}},
                          PEN_WIDE, 2));

  // every leaf kind at the root and below, with A growing to L
  for (int list_size : sizes) {
    const std::string tag = " L=" + std::to_string(list_size);
    jobs.push_back(make_job("REP chain" + tag, list_size,
                            {{OP_REP, 5}, {OP_REP, 3}, {OP_REP, 2}, {OP_REP, 1}, {OP_REP, 2}, {OP_REP, 4}}, PEN_SMALL,
                            1));
    jobs.push_back(make_job("leaf IF chain" + tag, list_size,
                            {{OP_LEAF_IF, 1}, {OP_G, 2}, {OP_LEAF_IF, 1}, {OP_G, 2}, {OP_LEAF_IF, 1}, {OP_LEAF_IF, 1},
                             {OP_LEAF_IF, 1}, {OP_LEAF_IF, 1}},
                            PEN_SMALL, 1));
    for (int stage : {1, 2, 3, 5, 8}) {
      jobs.push_back(make_job("rate-1 of 2^" + std::to_string(stage) + tag, list_size,
                              {{OP_RATE1, stage}, {OP_RATE1, stage}}, PEN_SMALL, 2));
      if (stage >= 2) {
        jobs.push_back(make_job("SPC of 2^" + std::to_string(stage) + tag, list_size,
                                {{OP_SPC, stage}, {OP_SPC, stage}, {OP_SPC, stage}}, PEN_SMALL, 2));
      }
    }
    jobs.push_back(make_job("rate-0 between forks" + tag, list_size,
                            {{OP_REP, 3}, {OP_RATE0, 4}, {OP_RATE0, 2}, {OP_REP, 3}, {OP_RATE0, 6}}, PEN_WIDE, 3));
  }

  // a forking root: path 0 alone runs the node step, and every survivor takes its whole row
  for (int list_size : {16, 32}) {
    const std::string tag = " L=" + std::to_string(list_size);
    const int root = list_size == 32 ? 10 : 11;
    if (root > kStages) continue;
    const std::string size = " N=" + std::to_string(1 << root);
    jobs.push_back(make_job("SPC root" + size + tag, list_size, {{OP_SPC, root}}, PEN_SMALL, 1));
    jobs.push_back(make_job("rate-1 root" + size + tag, list_size, {{OP_RATE1, root}}, PEN_SMALL, 1));
    jobs.push_back(make_job("REP root then SPC" + tag, list_size, {{OP_REP, 5}, {OP_SPC, 5}, {OP_RATE1, 5}}, PEN_SMALL, 1));
  }

  // a trailing rate-0 leaf that reorders the paths after the only fork (K = 1, u_0 free)
  for (int list_size : {2, 16, 32}) {
    std::vector<uint8_t> frozen(32, 1);
    frozen[0] = 0;
    jobs.push_back(make_job("trailing rate-0 N=32 K=1 L=" + std::to_string(list_size), list_size, tree_steps(frozen),
                            PEN_WIDE, 1));
  }

  // sorter ties: every metric equal, and every metric saturated
  for (int list_size : {8, 16, 32}) {
    for (PenMode mode : {PEN_ZERO, PEN_SATURATED}) {
      const std::string tag = std::string(mode == PEN_ZERO ? " tied" : " saturated") + " L=" + std::to_string(list_size);
      jobs.push_back(make_job("REP and rate-1" + tag, list_size,
                              {{OP_REP, 4}, {OP_RATE1, 6}, {OP_RATE0, 3}, {OP_SPC, 6}, {OP_LEAF_IF, 1}}, mode, 1));
      jobs.push_back(make_job("mask n=7" + tag, list_size, tree_steps(random_mask(rng, 7)), mode, 2));
    }
  }

  // back-to-back list phases of one beat per path
  for (int list_size : sizes) {
    std::vector<Step> steps;
    for (int i = 0; i < 12; ++i) {
      const int pick = int(rng.below(4));
      const int op = pick == 0 ? OP_REP : pick == 1 ? OP_LEAF_IF : pick == 2 ? OP_RATE1 : OP_SPC;
      const int stage = op == OP_LEAF_IF ? 1 : 2 + int(rng.below(5));
      steps.push_back({op, stage});
    }
    jobs.push_back(make_job("back-to-back phases L=" + std::to_string(list_size), list_size, steps, PEN_MIXED, 1));
  }

  // aborts as released: in every candidate step of a rate-1 phase at L = 8, and in a REP phase
  for (int step = 0; step < 7; ++step) {
    Job job = make_job("abort in rate-1 step " + std::to_string(step) + " L=8", 8,
                       {{OP_REP, 2}, {OP_RATE1, 6}, {OP_REP, 3}}, PEN_SMALL, 1);
    job.abort_phase = 1;
    job.abort_step = step;
    job.abort_offset = int(rng.below(cand_cycles(8)));
    jobs.push_back(job);
  }
  for (int offset = 0; offset < cand_cycles(4); ++offset) {
    Job job = make_job("abort in a REP step, cycle " + std::to_string(offset) + " L=4", 4, {{OP_REP, 2}, {OP_REP, 3}},
                       PEN_SMALL, 1);
    job.abort_phase = 1;
    job.abort_offset = offset;
    jobs.push_back(job);
  }

  // aborts at long lists: every cycle of the first, a middle and the last step, every cycle of
  // the copy, and the wait
  for (int list_size : {16, 32}) {
    const std::string tag = " L=" + std::to_string(list_size);
    const std::vector<Step> steps = {{OP_RATE1, 6}, {OP_RATE1, 6}, {OP_REP, 3}};
    const int total = phase_steps(OP_RATE1, 6, list_size);
    for (int step : {0, total / 2, total - 1}) {
      for (int offset = 0; offset < cand_cycles(list_size); ++offset) {
        Job job = make_job("abort in rate-1 step " + std::to_string(step) + " cycle " + std::to_string(offset) + tag,
                           list_size, steps, PEN_SMALL, 1);
        job.abort_phase = 1;
        job.abort_step = step;
        job.abort_offset = offset;
        jobs.push_back(job);
      }
    }
    for (int offset = 0; offset < copy_cycles(list_size); ++offset) {
      Job job = make_job("abort in the copy, cycle " + std::to_string(offset) + tag, list_size, steps, PEN_SMALL, 1);
      job.abort_phase = 1;
      job.abort_at = ABORT_COPY;
      job.abort_offset = offset;
      jobs.push_back(job);
    }
    for (int offset : {0, kResLat - 1}) {
      Job job = make_job("abort in the wait, cycle " + std::to_string(offset) + tag, list_size, steps, PEN_SMALL, 1);
      job.abort_phase = 1;
      job.abort_at = ABORT_WAIT;
      job.abort_offset = offset;
      jobs.push_back(job);
    }
  }

  // compiled schedules of random masks, and a few of N = 1,024 at long lists
  const int masks = quick ? 15 : 60;
  for (int i = 0; i < masks; ++i) {
    const int list_size = sizes[rng.below(5)];
    const int n = 5 + int(rng.below(list_size > 8 ? 3 : 4));
    const PenMode mode = PenMode(rng.below(5));
    jobs.push_back(make_job("mask " + std::to_string(i) + " n=" + std::to_string(n) + " L=" + std::to_string(list_size),
                            list_size, tree_steps(random_mask(rng, n)), mode, 1 + int(rng.below(4))));
  }
  for (int i = 0; i < (quick ? 1 : 3); ++i) {
    const int list_size = i == 1 ? 16 : 32;
    jobs.push_back(make_job("mask n=10 " + std::to_string(i) + " L=" + std::to_string(list_size), list_size,
                            tree_steps(random_mask(rng, 10)), PenMode(rng.below(5)), 1));
  }

  int passed = 0, failed = 0;
  for (const Job& job : jobs) {
    const std::vector<std::string> failures = bench.run(job);
    if (failures.empty()) {
      ++passed;
      continue;
    }
    ++failed;
    std::printf("FAIL %s (seed %" PRIu64 ")\n", job.name.c_str(), seed);
    for (const std::string& text : failures) std::printf("  %s\n", text.c_str());
  }
  const Bench::Counts& counts = bench.counts();
  std::printf("list: %" PRIu64 " cycles, %" PRIu64 " list phases, %" PRIu64 " state checks, %" PRIu64
              " order checks, %" PRIu64 " flip position rows\n",
              counts.cycles, counts.phases, counts.states, counts.orders, counts.flip_slots);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  std::printf("list: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
