#include "pcp_model.h"

#include <algorithm>
#include <cmath>
#include <memory>
#include <numeric>
#include <stdexcept>

namespace pcp {

std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u) {
  std::vector<uint8_t> x(u);
  for (size_t half = 1; half < x.size(); half <<= 1) {
    for (size_t base = 0; base < x.size(); base += 2 * half) {
      for (size_t i = base; i < base + half; ++i) x[i] ^= x[i + half];
    }
  }
  return x;
}

std::vector<int> info_positions(const std::vector<uint8_t>& frozen) {
  std::vector<int> positions;
  for (size_t i = 0; i < frozen.size(); ++i) {
    if (!frozen[i]) positions.push_back(static_cast<int>(i));
  }
  return positions;
}

int mask_weight(const std::vector<uint8_t>& frozen) {
  int weight = 0;
  for (uint8_t bit : frozen) weight += bit ? 0 : 1;
  return weight;
}

// profile compiler

namespace {

struct MaskSlices {
  std::vector<uint32_t> frozen_before;

  explicit MaskSlices(const std::vector<uint8_t>& frozen) : frozen_before(frozen.size() + 1, 0) {
    for (size_t i = 0; i < frozen.size(); ++i) frozen_before[i + 1] = frozen_before[i] + (frozen[i] ? 1 : 0);
  }

  uint32_t frozen_count(size_t start, size_t length) const {
    return frozen_before[start + length] - frozen_before[start];
  }
};

int classify_slices(const std::vector<uint8_t>& frozen, const MaskSlices& slices, size_t start, size_t length) {
  const uint32_t frozen_count = slices.frozen_count(start, length);
  if (frozen_count == length) return REC_RATE0;
  if (frozen_count == 0) return REC_RATE1;
  if (length >= 2 && frozen_count == length - 1 && !frozen[start + length - 1]) return REC_REP;
  if (length >= 4 && frozen_count == 1 && frozen[start]) return REC_SPC;
  if (length == 8) {
    static const uint8_t rep_spc[8] = {1, 1, 1, 0, 1, 0, 0, 0};
    bool match = true;
    for (size_t i = 0; i < 8; ++i) match = match && (frozen[start + i] != 0) == (rep_spc[i] != 0);
    if (match) return REC_REPSPC;
  }
  if (length == 2 && !frozen[start] && frozen[start + 1]) return REC_LEAF_IF;
  return REC_INTERNAL;
}

void compile_node(const std::vector<uint8_t>& frozen, const MaskSlices& slices, size_t start, size_t length,
                  std::vector<uint8_t>& records) {
  const int kind = classify_slices(frozen, slices, start, length);
  records.push_back(static_cast<uint8_t>(kind));
  if (kind != REC_INTERNAL) return;
  if (length < 4) throw std::logic_error("internal node shorter than 4");
  compile_node(frozen, slices, start, length / 2, records);
  compile_node(frozen, slices, start + length / 2, length / 2, records);
}

}  // namespace

int classify(const std::vector<uint8_t>& frozen, size_t start, size_t length) {
  MaskSlices slices(frozen);
  return classify_slices(frozen, slices, start, length);
}

std::vector<uint8_t> compile_profile(const std::vector<uint8_t>& frozen) {
  std::vector<uint8_t> records;
  if (frozen.empty() || (frozen.size() & (frozen.size() - 1)) != 0) throw std::invalid_argument("mask length");
  MaskSlices slices(frozen);
  compile_node(frozen, slices, 0, frozen.size(), records);
  return records;
}

std::vector<uint64_t> pack_records(const std::vector<uint8_t>& records) {
  std::vector<uint64_t> words((records.size() + 15) / 16, 0);
  for (size_t i = 0; i < records.size(); ++i) words[i / 16] |= uint64_t(records[i] & 0xF) << (4 * (i % 16));
  return words;
}

// fixed point

int sat_channel(int value) { return std::min(31, std::max(-31, value)); }

int sat_alpha(int value) { return std::min(127, std::max(-127, value)); }

int f_min_sum(int a, int b) {
  const int sign = ((a < 0) != (b < 0)) ? -1 : 1;
  return sign * std::min(std::abs(a), std::abs(b));
}

int g_sum(int a, int b, int beta) { return sat_alpha(beta ? b - a : b + a); }

std::vector<int8_t> front_end(const std::vector<int8_t>& input, int n, int e, bool puncture) {
  const int length = 1 << n;
  if (e < 0 || e > length || static_cast<int>(input.size()) < e) throw std::invalid_argument("front end length");
  std::vector<int8_t> channel(length, puncture ? 0 : 31);
  const int first = puncture ? length - e : 0;
  for (int i = 0; i < e; ++i) channel[first + i] = static_cast<int8_t>(sat_channel(input[i]));
  return channel;
}

std::vector<int8_t> combine(const std::vector<int8_t>& channel, const std::vector<int8_t>& stored) {
  std::vector<int8_t> sums(channel.size());
  for (size_t i = 0; i < channel.size(); ++i) sums[i] = static_cast<int8_t>(sat_channel(channel[i] + stored[i]));
  return sums;
}

// chase ranking and patterns

std::vector<int> chase_rank(const std::vector<int8_t>& channel, int n, int e, bool puncture, int t) {
  const int length = 1 << n;
  if (static_cast<int>(channel.size()) != length) throw std::invalid_argument("chase rank: channel is not N entries");
  if (e < 0 || e > length || t < 0 || t > e) throw std::invalid_argument("chase rank: T or E out of range");
  const int first = puncture ? length - e : 0;
  std::vector<int> positions(e);
  for (int i = 0; i < e; ++i) positions[i] = first + i;
  auto key_less = [&](int a, int b) {
    const int magnitude_a = std::abs(int(channel[a]));
    const int magnitude_b = std::abs(int(channel[b]));
    return magnitude_a != magnitude_b ? magnitude_a < magnitude_b : a < b;
  };
  std::partial_sort(positions.begin(), positions.begin() + t, positions.end(), key_less);
  positions.resize(t);
  return positions;
}

std::vector<int8_t> chase_apply(const std::vector<int8_t>& channel, const std::vector<int>& ranked, int j) {
  std::vector<int8_t> pattern = channel;
  for (size_t b = 0; b < ranked.size(); ++b) {
    const int hard_bit = channel.at(ranked[b]) < 0 ? 1 : 0;
    const int flip = (j >> b) & 1;
    pattern[ranked[b]] = static_cast<int8_t>((hard_bit ^ flip) ? -CHASE_MAGNITUDE : CHASE_MAGNITUDE);
  }
  return pattern;
}

// decoding at L = 1

namespace {

uint8_t hard(int alpha) { return alpha < 0 ? 1 : 0; }

void rep_rule(const std::vector<int>& alpha, std::vector<uint8_t>& beta) {
  long sum = 0;
  for (int a : alpha) sum += a;
  beta.assign(alpha.size(), sum < 0 ? 1 : 0);
}

void spc_rule(const std::vector<int>& alpha, std::vector<uint8_t>& beta) {
  beta.resize(alpha.size());
  uint8_t parity = 0;
  size_t weakest = 0;
  for (size_t i = 0; i < alpha.size(); ++i) {
    beta[i] = hard(alpha[i]);
    parity ^= beta[i];
    if (std::abs(alpha[i]) < std::abs(alpha[weakest])) weakest = i;
  }
  if (parity) beta[weakest] ^= 1;
}

struct Sequencer {
  const std::vector<uint8_t>& records;
  size_t next = 0;

  explicit Sequencer(const std::vector<uint8_t>& r) : records(r) {}

