#include "pcp_model.h"

#include <algorithm>
#include <cmath>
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

std::vector<uint8_t> pack_descriptor(const Descriptor& desc) {
  std::vector<uint8_t> bytes(64, 0);
  put(bytes, 0x00, desc.tag, 4);
  put(bytes, 0x04, desc.n_log2, 1);
  put(bytes, 0x05, desc.list_size, 1);
  put(bytes, 0x06, desc.flags, 2);
  put(bytes, 0x08, desc.k, 2);
  put(bytes, 0x0A, desc.e, 2);
  put(bytes, 0x0C, desc.crc_len, 1);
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
  put(bytes, 0x09, record.reserved_09, 1);
  put(bytes, 0x0A, record.ring_index, 2);
  put(bytes, 0x0C, record.cycles, 4);
  put(bytes, 0x10, record.select_cycles, 4);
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
  record.reserved_09 = uint8_t(get(bytes, 0x09, 1));
  record.ring_index = uint16_t(get(bytes, 0x0A, 2));
  record.cycles = uint32_t(get(bytes, 0x0C, 4));
  record.select_cycles = uint32_t(get(bytes, 0x10, 4));
  record.reserved_zero = record.reserved_09 == 0;
  for (size_t i = 0x14; i < 0x20; ++i) record.reserved_zero = record.reserved_zero && bytes[i] == 0;
  return record;
}

// job layer

uint8_t validate(const Descriptor& desc, bool decode, const Build& build) {
  bool invalid = false;
  bool unsupported = false;
  const bool length_ok = desc.n_log2 >= 5 && desc.n_log2 <= build.n_max_log2;
  const uint32_t length = length_ok ? (1u << desc.n_log2) : 0;
  const bool adaptive = decode && (desc.flags & FLAG_ADAPTIVE);
  const int list_size = desc.list_size;

  if (!length_ok) invalid = true;
  if (desc.k == 0 || (length_ok && desc.k > length)) invalid = true;
  if (desc.e < desc.k || (length_ok && desc.e > length)) invalid = true;
  if (desc.crc_len > 24 || desc.crc_len >= desc.k) invalid = true;
  if (decode) {
    if (list_size != 1 && list_size != 2 && list_size != 4 && list_size != 8) invalid = true;
    if (list_size > 1 && length_ok && length > 4096) invalid = true;
    if (adaptive && (desc.crc_len == 0 || list_size == 1)) invalid = true;
    if (desc.flags & ~FLAGS_DEC_VALID) invalid = true;
    if (!build.list_en && (list_size > 1 || adaptive)) unsupported = true;
    if (!build.combine_en && (desc.flags & FLAG_COMBINE)) unsupported = true;
  } else {
    if (desc.flags & ~FLAGS_ENC_VALID) invalid = true;
  }
  if (invalid) return ST_INVALID;
  if (unsupported) return ST_UNSUPPORTED;
  return ST_OK;
}

size_t mask_bytes(const Descriptor& desc) { return (size_t(1) << desc.n_log2) / 8; }

size_t decode_in_bytes(const Descriptor& desc) { return desc.e; }

size_t decode_out_bytes(const Descriptor& desc) {
  if (desc.flags & FLAG_OUT_CODEWORD) return (size_t(1) << desc.n_log2) / 8;
  return (size_t(desc.k - desc.crc_len) + 7) / 8;
}

size_t encode_in_bytes(const Descriptor& desc) { return (size_t(desc.k - desc.crc_len) + 7) / 8; }

size_t encode_out_bytes(const Descriptor& desc) { return (size_t(desc.e) + 7) / 8; }

DecodeJob decode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& input, const std::vector<uint8_t>& comb, const Build& build) {
  DecodeJob job;
  job.record.tag = desc.tag;
  job.record.type = 0;
  job.record.ring_index = ring_index;
  job.record.status = validate(desc, true, build);
  if (job.record.status != ST_OK) return job;

  const int n = desc.n_log2;
  const size_t length = size_t(1) << n;
  job.reads_mask = true;
  const std::vector<uint8_t> frozen = unpack_bits(mask, length);
  if (mask_weight(frozen) != desc.k) {
    job.record.status = ST_INVALID;
    return job;
  }

  job.records = compile_profile(frozen);
  job.bound = bound_l1(job.records, n, build.lanes);

  job.reads_input = true;
  if (input.size() < desc.e) throw std::invalid_argument("decode input shorter than E");
  std::vector<int8_t> llrs(input.begin(), input.begin() + desc.e);
  std::vector<int8_t> channel = front_end(llrs, n, desc.e, desc.flags & FLAG_PUNCTURE);
  if (desc.flags & FLAG_COMBINE) {
    if (comb.size() < length) throw std::invalid_argument("combining buffer shorter than N");
    std::vector<int8_t> stored(comb.begin(), comb.begin() + length);
    channel = combine(channel, stored);
    job.writes_comb = true;
    job.comb_after = channel;
  }

  job.codeword = decode_l1(channel, job.records, n);
  std::vector<uint8_t> info;
  for (int position : info_positions(frozen)) info.push_back(job.codeword[position]);
  const int payload_len = desc.k - desc.crc_len;
  const std::vector<uint8_t> payload(info.begin(), info.begin() + payload_len);
  bool crc_ok = false;
  if (desc.crc_len > 0) {
    const uint32_t reg = crc(payload, desc.crc_len, desc.crc_poly, desc.crc_init);
    crc_ok = true;
    for (int j = 0; j < desc.crc_len; ++j) crc_ok = crc_ok && info[payload_len + j] == ((reg >> (desc.crc_len - 1 - j)) & 1);
  }

  // list and adaptive retry are outside the model for now
  if (desc.list_size > 1 && !((desc.flags & FLAG_ADAPTIVE) && crc_ok)) job.modelled = false;

  job.writes_output = true;
  job.output = (desc.flags & FLAG_OUT_CODEWORD) ? pack_bits(job.codeword) : pack_bits(payload);
  job.record.flags = crc_ok ? 1 : 0;
  job.record.list_used = 1;
  job.record.attempts = 1;
  return job;
}

EncodeJob encode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& payload, const Build& build) {
  EncodeJob job;
  job.record.tag = desc.tag;
  job.record.type = 1;
  job.record.ring_index = ring_index;
  job.record.status = validate(desc, false, build);
  if (job.record.status != ST_OK) return job;

  const size_t length = size_t(1) << desc.n_log2;
  job.reads_mask = true;
  const std::vector<uint8_t> frozen = unpack_bits(mask, length);
  if (mask_weight(frozen) != desc.k) {
    job.record.status = ST_INVALID;
    return job;
  }

  job.reads_payload = true;
  job.output_defined = true;
  const std::vector<uint8_t> bits = unpack_bits(payload, desc.k - desc.crc_len);
  job.codeword = encode_codeword(attach_crc(bits, desc.crc_len, desc.crc_poly, desc.crc_init), frozen);
  job.output = pack_bits(rate_match(job.codeword, desc.e, desc.flags & FLAG_PUNCTURE));
  return job;
}

std::string status_name(uint8_t status) {
  static const char* names[] = {"OK", "INVALID", "UNSUPPORTED", "DMA_ERROR", "SG_ERROR", "ABORTED"};
  return status < 6 ? names[status] : "status " + std::to_string(status);
}

}  // namespace pcp