  uint8_t pop() {
    if (next >= records.size()) throw std::runtime_error("record stream ends early");
    return records[next++];
  }

  void split(const std::vector<int>& alpha, std::vector<int>& left) const {
    const size_t half = alpha.size() / 2;
    left.resize(half);
    for (size_t i = 0; i < half; ++i) left[i] = f_min_sum(alpha[i], alpha[i + half]);
  }

  void right(const std::vector<int>& alpha, const std::vector<uint8_t>& beta_left, std::vector<int>& out) const {
    const size_t half = alpha.size() / 2;
    out.resize(half);
    for (size_t i = 0; i < half; ++i) out[i] = g_sum(alpha[i], alpha[i + half], beta_left[i]);
  }

  static void join(const std::vector<uint8_t>& beta_left, const std::vector<uint8_t>& beta_right,
                   std::vector<uint8_t>& beta) {
    const size_t half = beta_left.size();
    beta.resize(2 * half);
    for (size_t i = 0; i < half; ++i) {
      beta[i] = beta_left[i] ^ beta_right[i];
      beta[i + half] = beta_right[i];
    }
  }

  void node(const std::vector<int>& alpha, std::vector<uint8_t>& beta) {
    const size_t length = alpha.size();
    const uint8_t kind = pop();
    switch (kind) {
      case REC_INTERNAL: {
        if (length < 4) throw std::runtime_error("internal record on a node shorter than 4");
        std::vector<int> child;
        std::vector<uint8_t> beta_left, beta_right;
        split(alpha, child);
        node(child, beta_left);
        right(alpha, beta_left, child);
        node(child, beta_right);
        join(beta_left, beta_right, beta);
        break;
      }
      case REC_RATE0:
        beta.assign(length, 0);
        break;
      case REC_RATE1:
        beta.resize(length);
        for (size_t i = 0; i < length; ++i) beta[i] = hard(alpha[i]);
        break;
      case REC_REP:
        if (length < 2) throw std::runtime_error("REP record on a node shorter than 2");
        rep_rule(alpha, beta);
        break;
      case REC_SPC:
        if (length < 4) throw std::runtime_error("SPC record on a node shorter than 4");
        spc_rule(alpha, beta);
        break;
      case REC_REPSPC: {
        if (length != 8) throw std::runtime_error("REP-SPC record on a node other than 8");
        std::vector<int> child;
        std::vector<uint8_t> beta_left, beta_right;
        split(alpha, child);
        rep_rule(child, beta_left);
        right(alpha, beta_left, child);
        spc_rule(child, beta_right);
        join(beta_left, beta_right, beta);
        break;
      }
      case REC_LEAF_IF:
        if (length != 2) throw std::runtime_error("leaf IF record on a node other than 2");
        beta = {hard(f_min_sum(alpha[0], alpha[1])), 0};
        break;
      default:
        throw std::runtime_error("unknown record code");
    }
  }

  uint64_t charge(size_t length, int lanes) {
    const uint8_t kind = pop();
    const uint64_t wide = (length + 2 * lanes - 1) / (2 * lanes);
    switch (kind) {
      case REC_INTERNAL: {
        if (length < 4) throw std::runtime_error("internal record on a node shorter than 4");
        const uint64_t step = (length / 2 + lanes - 1) / lanes;
        uint64_t cycles = 2 * step;
        cycles += charge(length / 2, lanes);
        cycles += charge(length / 2, lanes);
        return cycles;
      }
      case REC_RATE0:
        return 1;
      case REC_RATE1:
        return length <= 128 ? wide : std::max<uint64_t>(wide, 3);
      case REC_REP:
      case REC_SPC:
        return wide + 4;
      case REC_REPSPC:
        return 2;
      case REC_LEAF_IF:
        return 1;
      default:
        throw std::runtime_error("unknown record code");
    }
  }
};

}  // namespace

std::vector<uint8_t> decode_l1(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n) {
  const size_t length = size_t(1) << n;
  if (channel.size() != length) throw std::invalid_argument("channel length");
  std::vector<int> alpha(channel.begin(), channel.end());
  std::vector<uint8_t> beta;
  Sequencer sequencer(records);
  sequencer.node(alpha, beta);
  if (sequencer.next != records.size()) throw std::runtime_error("record stream longer than the tree");
  return beta;
}

uint64_t bound_l1(const std::vector<uint8_t>& records, int n, int lanes) {
  Sequencer sequencer(records);
  const uint64_t cycles = sequencer.charge(size_t(1) << n, lanes);
  if (sequencer.next != records.size()) throw std::runtime_error("record stream longer than the tree");
  return cycles;
}

// packed decoding at L = 1

namespace {

uint64_t ceil_div(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

// steps and node words carry the F frames, while each node's fixed latency is charged once a step
uint64_t charge_packed(const std::vector<uint8_t>& records, size_t& next, uint64_t length, uint64_t lanes,
                       uint64_t frames) {
  if (next >= records.size()) throw std::runtime_error("record stream ends early");
  const uint8_t kind = records[next++];
  const uint64_t words = ceil_div(frames * length, 2 * lanes);
  switch (kind) {
    case REC_INTERNAL: {
      if (length < 4) throw std::runtime_error("internal record on a node shorter than 4");
      const uint64_t step = ceil_div(frames * (length / 2), lanes);
      uint64_t cycles = 2 * step;
      cycles += charge_packed(records, next, length / 2, lanes, frames);
      cycles += charge_packed(records, next, length / 2, lanes, frames);
      return cycles;
    }
    case REC_RATE0:
      return 1;
    case REC_RATE1:
      return length <= 128 ? words : std::max<uint64_t>(words, 3);
    case REC_REP:
    case REC_SPC:
      return words + 4;
    case REC_REPSPC:
      return ceil_div(frames * 8, 2 * lanes) + 1;
    case REC_LEAF_IF:
      return ceil_div(frames * 2, 2 * lanes);
    default:
      throw std::runtime_error("unknown record code");
  }
}

}  // namespace

uint64_t bound_packed(const std::vector<uint8_t>& records, int n, int lanes, int frames) {
  if (frames < 1 || frames > FRAMES_MAX) throw std::invalid_argument("frame count");
  size_t next = 0;
  const uint64_t cycles = charge_packed(records, next, uint64_t(1) << n, uint64_t(lanes), uint64_t(frames));
  if (next != records.size()) throw std::runtime_error("record stream longer than the tree");
  return cycles;
}

// list steps

uint32_t metric_add(uint32_t metric, uint64_t penalty) {
  const uint64_t sum = uint64_t(metric) + penalty;
  return sum > METRIC_MAX ? METRIC_MAX : uint32_t(sum);
}

bool list_size_ok(int list_size) {
  return list_size >= 2 && list_size <= LIST_MAX && (list_size & (list_size - 1)) == 0;
}

int cand_cycles(int list_size) {
  if (!list_size_ok(list_size)) throw std::invalid_argument("list size");
  return list_size <= 8 ? CAND_CYCLES : 6;
}

int copy_cycles(int list_size) {
  if (!list_size_ok(list_size)) throw std::invalid_argument("list size");
  return list_size <= 8 ? 0 : 4;
}

// busy cycles of the list manager after the list command, without an abort
int list_phase_cycles(int kind, int length, int list_size) {
  const int steps = list_steps(kind, length, list_size);
  if (steps == 0) return 0;
  return RES_LAT + steps * cand_cycles(list_size) + copy_cycles(list_size);
}

int list_steps(int kind, int length, int list_size) {
  switch (kind) {
    case REC_REP:
    case REC_LEAF_IF:
      return 1;
    case REC_RATE1:
      return std::min(list_size - 1, length);
    case REC_SPC:
      return std::min(list_size, length) - 1;
    default:
      return 0;
  }
}

uint32_t spc_step_penalty(int magnitude, int weakest, bool weakest_flipped) {
  if (magnitude < weakest) throw std::logic_error("SPC position weaker than the weakest");
  return uint32_t(weakest_flipped ? magnitude - weakest : magnitude + weakest);
}

std::vector<int> weakest_positions(const std::vector<int>& alpha, size_t count) {
  std::vector<int> order(alpha.size());
  std::iota(order.begin(), order.end(), 0);
  count = std::min(count, order.size());
  std::partial_sort(order.begin(), order.begin() + count, order.end(), [&](int a, int b) {
    const int ma = std::abs(alpha[a]);
    const int mb = std::abs(alpha[b]);
    return ma != mb ? ma < mb : a < b;
  });
  order.resize(count);
  return order;
}

// every candidate is placed at its rank, the count of candidates with a lower key
std::vector<int> list_survivors(const std::vector<uint32_t>& metric0, const std::vector<uint32_t>& metric1,
                                int list_size) {
  const size_t active = metric0.size();
  if (metric1.size() != active || active == 0) throw std::invalid_argument("candidate metrics");
  std::vector<uint32_t> metric(2 * active);
  for (size_t p = 0; p < active; ++p) {
    metric[2 * p] = metric0[p];
    metric[2 * p + 1] = metric1[p];
  }
  const size_t kept = std::min<size_t>(list_size, 2 * active);
  std::vector<int> survivors(kept, -1);
  for (size_t c = 0; c < metric.size(); ++c) {
    size_t rank = 0;
    for (size_t other = 0; other < metric.size(); ++other) {
      if (metric[other] < metric[c] || (metric[other] == metric[c] && other < c)) ++rank;
    }
    if (rank < kept) survivors[rank] = int(c);
  }
  return survivors;
}

std::vector<int> rank_paths(const std::vector<uint32_t>& metrics) {
  std::vector<int> order(metrics.size(), -1);
  for (size_t p = 0; p < metrics.size(); ++p) {
    size_t rank = 0;
    for (size_t other = 0; other < metrics.size(); ++other) {
      if (metrics[other] < metrics[p] || (metrics[other] == metrics[p] && other < p)) ++rank;
    }
    order[rank] = int(p);
  }
  return order;
}

// decoding at L > 1

namespace {

using Bits = std::vector<uint8_t>;
using Values = std::vector<int>;
using BitsRef = std::shared_ptr<const Bits>;
using ValuesRef = std::shared_ptr<const Values>;

// own history of a path, stages shared until written
struct ListPath {
  uint32_t metric = 0;
  std::vector<ValuesRef> alpha;
  std::vector<BitsRef> left;
  std::vector<BitsRef> sum;
  Bits leaf;
  Bits hard;
  std::vector<int> weakest;
};

// lazy copy as the list manager does it, where a read must find the slot at the version its pointer took
class PointerShadow {
 public:
  enum Table { ALPHA = 0, LEFT = 1, RIGHT = 2, TABLES = 3 };

  struct Record {
    uint8_t value = 0;
    std::vector<uint8_t> flips;
  };

  PointerShadow(int stages, int list_size)
      : stages_(stages),
        data_(TABLES * list_size * stages),
        version_(TABLES * list_size * stages, 0),
        rows_(list_size),
        records_(list_size) {
    for (int p = 0; p < list_size; ++p) rows_[p].assign(TABLES * stages, Pointer{p, 0});
  }

  void write(Table table, int slot, int stage, Values data) {
    const size_t at = index(table, slot, stage);
    data_[at] = std::move(data);
    rows_[slot][table * stages_ + stage] = Pointer{slot, ++version_[at]};
  }

  const Values& read(Table table, int path, int stage) const {
    const Pointer& pointer = rows_[path][table * stages_ + stage];
    const size_t at = index(table, pointer.slot, stage);
    if (version_[at] != pointer.version) {
      throw std::logic_error("path " + std::to_string(path) + " reads table " + std::to_string(table) + " stage " +
                             std::to_string(stage) + " of slot " + std::to_string(pointer.slot) +
                             " after it was overwritten");
    }
    return data_[at];
  }

  Record& record(int path) { return records_[path]; }

  void clear_records(int steps) {
    for (Record& record : records_) record = Record{0, std::vector<uint8_t>(steps, 0)};
  }

  void copy_rows(const std::vector<int>& origins) {
    std::vector<std::vector<Pointer>> rows(rows_);
    std::vector<Record> records(records_);
    for (size_t i = 0; i < origins.size(); ++i) {
      rows[i] = rows_[origins[i]];
      records[i] = records_[origins[i]];
    }
    rows_.swap(rows);
    records_.swap(records);
  }

 private:
  struct Pointer {
    int slot;
    uint64_t version;
  };

  size_t index(Table table, int slot, int stage) const { return (size_t(table) * rows_.size() + slot) * stages_ + stage; }

  int stages_;
  std::vector<Values> data_;
  std::vector<uint64_t> version_;
  std::vector<std::vector<Pointer>> rows_;
  std::vector<Record> records_;
};

struct Shape {
  uint8_t kind;
  int stage;
  std::shared_ptr<const Shape> right;
};

using ShapeRef = std::shared_ptr<const Shape>;

Bits join_halves(const Bits& left, const Bits& right) {
  Bits beta(2 * left.size());
  for (size_t i = 0; i < left.size(); ++i) {
    beta[i] = left[i] ^ right[i];
    beta[i + left.size()] = right[i];
  }
  return beta;
}

class ListDecoder {
 public:
  ListDecoder(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n, int list_size)
      : channel_(channel.begin(), channel.end()),
        records_(records),
        n_(n),
        list_size_(list_size),
        shadow_(std::max(n, 1), list_size) {
    ListPath first;
    first.alpha.resize(n);
    first.left.resize(n);
    first.sum.resize(n + 1);
    paths_.push_back(first);
  }

  ListResult run() {
    const ShapeRef root = node(n_, -1);
    if (next_ != records_.size()) throw std::runtime_error("record stream longer than the tree");
    std::vector<uint32_t> metrics;
    for (const ListPath& path : paths_) metrics.push_back(path.metric);
    ListResult result;
    result.paths = int(paths_.size());
    for (int p : rank_paths(metrics)) {
      const Bits codeword = compose(p, *root);
      if (codeword != *paths_[p].sum[n_]) throw std::logic_error("codeword read through the pointers differs");
      result.codewords.push_back(codeword);
      result.metrics.push_back(paths_[p].metric);
    }
    return result;
  }

 private:
  uint8_t pop() {
    if (next_ >= records_.size()) throw std::runtime_error("record stream ends early");
    return records_[next_++];
  }

  int active() const { return int(paths_.size()); }

  const Values& alpha(int p, int stage) {
    if (stage == n_) return channel_;
    const Values& own = *paths_[p].alpha[stage];
    if (shadow_.read(PointerShadow::ALPHA, p, stage) != own) {
      throw std::logic_error("alpha read through the pointers differs at stage " + std::to_string(stage));
    }
    return own;
  }

  void set_alpha(int p, int stage, Values values) {
    shadow_.write(PointerShadow::ALPHA, p, stage, values);
    paths_[p].alpha[stage] = std::make_shared<const Values>(std::move(values));
  }

  // partial sum of a finished node as the spine reads it
  Bits compose(int p, const Shape& shape) {
    const size_t length = size_t(1) << shape.stage;
    const PointerShadow::Record& record = shadow_.record(p);
    switch (shape.kind) {
      case REC_INTERNAL:
      case REC_REPSPC: {
        const Values& stored = shadow_.read(PointerShadow::LEFT, p, shape.stage - 1);
        const Bits right = compose(p, *shape.right);
        if (stored.size() != right.size()) throw std::logic_error("left beta slot holds another node");
        return join_halves(Bits(stored.begin(), stored.end()), right);
      }
      case REC_RATE0:
        return Bits(length, 0);
      case REC_REP:
        return Bits(length, record.value);
      case REC_LEAF_IF:
        return Bits{record.value, 0};
      case REC_RATE1:
      case REC_SPC: {
        const Values& stored = shadow_.read(PointerShadow::RIGHT, p, shape.stage - 1);
        if (stored.size() < length + record.flips.size()) throw std::logic_error("right beta slot holds another node");
        Bits beta(stored.begin(), stored.begin() + length);
        for (size_t t = 0; t < record.flips.size(); ++t) {
          if (record.flips[t]) beta.at(stored.at(length + t)) ^= 1;
        }
        return beta;
      }
      default:
        throw std::runtime_error("unknown record code");
    }
  }

  void survive(const std::vector<uint32_t>& metric0, const std::vector<uint32_t>& metric1) {
    const std::vector<int> survivors = list_survivors(metric0, metric1, list_size_);

    std::vector<std::pair<uint32_t, int>> keys;
    for (size_t p = 0; p < metric0.size(); ++p) {
      keys.emplace_back(metric0[p], int(2 * p));
      keys.emplace_back(metric1[p], int(2 * p + 1));
    }
    std::sort(keys.begin(), keys.end());
    keys.resize(std::min<size_t>(list_size_, keys.size()));
    bool lowest = keys.size() == survivors.size();
    for (size_t i = 0; lowest && i < keys.size(); ++i) lowest = keys[i].second == survivors[i];
    if (!lowest) throw std::logic_error("survivors are not the lowest keys");

    std::vector<int> origins;
    std::vector<ListPath> next;
    for (int c : survivors) {
      const int p = c >> 1;
      origins.push_back(p);
      next.push_back(paths_[p]);
      next.back().metric = (c & 1) ? metric1[p] : metric0[p];
    }
    shadow_.copy_rows(origins);
    taken_.clear();
    for (int c : survivors) taken_.push_back(c & 1);
    paths_.swap(next);
  }

  ShapeRef node(int stage, int forced) {
    const size_t length = size_t(1) << stage;
    const uint8_t kind = forced >= 0 ? uint8_t(forced) : pop();
    switch (kind) {
      case REC_INTERNAL:
        if (length < 4) throw std::runtime_error("internal record on a node shorter than 4");
        return internal(stage, -1, -1, kind);
      case REC_REPSPC:
        if (length != 8) throw std::runtime_error("REP-SPC record on a node other than 8");
        return internal(stage, REC_REP, REC_SPC, kind);
      case REC_RATE0:
        rate0(stage);
        break;
      case REC_REP:
        if (length < 2) throw std::runtime_error("REP record on a node shorter than 2");
        rep(stage);
        break;
      case REC_RATE1:
      case REC_SPC:
        if (kind == REC_SPC && length < 4) throw std::runtime_error("SPC record on a node shorter than 4");
        flips(stage, kind);
        break;
      case REC_LEAF_IF:
        if (length != 2) throw std::runtime_error("leaf IF record on a node other than 2");
        leaf_if();
        break;
      default:
        throw std::runtime_error("unknown record code");
    }
    return std::make_shared<const Shape>(Shape{kind, stage, nullptr});
  }

  ShapeRef internal(int stage, int left_kind, int right_kind, uint8_t kind) {
    const size_t half = size_t(1) << (stage - 1);

    // f step
    for (int p = 0; p < active(); ++p) {
      const Values& a = alpha(p, stage);
      Values child(half);
      for (size_t i = 0; i < half; ++i) child[i] = f_min_sum(a[i], a[i + half]);
      set_alpha(p, stage - 1, std::move(child));
    }
    const ShapeRef left = node(stage - 1, left_kind);

    // g step
    for (int p = 0; p < active(); ++p) {
      const Bits spine = compose(p, *left);
      const BitsRef own = paths_[p].sum[stage - 1];
      if (spine != *own) throw std::logic_error("left partial sum read through the pointers differs");
      shadow_.write(PointerShadow::LEFT, p, stage - 1, Values(own->begin(), own->end()));
      paths_[p].left[stage - 1] = own;
      const Values& a = alpha(p, stage);
      Values child(half);
      for (size_t i = 0; i < half; ++i) child[i] = g_sum(a[i], a[i + half], (*own)[i]);
      set_alpha(p, stage - 1, std::move(child));
    }
    const ShapeRef right = node(stage - 1, right_kind);

    for (ListPath& path : paths_) {
      path.sum[stage] = std::make_shared<const Bits>(join_halves(*path.left[stage - 1], *path.sum[stage - 1]));
    }
    return std::make_shared<const Shape>(Shape{kind, stage, right});
  }

  void finish(int stage, const std::vector<Bits>& betas) {
    for (int p = 0; p < active(); ++p) paths_[p].sum[stage] = std::make_shared<const Bits>(betas[p]);
  }

  static uint64_t penalty(const Values& a, const Bits& beta) {
    uint64_t sum = 0;
    for (size_t i = 0; i < a.size(); ++i) {
      if (beta[i] != hard(a[i])) sum += std::abs(a[i]);
    }
    return sum;
  }

  void rate0(int stage) {
    const size_t length = size_t(1) << stage;
    const Bits zero(length, 0);
    for (int p = 0; p < active(); ++p) paths_[p].metric = metric_add(paths_[p].metric, penalty(alpha(p, stage), zero));
    finish(stage, std::vector<Bits>(active(), zero));
  }

  void rep(int stage) {
    const size_t length = size_t(1) << stage;
    std::vector<uint32_t> metric0, metric1;
    for (int p = 0; p < active(); ++p) {
      const Values& a = alpha(p, stage);
      metric0.push_back(metric_add(paths_[p].metric, penalty(a, Bits(length, 0))));
      metric1.push_back(metric_add(paths_[p].metric, penalty(a, Bits(length, 1))));
    }
    phase(1);
    survive(metric0, metric1);
    std::vector<Bits> betas;
    for (int i = 0; i < active(); ++i) {
      shadow_.record(i).value = uint8_t(taken_[i]);
      betas.push_back(Bits(length, uint8_t(taken_[i])));
    }
    finish(stage, betas);
  }

  void leaf_if() {
    std::vector<uint32_t> metric0, metric1;
    for (int p = 0; p < active(); ++p) {
      const Values& a = alpha(p, 1);
      shadow_.write(PointerShadow::LEFT, p, 0, Values{hard(f_min_sum(a[0], a[1]))});
      metric0.push_back(metric_add(paths_[p].metric, penalty(a, Bits{0, 0})));
      metric1.push_back(metric_add(paths_[p].metric, penalty(a, Bits{1, 0})));
    }
    phase(1);
    survive(metric0, metric1);
    std::vector<Bits> betas;
    for (int i = 0; i < active(); ++i) {
      shadow_.record(i).value = uint8_t(taken_[i]);
      betas.push_back(Bits{uint8_t(taken_[i]), 0});
    }
    finish(1, betas);
  }

  // rate-1 and SPC
  void flips(int stage, uint8_t kind) {
    const size_t length = size_t(1) << stage;
    const int steps = list_steps(kind, int(length), list_size_);
    const size_t positions = kind == REC_SPC ? size_t(steps + 1) : size_t(steps);
    for (int p = 0; p < active(); ++p) {
      const Values& a = alpha(p, stage);
      ListPath& path = paths_[p];
      path.hard.resize(length);
      for (size_t i = 0; i < length; ++i) path.hard[i] = hard(a[i]);
      path.leaf = path.hard;
      path.weakest = weakest_positions(a, positions);
      Values stored(path.hard.begin(), path.hard.end());
      stored.insert(stored.end(), path.weakest.begin(), path.weakest.end());
      shadow_.write(PointerShadow::LEFT, p, stage - 1, stored);
      shadow_.write(PointerShadow::RIGHT, p, stage - 1, std::move(stored));
    }
    phase(std::max<size_t>(positions, 1));

    const int first = kind == REC_SPC ? 1 : 0;
    if (kind == REC_SPC) {
      for (int p = 0; p < active(); ++p) {
        ListPath& path = paths_[p];
        uint8_t parity = 0;
        for (uint8_t bit : path.hard) parity ^= bit;
        if (parity) {
          const int q0 = path.weakest[0];
          path.leaf[q0] ^= 1;
          const ValuesRef held = magnitudes(p, stage);
          path.metric = metric_add(path.metric, std::abs((*held)[q0]));
        }
        shadow_.record(p).flips[0] = parity;
      }
    }

    for (int t = first; t < first + steps; ++t) {
      std::vector<uint32_t> metric0, metric1;
      for (int p = 0; p < active(); ++p) {
        const ListPath& path = paths_[p];
        const ValuesRef held = magnitudes(p, stage);
        const Values& a = *held;
        const int q = path.weakest[t];
        uint32_t added = std::abs(a[q]);
        if (kind == REC_SPC) {
          const int q0 = path.weakest[0];
          added = spc_step_penalty(std::abs(a[q]), std::abs(a[q0]), path.leaf[q0] != path.hard[q0]);
        }
        metric0.push_back(path.metric);
        metric1.push_back(metric_add(path.metric, added));
      }
      survive(metric0, metric1);
      for (int i = 0; i < active(); ++i) {
        if (!taken_[i]) continue;
        ListPath& path = paths_[i];
        path.leaf[path.weakest[t]] ^= 1;
        shadow_.record(i).flips[t] = 1;
        if (kind == REC_SPC) {
          path.leaf[path.weakest[0]] ^= 1;
          shadow_.record(i).flips[0] ^= 1;
        }
      }
    }

    std::vector<Bits> betas;
    for (const ListPath& path : paths_) betas.push_back(path.leaf);
    finish(stage, betas);
  }

  // the alpha a path's leaf positions were ranked on, which a survivor inherits with its row
  ValuesRef magnitudes(int p, int stage) {
    if (stage == n_) return std::make_shared<const Values>(channel_);
    return paths_[p].alpha[stage];
  }

  void phase(size_t steps) { shadow_.clear_records(int(steps)); }

  Values channel_;
  const std::vector<uint8_t>& records_;
  size_t next_ = 0;
  int n_;
  int list_size_;
  PointerShadow shadow_;
  std::vector<ListPath> paths_;
  // b of every survivor of the last step, in rank order
  std::vector<int> taken_;
};

}  // namespace

ListResult decode_list(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n, int list_size) {
  if (!list_size_ok(list_size)) throw std::invalid_argument("list size");
  if (channel.size() != (size_t(1) << n)) throw std::invalid_argument("channel length");
  return ListDecoder(channel, records, n, list_size).run();
}

namespace {

struct ListCharges {
  const std::vector<uint8_t>& records;
  int lanes;
  int list_size;
  size_t next = 0;
  uint64_t active = 1;

  uint8_t pop() {
    if (next >= records.size()) throw std::runtime_error("record stream ends early");
    return records[next++];
  }

  void fork(int steps) {
    for (int t = 0; t < steps; ++t) active = std::min<uint64_t>(list_size, 2 * active);
  }

  uint64_t node(size_t length, int forced) {
    const uint8_t kind = forced >= 0 ? uint8_t(forced) : pop();
    const uint64_t wide = (length + 2 * lanes - 1) / (2 * lanes);
    const int steps = list_steps(kind, int(length), list_size);
    switch (kind) {
      case REC_INTERNAL:
      case REC_REPSPC: {
        if (kind == REC_INTERNAL && length < 4) throw std::runtime_error("internal record on a node shorter than 4");
        if (kind == REC_REPSPC && length != 8) throw std::runtime_error("REP-SPC record on a node other than 8");
        const uint64_t step = (length / 2 + lanes - 1) / lanes;
        const int left = kind == REC_REPSPC ? REC_REP : -1;
        const int right = kind == REC_REPSPC ? REC_SPC : -1;
        uint64_t cycles = active * step;
        cycles += node(length / 2, left);
        cycles += active * step;
        cycles += node(length / 2, right);
        return cycles;
      }
      case REC_RATE0:
        return active * wide;
      case REC_REP:
      case REC_RATE1:
      case REC_SPC: {
        const uint64_t cycles = active * wide + uint64_t(list_phase_cycles(kind, int(length), list_size));
        fork(steps);
        return cycles;
      }
      case REC_LEAF_IF: {
        const uint64_t cycles = active + uint64_t(list_phase_cycles(kind, int(length), list_size));
        fork(steps);
        return cycles;
      }
      default:
        throw std::runtime_error("unknown record code");
    }
  }
};

}  // namespace

uint64_t bound_list(const std::vector<uint8_t>& records, int n, int lanes, int list_size) {
  if (!list_size_ok(list_size)) throw std::invalid_argument("list size");
  ListCharges charges{records, lanes, list_size};
  const uint64_t cycles = charges.node(size_t(1) << n, -1);
  if (charges.next != records.size()) throw std::runtime_error("record stream longer than the tree");
  return cycles;
}

// crc and encoder

uint32_t crc(const std::vector<uint8_t>& bits, int len, uint32_t poly, uint32_t init) {
  if (len <= 0) return 0;
  const uint32_t mask = len >= 32 ? 0xFFFFFFFFu : ((1u << len) - 1);
  uint32_t reg = init & mask;
  for (uint8_t bit : bits) {
    const uint32_t feedback = (bit & 1) ^ ((reg >> (len - 1)) & 1);
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly & mask;
  }
  return reg;
}

std::vector<uint8_t> attach_crc(const std::vector<uint8_t>& payload, int crc_len, uint32_t poly, uint32_t init) {
  std::vector<uint8_t> info(payload);
  const uint32_t reg = crc(payload, crc_len, poly, init);
  for (int j = crc_len - 1; j >= 0; --j) info.push_back((reg >> j) & 1);
  return info;
}

std::vector<uint8_t> encode_codeword(const std::vector<uint8_t>& info, const std::vector<uint8_t>& frozen) {
  const std::vector<int> positions = info_positions(frozen);
  if (positions.size() != info.size()) throw std::invalid_argument("information length differs from the mask");
  std::vector<uint8_t> u(frozen.size(), 0);
  for (size_t j = 0; j < positions.size(); ++j) u[positions[j]] = info[j] & 1;
  std::vector<uint8_t> first = polar_transform(u);
  for (size_t i = 0; i < frozen.size(); ++i) {
    if (frozen[i]) first[i] = 0;
  }
  return polar_transform(first);
}

std::vector<uint8_t> rate_match(const std::vector<uint8_t>& codeword, int e, bool puncture) {
  const size_t first = puncture ? codeword.size() - e : 0;
  return std::vector<uint8_t>(codeword.begin() + first, codeword.begin() + first + e);
}

std::vector<uint8_t> encode(const std::vector<uint8_t>& payload, const std::vector<uint8_t>& frozen, int crc_len,
                            uint32_t poly, uint32_t init, int e, bool puncture) {
  return rate_match(encode_codeword(attach_crc(payload, crc_len, poly, init), frozen), e, puncture);
}

// construction

std::vector<double> bhattacharyya_log(int n, double design_snr_db, double rate) {
  std::vector<double> z(1, -rate * std::pow(10.0, design_snr_db / 10.0));
  for (int level = 0; level < n; ++level) {
    std::vector<double> next(2 * z.size());
    for (size_t i = 0; i < z.size(); ++i) {
      next[2 * i] = z[i] + std::log1p(-std::expm1(z[i]));
      next[2 * i + 1] = 2.0 * z[i];
    }
    z.swap(next);
  }
  return z;
}

std::vector<uint8_t> frozen_bhattacharyya(int n, int k, double design_snr_db) {
  const int length = 1 << n;
  const std::vector<double> z = bhattacharyya_log(n, design_snr_db, double(k) / length);
  std::vector<int> order(length);
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return z[a] > z[b]; });
  std::vector<uint8_t> frozen(length, 0);
  for (int i = 0; i < length - k; ++i) frozen[order[i]] = 1;
  return frozen;
}

// bit streams

std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> bytes((bits.size() + 7) / 8, 0);
  for (size_t j = 0; j < bits.size(); ++j) bytes[j / 8] |= uint8_t((bits[j] & 1) << (j % 8));
  return bytes;
}

std::vector<uint8_t> unpack_bits(const std::vector<uint8_t>& bytes, size_t count) {
  if (bytes.size() * 8 < count) throw std::invalid_argument("bit stream shorter than its length");
  std::vector<uint8_t> bits(count);
  for (size_t j = 0; j < count; ++j) bits[j] = (bytes[j / 8] >> (j % 8)) & 1;
  return bits;
}

// generators

Rng::Rng(uint64_t seed) : state_(seed) {}

uint64_t Rng::next() {
  uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint32_t Rng::below(uint32_t bound) { return bound ? uint32_t((next() >> 32) * bound >> 32) : 0; }

double Rng::uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

double Rng::gaussian() {
  if (have_spare_) {
    have_spare_ = false;
    return spare_;
  }
  double u, v, s;
  do {
    u = 2.0 * uniform() - 1.0;
    v = 2.0 * uniform() - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  const double scale = std::sqrt(-2.0 * std::log(s) / s);
  spare_ = v * scale;
  have_spare_ = true;
  return u * scale;
}

std::vector<double> bpsk_awgn(const std::vector<uint8_t>& bits, double ebn0_db, double rate, Rng& rng) {
  const double sigma = std::sqrt(1.0 / (2.0 * rate * std::pow(10.0, ebn0_db / 10.0)));
  std::vector<double> received(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) received[i] = (bits[i] ? -1.0 : 1.0) + sigma * rng.gaussian();
  return received;
}

std::vector<int8_t> quantize(const std::vector<double>& received, double scale) {
  std::vector<int8_t> bytes(received.size());
  for (size_t i = 0; i < received.size(); ++i) {
    const double value = std::nearbyint(received[i] * scale);
    bytes[i] = static_cast<int8_t>(std::min(127.0, std::max(-128.0, value)));
  }
  return bytes;
}

std::vector<int8_t> noiseless_llrs(const std::vector<uint8_t>& bits, int magnitude) {
  std::vector<int8_t> llrs(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) llrs[i] = static_cast<int8_t>(bits[i] ? -magnitude : magnitude);
  return llrs;
}

// descriptors and records

namespace {

void put(std::vector<uint8_t>& bytes, size_t offset, uint64_t value, size_t width) {
  for (size_t i = 0; i < width; ++i) bytes[offset + i] = uint8_t(value >> (8 * i));
}

uint64_t get(const std::vector<uint8_t>& bytes, size_t offset, size_t width) {
  uint64_t value = 0;
  for (size_t i = 0; i < width; ++i) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

}  // namespace

int chase_t(const Descriptor& desc) { return (desc.flags >> CHASE_T_SHIFT) & CHASE_T_MASK; }

int chase_p(const Descriptor& desc) { return ((desc.flags >> CHASE_P_SHIFT) & CHASE_P_MASK) + 1; }

uint16_t chase_flags(int t, int p) {
  return uint16_t(((t & CHASE_T_MASK) << CHASE_T_SHIFT) | (((p - 1) & CHASE_P_MASK) << CHASE_P_SHIFT));
}

std::vector<uint8_t> pack_descriptor(const Descriptor& desc) {
  std::vector<uint8_t> bytes(64, 0);
  put(bytes, 0x00, desc.tag, 4);
  put(bytes, 0x04, desc.n_log2, 1);
  put(bytes, 0x05, desc.list_size, 1);
  put(bytes, 0x06, desc.flags, 2);
  put(bytes, 0x08, desc.k, 2);
  put(bytes, 0x0A, desc.e, 2);
  put(bytes, 0x0C, desc.crc_len, 1);
  put(bytes, 0x0D, desc.frames, 1);
  put(bytes, 0x0E, desc.profile_id, 2);
  put(bytes, 0x10, desc.crc_poly, 4);
  put(bytes, 0x14, desc.crc_init, 4);
  put(bytes, 0x18, desc.mask_addr, 8);
  put(bytes, 0x20, desc.in_addr, 8);
  put(bytes, 0x28, desc.out_addr, 8);
  put(bytes, 0x30, desc.comb_addr, 8);
  return bytes;
}

Descriptor unpack_descriptor(const std::vector<uint8_t>& bytes) {
  Descriptor desc;
  desc.tag = uint32_t(get(bytes, 0x00, 4));
  desc.n_log2 = uint8_t(get(bytes, 0x04, 1));
  desc.list_size = uint8_t(get(bytes, 0x05, 1));
  desc.flags = uint16_t(get(bytes, 0x06, 2));
  desc.k = uint16_t(get(bytes, 0x08, 2));
  desc.e = uint16_t(get(bytes, 0x0A, 2));
  desc.crc_len = uint8_t(get(bytes, 0x0C, 1));
  desc.frames = uint8_t(get(bytes, 0x0D, 1));
  desc.profile_id = uint16_t(get(bytes, 0x0E, 2));
  desc.crc_poly = uint32_t(get(bytes, 0x10, 4));
  desc.crc_init = uint32_t(get(bytes, 0x14, 4));
  desc.mask_addr = get(bytes, 0x18, 8);
  desc.in_addr = get(bytes, 0x20, 8);
  desc.out_addr = get(bytes, 0x28, 8);
  desc.comb_addr = get(bytes, 0x30, 8);
  return desc;
}

std::vector<uint8_t> pack_completion(const Completion& record) {
  std::vector<uint8_t> bytes(32, 0);
  put(bytes, 0x00, record.tag, 4);
  put(bytes, 0x04, record.status, 1);
  put(bytes, 0x05, record.type, 1);
  put(bytes, 0x06, record.flags, 1);
  put(bytes, 0x07, record.list_used, 1);
  put(bytes, 0x08, record.attempts, 1);
  put(bytes, 0x09, record.chase, 1);
  put(bytes, 0x0A, record.ring_index, 2);
  put(bytes, 0x0C, record.cycles, 4);
  put(bytes, 0x10, record.select_cycles, 4);
  put(bytes, 0x14, record.crc_pass, 4);
  return bytes;
}

Completion unpack_completion(const std::vector<uint8_t>& bytes) {
  Completion record;
  record.tag = uint32_t(get(bytes, 0x00, 4));
  record.status = uint8_t(get(bytes, 0x04, 1));
  record.type = uint8_t(get(bytes, 0x05, 1));
  record.flags = uint8_t(get(bytes, 0x06, 1));
  record.list_used = uint8_t(get(bytes, 0x07, 1));
  record.attempts = uint8_t(get(bytes, 0x08, 1));
  record.chase = uint8_t(get(bytes, 0x09, 1));
  record.ring_index = uint16_t(get(bytes, 0x0A, 2));
  record.cycles = uint32_t(get(bytes, 0x0C, 4));
  record.select_cycles = uint32_t(get(bytes, 0x10, 4));
  record.crc_pass = uint32_t(get(bytes, 0x14, 4));
  record.reserved_zero = true;
  for (size_t i = 0x18; i < 0x20; ++i) record.reserved_zero = record.reserved_zero && bytes[i] == 0;
  return record;
}

// job layer

bool pack_decode_accepted(const Build& build) { return build.pack_decode_en && build.list_en; }

bool pack_encode_accepted(const Build& build) { return build.pack_encode_en; }

int frame_count(const Descriptor& desc, bool pack_en) { return pack_en ? desc.frames + 1 : 1; }

uint8_t validate(const Descriptor& desc, bool decode, const Build& build, bool pack_en) {
  bool invalid = false;
  bool unsupported = false;
  const bool length_ok = desc.n_log2 >= 5 && desc.n_log2 <= build.n_max_log2;
  const uint32_t length = length_ok ? (1u << desc.n_log2) : 0;
  const bool adaptive = decode && (desc.flags & FLAG_ADAPTIVE);
  const int list_size = desc.list_size;
  const int frames = frame_count(desc, pack_en);

  if (!length_ok) invalid = true;
  if (desc.k == 0 || (length_ok && desc.k > length)) invalid = true;
  if (desc.e < desc.k || (length_ok && desc.e > length)) invalid = true;
  if (desc.crc_len > 24 || desc.crc_len >= desc.k) invalid = true;
  if (decode) {
    if (list_size != 1 && !list_size_ok(list_size)) invalid = true;
    if (list_size > 1 && length_ok && length > 4096) invalid = true;
    if (list_size > 1 && length_ok && uint64_t(list_size) * length > (uint64_t(1) << build.n_max_log2)) invalid = true;
    if (adaptive && (desc.crc_len == 0 || list_size == 1)) invalid = true;
    if (desc.flags & ~FLAGS_DEC_VALID) invalid = true;
    if (!build.list_en && (list_size > 1 || adaptive)) unsupported = true;
    const int t = chase_t(desc);
    if (t > 0) {
      if (t > CHASE_T_MAX || desc.crc_len == 0 || chase_p(desc) > (1 << t) || t > desc.e) invalid = true;
    }
    if (!build.combine_en && (desc.flags & FLAG_COMBINE)) unsupported = true;
  } else {
    if (desc.flags & ~FLAGS_ENC_VALID) invalid = true;
  }

  // packed jobs; the padded frame count P sizes the path slots that the frames take
  if (frames > FRAMES_MAX) invalid = true;
  if (decode && frames > 1) {
    if (list_size != 1 || adaptive || (desc.flags & FLAG_COMBINE) || chase_t(desc) > 0) invalid = true;
    uint64_t padded = 1;
    while (padded < uint64_t(frames)) padded <<= 1;
    if (length_ok && (length > PACK_N_MAX || padded * length > (uint64_t(1) << build.n_max_log2))) invalid = true;
    if (!pack_decode_accepted(build)) unsupported = true;
  }
  if (!decode && frames > 1 && !pack_encode_accepted(build)) unsupported = true;

  if (invalid) return ST_INVALID;
  if (unsupported) return ST_UNSUPPORTED;
  return ST_OK;
}

size_t mask_bytes(const Descriptor& desc) { return (size_t(1) << desc.n_log2) / 8; }

size_t decode_in_bytes(const Descriptor& desc, int frames) { return size_t(frames) * desc.e; }

size_t decode_out_bytes(const Descriptor& desc, int frames) {
  if (desc.flags & FLAG_OUT_CODEWORD) return size_t(frames) * ((size_t(1) << desc.n_log2) / 8);
  return size_t(frames) * ((size_t(desc.k - desc.crc_len) + 7) / 8);
}

size_t encode_in_bytes(const Descriptor& desc, int frames) {
  return size_t(frames) * ((size_t(desc.k - desc.crc_len) + 7) / 8);
}

size_t encode_out_bytes(const Descriptor& desc, int frames) { return size_t(frames) * ((size_t(desc.e) + 7) / 8); }

namespace {

// F independent decodes at L = 1: frame f's LLRs from byte f·E, its result at byte f·R
DecodeJob& packed_decode(DecodeJob& job, const Descriptor& desc, const std::vector<uint8_t>& frozen,
                         const std::vector<uint8_t>& input, int frames, const Build& build) {
  const int n = desc.n_log2;
  const std::vector<int> positions = info_positions(frozen);
  const int payload_len = desc.k - desc.crc_len;
  bool every_frame_passes = desc.crc_len > 0;
  for (int f = 0; f < frames; ++f) {
    const std::vector<int8_t> llrs(input.begin() + size_t(f) * desc.e, input.begin() + size_t(f + 1) * desc.e);
    const std::vector<uint8_t> codeword =
        decode_l1(front_end(llrs, n, desc.e, desc.flags & FLAG_PUNCTURE), job.records, n);
    std::vector<uint8_t> payload;
    for (int j = 0; j < payload_len; ++j) payload.push_back(codeword[positions[j]]);
    bool pass = desc.crc_len > 0;
    if (pass) {
      const uint32_t reg = crc(payload, desc.crc_len, desc.crc_poly, desc.crc_init);
      for (int j = 0; j < desc.crc_len; ++j)
        pass = pass && codeword[positions[payload_len + j]] == ((reg >> (desc.crc_len - 1 - j)) & 1);
    }
    if (pass) job.record.crc_pass |= 1u << f;
    every_frame_passes = every_frame_passes && pass;
    const std::vector<uint8_t> result = pack_bits((desc.flags & FLAG_OUT_CODEWORD) ? codeword : payload);
    job.output.insert(job.output.end(), result.begin(), result.end());
    job.codeword.insert(job.codeword.end(), codeword.begin(), codeword.end());
  }
  job.record.list_used = 1;
  job.record.attempts = 1;
  job.record.flags = every_frame_passes ? CPL_CRC_OK : 0;
  job.bound = bound_packed(job.records, n, build.lanes, frames);
  job.attempt_bounds.assign(1, job.bound);
  job.writes_output = true;
  return job;
}

}  // namespace

DecodeJob decode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& input, const std::vector<uint8_t>& comb, const Build& build,
                     bool pack_en) {
  DecodeJob job;
  job.record.tag = desc.tag;
  job.record.type = 0;
  job.record.ring_index = ring_index;
  job.record.status = validate(desc, true, build, pack_en);
  if (job.record.status != ST_OK) return job;
  const int frames = frame_count(desc, pack_en);

  const int n = desc.n_log2;
  const size_t length = size_t(1) << n;
  job.reads_mask = true;
  const std::vector<uint8_t> frozen = unpack_bits(mask, length);
  if (mask_weight(frozen) != desc.k) {
    job.record.status = ST_INVALID;
    return job;
  }

  job.records = compile_profile(frozen);

  job.reads_input = true;
  if (input.size() < decode_in_bytes(desc, frames)) throw std::invalid_argument("decode input shorter than F·E");
  if (frames > 1) return packed_decode(job, desc, frozen, input, frames, build);
  std::vector<int8_t> llrs(input.begin(), input.begin() + desc.e);
  std::vector<int8_t> channel = front_end(llrs, n, desc.e, desc.flags & FLAG_PUNCTURE);
  if (desc.flags & FLAG_COMBINE) {
    if (comb.size() < length) throw std::invalid_argument("combining buffer shorter than N");
    std::vector<int8_t> stored(comb.begin(), comb.begin() + length);
    channel = combine(channel, stored);
    job.writes_comb = true;
    job.comb_after = channel;
  }

  const std::vector<int> positions = info_positions(frozen);
  const int payload_len = desc.k - desc.crc_len;
  auto payload_of = [&](const std::vector<uint8_t>& codeword) {
    std::vector<uint8_t> payload;
    for (int j = 0; j < payload_len; ++j) payload.push_back(codeword[positions[j]]);
    return payload;
  };
  auto crc_passes = [&](const std::vector<uint8_t>& codeword) {
    if (desc.crc_len == 0) return false;
    const uint32_t reg = crc(payload_of(codeword), desc.crc_len, desc.crc_poly, desc.crc_init);
    bool pass = true;
    for (int j = 0; j < desc.crc_len; ++j) {
      pass = pass && codeword[positions[payload_len + j]] == ((reg >> (desc.crc_len - 1 - j)) & 1);
    }
    return pass;
  };

  struct Attempt {
    std::vector<uint8_t> codeword;
    bool crc_ok = false;
  };
  const uint64_t bound_single = bound_l1(job.records, n, build.lanes);
  const uint64_t bound_lists = desc.list_size > 1 ? bound_list(job.records, n, build.lanes, desc.list_size) : 0;
  auto attempt = [&](const std::vector<int8_t>& llrs, int list_size) {
    Attempt result;
    if (list_size == 1) {
      result.codeword = decode_l1(llrs, job.records, n);
      result.crc_ok = crc_passes(result.codeword);
      job.attempt_bounds.push_back(bound_single);
    } else {
      const ListResult list = decode_list(llrs, job.records, n, list_size);
      size_t chosen = 0;
      for (size_t rank = 0; rank < list.codewords.size() && !result.crc_ok; ++rank) {
        if (crc_passes(list.codewords[rank])) {
          chosen = rank;
          result.crc_ok = true;
        }
      }
      result.codeword = list.codewords[chosen];
      job.attempt_bounds.push_back(bound_lists);
    }
    job.record.attempts += 1;
    job.record.list_used = uint8_t(list_size);
    return result;
  };

  // regular attempts
  const bool adaptive = desc.flags & FLAG_ADAPTIVE;
  job.record.attempts = 0;
  Attempt regular = attempt(channel, adaptive ? 1 : desc.list_size);
  if (adaptive && !regular.crc_ok) regular = attempt(channel, desc.list_size);
  Attempt result = regular;

  // patterns at the list size of the last regular attempt
  const int t = chase_t(desc);
  if (t > 0 && !regular.crc_ok) {
    const int list_used = job.record.list_used;
    const std::vector<int> ranked = chase_rank(channel, n, desc.e, desc.flags & FLAG_PUNCTURE, t);
    job.record.chase = CPL_CHASE_RAN;
    for (int j = 0; j < chase_p(desc); ++j) {
      Attempt pattern = attempt(chase_apply(channel, ranked, j), list_used);
      if (pattern.crc_ok) {
        result = pattern;
        job.passing_pattern = j;
        job.record.chase = uint8_t(CPL_CHASE_RAN | CPL_CHASE_PASSED | j);
        break;
      }
    }
  }

  const bool crc_ok = result.crc_ok;
  job.codeword = result.codeword;
  job.bound = 0;
  for (uint64_t bound : job.attempt_bounds) job.bound += bound;

  job.writes_output = true;
  job.output = (desc.flags & FLAG_OUT_CODEWORD) ? pack_bits(job.codeword) : pack_bits(payload_of(job.codeword));
  job.record.flags = uint8_t((crc_ok ? CPL_CRC_OK : 0) | (job.writes_comb ? CPL_COMB_WRITTEN : 0));
  return job;
}

EncodeJob encode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& payload, const Build& build, bool pack_en) {
  EncodeJob job;
  job.record.tag = desc.tag;
  job.record.type = 1;
  job.record.ring_index = ring_index;
  job.record.status = validate(desc, false, build, pack_en);
  if (job.record.status != ST_OK) return job;
  const int frames = frame_count(desc, pack_en);

  const size_t length = size_t(1) << desc.n_log2;
  job.reads_mask = true;
  const std::vector<uint8_t> frozen = unpack_bits(mask, length);
  if (mask_weight(frozen) != desc.k) {
    job.record.status = ST_INVALID;
    return job;
  }

  job.reads_payload = true;
  job.output_defined = true;
  if (payload.size() < encode_in_bytes(desc, frames)) throw std::invalid_argument("encode payload shorter than its frames");

  // frame f's payload from byte f·ceil((K − C)/8), its output from byte f·ceil(E/8)
  const size_t payload_bytes = encode_in_bytes(desc);
  for (int f = 0; f < frames; ++f) {
    const std::vector<uint8_t> frame_payload(payload.begin() + f * payload_bytes,
                                             payload.begin() + (f + 1) * payload_bytes);
    const std::vector<uint8_t> bits = unpack_bits(frame_payload, desc.k - desc.crc_len);
    const std::vector<uint8_t> codeword =
        encode_codeword(attach_crc(bits, desc.crc_len, desc.crc_poly, desc.crc_init), frozen);
    const std::vector<uint8_t> coded = pack_bits(rate_match(codeword, desc.e, desc.flags & FLAG_PUNCTURE));
    job.codeword.insert(job.codeword.end(), codeword.begin(), codeword.end());
    job.output.insert(job.output.end(), coded.begin(), coded.end());
  }
  return job;
}

Completion failed_record(const Completion& ok, uint8_t status, WriteBack write_back, bool decoded) {
  Completion record = ok;
  record.status = status;
  record.flags = write_back == WriteBack::completed ? CPL_COMB_WRITTEN
                 : write_back == WriteBack::failed  ? CPL_COMB_UNDEFINED
                                                    : 0;
  record.chase &= CPL_CHASE_RAN;
  record.crc_pass = 0;
  if (!decoded) {
    record.list_used = 0;
    record.attempts = 0;
    record.chase = 0;
  }
  record.cycles = 0;
  record.select_cycles = 0;
  return record;
}

// a response counts while no earlier one has failed since the records were last written again,
// whether CPL_EN is set or not; only a failure seen with CPL_EN set halts the ring
CplResponses count_responses(uint16_t prod, const std::vector<uint8_t>& responses, bool cpl_en) {
  CplResponses result;
  result.prod = prod;
  for (uint8_t response : responses) {
    if (result.failed) continue;
    if (response != 0) {
      result.failed = true;
      result.halt = cpl_en;
      continue;
    }
    ++result.prod;
    ++result.counted;
  }
  return result;
}

bool cpl_cause(const CoalesceState& state, unsigned counted_now, uint64_t cycle, uint16_t count, uint32_t timeout,
               uint16_t prod, uint16_t cons, unsigned ring_size) {
  const unsigned waiting = state.waiting + counted_now;
  if (waiting == 0) return false;
  if (waiting >= count) return true;
  const uint64_t oldest = state.waiting ? state.oldest_cycle : cycle;
  if (timeout != 0 && cycle - oldest >= timeout) return true;
  return uint16_t(prod + counted_now - cons) == ring_size;
}

std::string status_name(uint8_t status) {
  static const char* names[] = {"OK", "INVALID", "UNSUPPORTED", "DMA_ERROR", "SG_ERROR", "ABORTED"};
  return status < 6 ? names[status] : "status " + std::to_string(status);
}

}  // namespace pcp
