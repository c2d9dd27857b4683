#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <numeric>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "pcp_model.h"
#include "rings.h"

using namespace pcp;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

std::vector<uint8_t> mask_from(const char* pattern) {
  std::vector<uint8_t> frozen;
  for (const char* p = pattern; *p; ++p) {
    if (*p == 'F') frozen.push_back(1);
    if (*p == 'I') frozen.push_back(0);
  }
  return frozen;
}

std::vector<uint8_t> bytes_of(const char* text) { return std::vector<uint8_t>(text, text + std::strlen(text)); }

std::vector<uint8_t> msb_first_bits(const std::vector<uint8_t>& bytes) {
  std::vector<uint8_t> bits;
  for (uint8_t byte : bytes) {
    for (int j = 7; j >= 0; --j) bits.push_back((byte >> j) & 1);
  }
  return bits;
}

std::vector<uint8_t> random_bits(size_t count, Rng& rng) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = rng.next() & 1;
  return bits;
}

// the removed positions are frozen first, then the least reliable of the rest
std::vector<uint8_t> rate_matched_mask(int n, int k, int e, bool puncture, double snr) {
  const int length = 1 << n;
  const std::vector<double> z = bhattacharyya_log(n, snr, double(k) / length);
  std::vector<int> order;
  for (int i = 0; i < length; ++i) order.push_back(i);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return z[a] > z[b]; });
  std::vector<uint8_t> frozen(length, 0);
  int removed = length - e;
  for (int i = 0; i < removed; ++i) frozen[puncture ? i : length - 1 - i] = 1;
  int count = removed;
  for (int i : order) {
    if (count >= length - k) break;
    if (!frozen[i]) {
      frozen[i] = 1;
      ++count;
    }
  }
  return frozen;
}

bool reencode_ok(const std::vector<uint8_t>& codeword, const std::vector<uint8_t>& frozen,
                 const std::vector<uint8_t>& info) {
  const std::vector<uint8_t> u = polar_transform(codeword);
  const std::vector<int> positions = info_positions(frozen);
  for (size_t i = 0; i < frozen.size(); ++i) {
    if (frozen[i] && u[i]) return false;
  }
  for (size_t j = 0; j < positions.size(); ++j) {
    if (codeword[positions[j]] != info[j]) return false;
  }
  return true;
}

// a mask of length positions, each frozen with a random density of 1/8 to 7/8, and never all frozen
std::vector<uint8_t> random_mask(int length, Rng& rng) {
  std::vector<uint8_t> frozen(length);
  const uint32_t density = 1 + rng.below(7);
  for (auto& bit : frozen) bit = rng.below(8) < density;
  if (mask_weight(frozen) == 0) frozen[length - 1] = 0;
  return frozen;
}

// the codeword of random information bits, without the systematic encoding
std::vector<uint8_t> random_codeword(const std::vector<uint8_t>& frozen, Rng& rng) {
  std::vector<uint8_t> u(frozen.size(), 0);
  for (int position : info_positions(frozen)) u[position] = rng.next() & 1;
  return polar_transform(u);
}

// the (1024, 512) code with the 11-bit CRC of the job tests
Descriptor crc11_descriptor() {
  Descriptor desc;
  desc.n_log2 = 10;
  desc.k = 512;
  desc.e = 1024;
  desc.crc_len = 11;
  desc.crc_poly = 0x621;
  return desc;
}

// a frame of that code whose LLRs all have magnitude 20
struct JobFrame {
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> records;
  std::vector<uint8_t> payload;
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> bytes;
};

JobFrame job_frame(uint64_t seed) {
  JobFrame frame;
  frame.frozen = frozen_bhattacharyya(10, 512, 2.0);
  frame.records = compile_profile(frame.frozen);
  Rng rng(seed);
  frame.payload = random_bits(501, rng);
  frame.codeword = encode_codeword(attach_crc(frame.payload, 11, 0x621, 0), frame.frozen);
  frame.bytes.resize(1024);
  for (int i = 0; i < 1024; ++i) frame.bytes[i] = uint8_t(int8_t(frame.codeword[i] ? -20 : 20));
  return frame;
}

void test_records() {
  check(compile_profile(mask_from("FFFIIIII")) == std::vector<uint8_t>({0, 3, 2}), "records (8,5)");
  check(compile_profile(mask_from("FFFIFIII")) == std::vector<uint8_t>({5}), "records REP-SPC root");
  check(compile_profile(mask_from("FFFFFFFF")) == std::vector<uint8_t>({1}), "records rate-0 root");
  check(compile_profile(mask_from("IFIF")) == std::vector<uint8_t>({0, 6, 6}), "records leaf IF pair");
  check(compile_profile(mask_from("IFFF FFFF")) == std::vector<uint8_t>({0, 0, 6, 1, 1}), "records IF then rate-0");
  check(compile_profile(mask_from("FI")) == std::vector<uint8_t>({3}), "records REP of 2");
  check(compile_profile(mask_from("FIIIIIII")) == std::vector<uint8_t>({4}), "records SPC of 8");
  check(compile_profile(mask_from("FIII FIII")) == std::vector<uint8_t>({0, 4, 4}), "records two SPC of 4");
  check(compile_profile(mask_from("FFFIFIII FIIIIIII")) == std::vector<uint8_t>({0, 5, 4}), "records REP-SPC, SPC");
  check(compile_profile(mask_from("FFII FFFI")) == std::vector<uint8_t>({0, 0, 1, 2, 3}), "records nested");
  check(compile_profile(mask_from("FIFI")) == std::vector<uint8_t>({0, 3, 3}), "records REP pair");
  check(compile_profile(mask_from("FIIF")) == std::vector<uint8_t>({0, 3, 6}), "records REP then IF");

  std::vector<uint8_t> rep32(32, 1);
  rep32[31] = 0;
  check(compile_profile(rep32) == std::vector<uint8_t>({3}), "records N=32 K=1 REP root");
  std::vector<uint8_t> spc32(32, 0);
  spc32[0] = 1;
  check(compile_profile(spc32) == std::vector<uint8_t>({4}), "records N=32 K=31 SPC root");
  check(compile_profile(std::vector<uint8_t>(32, 0)) == std::vector<uint8_t>({2}), "records N=32 K=32 rate-1 root");

  // u_31 frozen, every other bit free: the right spine is internal to the last leaf
  std::vector<uint8_t> spine(32, 0);
  spine[31] = 1;
  check(compile_profile(spine) == std::vector<uint8_t>({0, 2, 0, 2, 0, 2, 0, 2, 6}), "records right spine");

  std::vector<uint8_t> records(37);
  for (size_t i = 0; i < records.size(); ++i) records[i] = i % 7;
  const std::vector<uint64_t> words = pack_records(records);
  check(words.size() == 3 && words[0] == 0x1065432106543210ull && (words[1] & 0xF) == (16 % 7) &&
            ((words[2] >> 16) & 0xF) == (36 % 7) && (words[2] >> 20) == 0,
        "record word packing");

  Rng rng(11);
  bool bounded = true;
  for (int trial = 0; trial < 200; ++trial) {
    const int n = 5 + rng.below(6);
    std::vector<uint8_t> frozen(size_t(1) << n);
    for (auto& bit : frozen) bit = rng.below(3) == 0;
    bounded = bounded && compile_profile(frozen).size() <= frozen.size() - 1;
  }
  check(bounded, "records at most N - 1");
}

void test_bound() {
  std::vector<uint8_t> half(64, 0);
  for (int i = 0; i < 32; ++i) half[i] = 1;
  const std::vector<uint8_t> records = compile_profile(half);
  check(records == std::vector<uint8_t>({0, 1, 2}), "bound example records");
  check(bound_l1(records, 6, 64) == 1 + 1 + 1 + 1, "bound N=64 rate-0 then rate-1");

  std::vector<uint8_t> half256(256, 0);
  for (int i = 0; i < 128; ++i) half256[i] = 1;
  check(bound_l1(compile_profile(half256), 8, 64) == 2 + 2 + 1 + 1, "bound charges the entered node");
  check(bound_l1(compile_profile(half256), 8, 16) == 8 + 8 + 1 + 4, "bound N=256 at 16 lanes");

  check(bound_l1(compile_profile(mask_from("FFFIIIII")), 3, 64) == 1 + 1 + (1 + 4) + 1, "bound (8,5)");
  check(bound_l1(compile_profile(mask_from("FFFIIIII")), 3, 2) == 2 + 2 + (1 + 4) + 1, "bound (8,5) 2 lanes");
  check(bound_l1({5}, 3, 64) == 2, "bound REP-SPC root");
  check(bound_l1({6}, 1, 64) == 1, "bound leaf IF root");
  check(bound_l1({2}, 5, 64) == 1, "bound N=32 rate-1 root");
  check(bound_l1({2}, 15, 64) == 256, "bound N=32768 rate-1 root");
  check(bound_l1({2}, 8, 64) == 3, "bound N=256 rate-1 root has a floor of 3");
  check(bound_l1({3}, 15, 64) == 256 + 4, "bound N=32768 REP root");
  check(bound_l1({4}, 12, 16) == 128 + 4, "bound N=4096 SPC root at 16 lanes");

  std::vector<uint8_t> alternating(1024);
  for (int i = 0; i < 1024; ++i) alternating[i] = i & 1;
  check(bound_l1(compile_profile(alternating), 10, 64) == 1056 + 512, "bound N=1024 all leaf IF");

  check(bound_l1(compile_profile(mask_from("FFII FFFI")), 3, 64) == 2 + (2 + 1 + 1) + 5,
        "bound nested");
}

void test_fixed_point() {
  check(f_min_sum(5, -3) == -3 && f_min_sum(-5, -3) == 3 && f_min_sum(0, -7) == 0 && f_min_sum(-7, 0) == 0,
        "f rule");
  check(g_sum(100, 100, 0) == 127 && g_sum(100, -100, 1) == -127 && g_sum(3, 4, 1) == 1, "g rule");

  std::vector<int8_t> input(30);
  for (int i = 0; i < 30; ++i) input[i] = int8_t(i * 9 - 128);
  const std::vector<int8_t> shortened = front_end(input, 5, 30, false);
  const std::vector<int8_t> punctured = front_end(input, 5, 30, true);
  bool ok = shortened[30] == 31 && shortened[31] == 31 && punctured[0] == 0 && punctured[1] == 0;
  for (int i = 0; i < 30; ++i) {
    const int value = std::min(31, std::max(-31, int(input[i])));
    ok = ok && shortened[i] == value && punctured[i + 2] == value;
  }
  check(ok, "front end shortening and puncturing");

  const std::vector<int8_t> sums = combine({31, -31, 5, 0}, {10, -128, -6, 127});
  check(sums == std::vector<int8_t>({31, -31, -1, 31}), "combining saturation");
}

void test_eight_five() {
  const std::vector<uint8_t> frozen = mask_from("FFFIIIII");
  const std::vector<uint8_t> records = compile_profile(frozen);
  const std::vector<int8_t> channel = {5, -3, 2, -7, 4, 1, -6, 3};
  const std::vector<uint8_t> codeword = decode_l1(channel, records, 3);
  check(codeword == std::vector<uint8_t>({0, 1, 0, 1, 1, 0, 1, 0}), "(8,5) hand-worked decode");
  check(reencode_ok(codeword, frozen, {1, 1, 0, 1, 0}), "(8,5) re-encode");
  check(encode({1, 1, 0, 1, 0}, frozen, 0, 0, 0, 8, false) == codeword, "(8,5) encode");

  // REP on the left half: a tie sum of zero decides 0
  const std::vector<uint8_t> tie = decode_l1({1, -1, 1, -1, 1, 1, 1, 1}, records, 3);
  check(tie == std::vector<uint8_t>(8, 0), "(8,5) REP tie");

  // SPC: the lowest index with the smallest magnitude is inverted
  const std::vector<uint8_t> spc = decode_l1({-2, 3, 2, 5, -4, 2, 9, -6}, {4}, 3);
  check(spc == std::vector<uint8_t>({0, 0, 0, 0, 1, 0, 0, 1}), "SPC flips the lowest weakest");

  // a tree of saturating sums would give -41 here, the full-width sum is +80
  std::vector<int8_t> wide(32);
  for (int i = 0; i < 32; ++i) wide[i] = i % 4 == 0 ? 31 : -7;
  std::vector<uint8_t> rep32(32, 1);
  rep32[31] = 0;
  check(decode_l1(wide, compile_profile(rep32), 5) == std::vector<uint8_t>(32, 0), "REP full-width sum");

  const std::vector<uint8_t> leaf = decode_l1({-3, 2}, {6}, 1);
  check(leaf == std::vector<uint8_t>({1, 0}), "leaf IF rule");

  // left alpha -4 -2 -1 -1 gives REP 1111, right alpha -9 4 -4 -7 has odd parity and flips index 1
  const std::vector<uint8_t> repspc = decode_l1({4, -2, 3, 1, -5, 2, -1, -6}, {5}, 3);
  check(repspc == std::vector<uint8_t>({0, 0, 0, 0, 1, 1, 1, 1}), "REP-SPC hand-worked");
  check(reencode_ok(repspc, mask_from("FFFIFIII"), {0, 1, 1, 1}), "REP-SPC result is a codeword");
}

void test_crc() {
  const std::vector<uint8_t> check_string = msb_first_bits(bytes_of("123456789"));
  check(crc(check_string, 8, 0x07, 0x00) == 0xF4, "CRC-8 check value");
  check(crc(check_string, 16, 0x1021, 0x0000) == 0x31C3, "CRC-16 XMODEM check value");
  check(crc(check_string, 16, 0x1021, 0xFFFF) == 0x29B1, "CRC-16 CCITT-FALSE check value");
  check(crc(check_string, 24, 0x864CFB, 0xB704CE) == 0x21CF02, "CRC-24 OpenPGP check value");
  check(crc(check_string, 24, 0xFF864CFB, 0xFFB704CE) == 0x21CF02, "CRC fields above C-1 ignored");
  check(crc({1, 0, 1, 1}, 3, 0x3, 0) == 0, "CRC-3 of its own polynomial");
  check(crc({1}, 3, 0x3, 0) == 0x3, "CRC-3 of x^3");
  check(crc({}, 5, 0x15, 0x0A) == 0x0A, "CRC of no bits is the initial value");
  const std::vector<uint8_t> attached = attach_crc({1}, 3, 0x3, 0);
  check(attached == std::vector<uint8_t>({1, 0, 1, 1}), "CRC bits follow the payload, high bit first");
  check(crc({1, 0, 1}, 0, 0x3, 0x7) == 0, "CRC of length 0");
}

void test_construction() {
  const std::vector<uint8_t> eight = frozen_bhattacharyya(3, 5, 0.0);
  check(eight == mask_from("FFFIIIII"), "Bhattacharyya (8,5) freezes u0 to u2");
  bool contiguous = true;
  const int shapes[][2] = {{10, 512}, {10, 860}, {11, 1723}, {14, 14746}, {15, 27568}, {15, 29492}};
  for (const auto& shape : shapes) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(shape[0], shape[1], 3.0);
    contiguous = contiguous && mask_weight(frozen) == shape[1];
    for (size_t i = 0; i < frozen.size() && contiguous; ++i) {
      if (frozen[i]) continue;
      for (int bit = 0; bit < shape[0]; ++bit) contiguous = contiguous && !frozen[i | (size_t(1) << bit)];
    }
  }
  check(contiguous, "Bhattacharyya sets have the right weight and are closed upward");
}

void test_noiseless() {
  Rng rng(2024);
  int frames = 0;
  bool exact = true;
  bool reencoded = true;
  bool crc_good = true;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    const int ks[] = {1, 2, length / 8, length / 4, length / 2, 3 * length / 4, 7 * length / 8, length - 1, length};
    for (int k : ks) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
      const std::vector<uint8_t> records = compile_profile(frozen);
      const int crc_len = k > 24 ? (k % 3 == 0 ? 24 : 11) : 0;
      const uint32_t poly = crc_len == 24 ? 0x864CFB : 0x621;
      const std::vector<uint8_t> payload = random_bits(k - crc_len, rng);
      const std::vector<uint8_t> info = attach_crc(payload, crc_len, poly, 0);
      const std::vector<uint8_t> codeword = encode_codeword(info, frozen);
      for (int magnitude : {1, 13, 31, 127}) {
        const std::vector<int8_t> channel = front_end(noiseless_llrs(codeword, magnitude), n, length, false);
        const std::vector<uint8_t> decoded = decode_l1(channel, records, n);
        ++frames;
        exact = exact && decoded == codeword;
      }
      std::vector<int8_t> mixed(length);
      for (int i = 0; i < length; ++i) mixed[i] = int8_t((codeword[i] ? -1 : 1) * int(1 + rng.below(127)));
      const std::vector<uint8_t> decoded = decode_l1(front_end(mixed, n, length, false), records, n);
      ++frames;
      exact = exact && decoded == codeword;
      reencoded = reencoded && reencode_ok(decoded, frozen, info);

      Descriptor desc;
      desc.n_log2 = n;
      desc.k = k;
      desc.e = length;
      desc.crc_len = crc_len;
      desc.crc_poly = poly;
      std::vector<uint8_t> llr_bytes(mixed.begin(), mixed.end());
      const DecodeJob job = decode_job(desc, 0, pack_bits(frozen), llr_bytes, {}, Build());
      crc_good = crc_good && job.record.status == ST_OK && job.output == pack_bits(payload) &&
                 job.record.flags == (crc_len > 0 ? 1 : 0);
    }
  }
  check(exact, "noiseless frames decode exactly, N 32 to 32768 (" + std::to_string(frames) + " frames)");
  check(reencoded, "re-encoding gives zero frozen bits and the systematic bits");
  check(crc_good, "noiseless decode jobs return the payload with CRC_OK");
}

void test_rate_matching() {
  Rng rng(77);
  bool exact = true;
  bool zero_tail = true;
  int frames = 0;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    for (bool puncture : {false, true}) {
      for (int trial = 0; trial < 3; ++trial) {
        const int e = (length / 2 + 1 + int(rng.below(length / 2 - 1))) | 1;
        const int k = 1 + int(rng.below(e));
        const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, puncture, 1.0);
        const std::vector<uint8_t> payload = random_bits(k, rng);
        const std::vector<uint8_t> codeword = encode_codeword(payload, frozen);
        const std::vector<uint8_t> sent = encode(payload, frozen, 0, 0, 0, e, puncture);
        if (!puncture) {
          for (int i = e; i < length; ++i) zero_tail = zero_tail && codeword[i] == 0;
        }
        std::vector<int8_t> llrs(e);
        for (int i = 0; i < e; ++i) llrs[i] = int8_t((sent[i] ? -1 : 1) * int(1 + rng.below(40)));
        const std::vector<uint8_t> decoded = decode_l1(front_end(llrs, n, e, puncture), compile_profile(frozen), n);
        exact = exact && decoded == codeword && reencode_ok(decoded, frozen, payload);
        ++frames;
      }
    }
  }
  check(zero_tail, "shortened positions of the codeword are zero");
  check(exact, "noiseless shortened and punctured frames decode exactly (" + std::to_string(frames) + " frames)");
}

void test_random_masks() {
  Rng rng(5);
  bool exact = true;
  for (int trial = 0; trial < 300; ++trial) {
    const int n = 5 + rng.below(8);
    const int length = 1 << n;
    const std::vector<uint8_t> frozen = random_mask(length, rng);
    const std::vector<uint8_t> codeword = random_codeword(frozen, rng);
    std::vector<int8_t> llrs(length);
    for (int i = 0; i < length; ++i) llrs[i] = int8_t((codeword[i] ? -1 : 1) * int(1 + rng.below(31)));
    exact = exact && decode_l1(front_end(llrs, n, length, false), compile_profile(frozen), n) == codeword;
  }
  check(exact, "noiseless frames of random masks decode exactly");
}

void test_jobs() {
  Build build;
  Descriptor desc;
  desc.n_log2 = 3;
  desc.k = 5;
  desc.e = 8;
  check(validate(desc, true, build) == ST_INVALID, "(8,5) descriptor is INVALID");
  const DecodeJob small = decode_job(desc, 3, pack_bits(mask_from("FFFIIIII")), std::vector<uint8_t>(8), {}, build);
  check(small.record.status == ST_INVALID && !small.reads_mask && small.record.attempts == 0, "(8,5) job");

  desc.n_log2 = 10;
  desc.k = 512;
  desc.e = 1024;
  check(validate(desc, true, build) == ST_OK, "valid (1024,512)");
  Descriptor bad = desc;
  bad.k = 0;
  check(validate(bad, true, build) == ST_INVALID, "K of 0");
  bad = desc;
  bad.k = 1025;
  bad.e = 1024;
  check(validate(bad, true, build) == ST_INVALID, "K above N");
  bad = desc;
  bad.e = 511;
  check(validate(bad, true, build) == ST_INVALID, "E below K");
  bad = desc;
  bad.e = 1025;
  check(validate(bad, true, build) == ST_INVALID, "E above N");
  bad = desc;
  bad.crc_len = 25;
  check(validate(bad, true, build) == ST_INVALID, "C above 24");
  bad = desc;
  bad.k = 16;
  bad.crc_len = 16;
  check(validate(bad, true, build) == ST_INVALID, "C not below K");
  bad = desc;
  bad.list_size = 3;
  check(validate(bad, true, build) == ST_INVALID, "list size 3");
  bad = desc;
  bad.list_size = 0;
  check(validate(bad, true, build) == ST_INVALID, "list size 0");
  bad = desc;
  bad.n_log2 = 13;
  bad.list_size = 2;
  check(validate(bad, true, build) == ST_INVALID, "list above N 4096");
  bad = desc;
  bad.flags = FLAG_ADAPTIVE;
  bad.list_size = 4;
  check(validate(bad, true, build) == ST_INVALID, "adaptive without CRC");
  bad.crc_len = 8;
  check(validate(bad, true, build) == ST_OK, "adaptive with CRC");
  bad.list_size = 1;
  check(validate(bad, true, build) == ST_INVALID, "adaptive at list size 1");
  bad = desc;
  bad.flags = 0x80;
  check(validate(bad, true, build) == ST_INVALID, "CHASE_T of 1 without a CRC");
  bad = desc;
  bad.flags = FLAG_OUT_CODEWORD;
  check(validate(bad, false, build) == ST_INVALID, "decode-only flag on encode");
  bad.flags = FLAG_PUNCTURE | FLAG_IN_SG | FLAG_OUT_SG;
  check(validate(bad, false, build) == ST_OK, "encode flags");
  bad = desc;
  bad.n_log2 = 16;
  check(validate(bad, true, build) == ST_INVALID, "N above N_MAX");

  Build reduced;
  reduced.list_en = false;
  reduced.combine_en = false;
  bad = desc;
  bad.list_size = 2;
  check(validate(bad, true, reduced) == ST_UNSUPPORTED, "list in an SC-only build");
  bad.flags = FLAG_COMBINE;
  bad.list_size = 1;
  check(validate(bad, true, reduced) == ST_UNSUPPORTED, "combine without soft combining");
  bad.k = 0;
  check(validate(bad, true, reduced) == ST_INVALID, "INVALID wins over UNSUPPORTED");

  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.0);
  desc.k = 511;
  const DecodeJob mismatch = decode_job(desc, 0, pack_bits(frozen), std::vector<uint8_t>(1024), {}, build);
  check(mismatch.record.status == ST_INVALID && mismatch.reads_mask && !mismatch.reads_input,
        "K differing from the mask");
  const EncodeJob encode_mismatch = encode_job(desc, 0, pack_bits(frozen), std::vector<uint8_t>(64), build);
  check(encode_mismatch.record.status == ST_INVALID && !encode_mismatch.output_defined, "encode K mismatch");

  desc.k = 512;
  desc.e = 1001;
  desc.crc_len = 11;
  desc.crc_poly = 0x621;
  Rng rng(9);
  const std::vector<uint8_t> payload = random_bits(501, rng);
  const EncodeJob encoded = encode_job(desc, 7, pack_bits(frozen), pack_bits(payload), build);
  check(encoded.record.status == ST_OK && encoded.output.size() == 126 && (encoded.output[125] >> 1) == 0,
        "encode job output length and zero tail");
  const std::vector<uint8_t> bytes = pack_completion(encoded.record);
  const Completion back = unpack_completion(bytes);
  check(back.type == 1 && back.ring_index == 7 && back.reserved_zero && bytes.size() == 32, "completion packing");
  Descriptor round = unpack_descriptor(pack_descriptor(desc));
  check(round.k == 512 && round.e == 1001 && round.crc_poly == 0x621 && round.n_log2 == 10, "descriptor packing");
  check(pack_bits({1, 0, 0, 0, 0, 0, 0, 0, 1, 1}) == std::vector<uint8_t>({0x01, 0x03}), "bit packing");
}

std::vector<std::vector<uint8_t>> bit_rows(std::initializer_list<const char*> rows) {
  std::vector<std::vector<uint8_t>> out;
  for (const char* row : rows) {
    std::vector<uint8_t> bits;
    for (const char* c = row; *c; ++c) bits.push_back(*c == '1');
    out.push_back(bits);
  }
  return out;
}

bool list_equals(const ListResult& result, std::initializer_list<const char*> codewords,
                 const std::vector<uint32_t>& metrics) {
  return result.codewords == bit_rows(codewords) && result.metrics == metrics &&
         result.paths == int(metrics.size());
}

// REP-SPC, rate-0, leaf IF, REP of 2, rate-1 of 8, SPC of 8
const char* const every_leaf_32 = "FFFIFIII FFFF IFFI IIIIIIII FIIIIIII";
// rate-0 of 64, REP of 32, SPC of 16, REP-SPC, leaf IF, rate-1 of 2, rate-0 of 4
const char* const every_leaf_128 =
    "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF"
    "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFI FIIIIIIIIIIIIIII FFFIFIII IFII FFFF";

void test_list_bound() {
  std::vector<uint8_t> half(64, 0);
  for (int i = 0; i < 32; ++i) half[i] = 1;
  const std::vector<uint8_t> records = compile_profile(half);
  check(bound_list(records, 6, 64, 4) == 1 + 1 + 1 + 25, "list bound example of the specification (28)");
  check(decode_list(std::vector<int8_t>(64, 9), records, 6, 4).paths == 4, "list bound example ends with 4 paths");

  const std::vector<uint8_t> tree32 = compile_profile(mask_from(every_leaf_32));
  check(tree32 == std::vector<uint8_t>({0, 0, 5, 0, 1, 0, 6, 3, 0, 2, 4}), "every-leaf tree of 32 records");
  check(bound_list(tree32, 5, 64, 4) == 180, "list bound every-leaf 32, L = 4, 64 lanes");
  check(bound_list(tree32, 5, 64, 2) == 130, "list bound every-leaf 32, L = 2, 64 lanes");
  check(decode_list(std::vector<int8_t>(32, 5), tree32, 5, 4).paths == 4, "every-leaf 32 ends with 4 paths");

  const std::vector<uint8_t> tree128 = compile_profile(mask_from(every_leaf_128));
  check(tree128 == std::vector<uint8_t>({0, 1, 0, 3, 0, 4, 0, 5, 0, 0, 6, 2, 1}), "every-leaf tree of 128 records");
  check(bound_list(tree128, 7, 16, 8) == 265, "list bound every-leaf 128, L = 8, 16 lanes");
  check(decode_list(std::vector<int8_t>(128, -7), tree128, 7, 8).paths == 8, "every-leaf 128 ends with 8 paths");

  check(bound_list({0, 1, 2}, 2, 64, 4) == 1 + 1 + 1 + 21, "list bound rate-1 of 2 at L = 4");
  check(bound_list({6}, 1, 64, 8) == 1 + 12 + 4, "list bound leaf IF root");
  check(bound_list({2}, 12, 64, 8) == 32 + 12 + 7 * 4, "list bound N=4096 rate-1 root has no floor");
  check(bound_list({4}, 12, 16, 2) == 128 + 12 + 4, "list bound N=4096 SPC root at L = 2");
  check(bound_list({1}, 12, 64, 4) == 32, "list bound rate-0 root");
}

void test_list_steps() {
  // REP of 4 with equal penalties
  check(list_equals(decode_list({3, -3, 2, -2}, {3}, 2, 4), {"0000", "1111"}, {5, 5}), "REP fork with tied metrics");

  // candidates 2 and 3 tie
  const std::vector<uint8_t> rep_pair = compile_profile(mask_from("FIFI"));
  check(list_equals(decode_list({2, 2, 2, 2}, rep_pair, 2, 4), {"0000", "1100", "0011", "1111"}, {0, 4, 4, 8}),
        "REP pair at L = 4");
  check(list_equals(decode_list({2, 2, 2, 2}, rep_pair, 2, 2), {"0000", "1100"}, {0, 4}), "REP pair at L = 2");

  // SPC of 4 with odd parity, q = 1, 3, 0, 2
  check(list_equals(decode_list({5, -2, 7, 3}, {4}, 2, 4), {"0000", "0101", "1100", "0110"}, {2, 3, 5, 7}),
        "SPC with odd parity at L = 4");
  check(list_equals(decode_list({5, -2, 7, 3}, {4}, 2, 2), {"0000", "0101"}, {2, 3}), "SPC with odd parity at L = 2");
  check(list_equals(decode_list({5, -2, 7, 3}, {4}, 2, 8), {"0000", "0101", "1100", "0110", "1001", "0011", "1010",
                                                            "1111"},
                    {2, 3, 5, 7, 10, 12, 14, 15}),
        "SPC with odd parity at L = 8");

  // rate-0, then rate-1 of 2
  const std::vector<uint8_t> zero_one = compile_profile(mask_from("FFII"));
  check(list_equals(decode_list({4, -3, 6, 1}, zero_one, 2, 2), {"0101", "0000"}, {1, 3}), "rate-1 of 2 at L = 2");
  check(list_equals(decode_list({4, -3, 6, 1}, zero_one, 2, 4), {"0101", "0000", "1111", "1010"}, {1, 3, 11, 13}),
        "rate-1 of 2 at L = 4");
  check(list_equals(decode_list({4, -3, 6, 1}, zero_one, 2, 8), {"0101", "0000", "1111", "1010"}, {1, 3, 11, 13}),
        "rate-1 of 2 at L = 8 stops after 2 steps");

  // leaf IF penalties are taken on the leaf's alpha, not on f of it
  const std::vector<uint8_t> leaf_if = compile_profile(mask_from("IFFF"));
  check(list_equals(decode_list({-3, 2, 1, 4}, leaf_if, 2, 2), {"1000", "0000"}, {0, 3}), "leaf IF at L = 2");
  check(list_equals(decode_list({-1, 3, 5, -3}, leaf_if, 2, 4), {"1000", "0000"}, {3, 4}),
        "leaf IF prefers u0 = 1 where f of its alpha says 0");

  // the penalty of a wrong REP saturates at 65535
  std::vector<uint8_t> rep4096(4096, 1);
  rep4096[4095] = 0;
  const ListResult saturated = decode_list(std::vector<int8_t>(4096, -31), compile_profile(rep4096), 12, 2);
  check(saturated.metrics == std::vector<uint32_t>({0, 65535}) && saturated.codewords[0] == std::vector<uint8_t>(4096, 1),
        "REP penalty saturates at 65535");
}

// with every candidate tied, survivor i of each step is candidate i, so path i ends with bits 6, 5 and 4 of
// the rate-1 half set from bits 0, 1 and 2 of i
void test_list_ties() {
  const std::vector<uint8_t> records = compile_profile(mask_from(
      "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF IIIIIIIIIIIIIIIIIIIIIIIIIIIIIIII"));
  std::vector<std::vector<uint8_t>> expected;
  for (int i = 0; i < 8; ++i) {
    std::vector<uint8_t> half(32, 0);
    half[6] = i & 1;
    half[5] = (i >> 1) & 1;
    half[4] = (i >> 2) & 1;
    std::vector<uint8_t> codeword(half);
    codeword.insert(codeword.end(), half.begin(), half.end());
    expected.push_back(codeword);
  }
  const ListResult zero = decode_list(std::vector<int8_t>(64, 0), records, 6, 8);
  check(zero.codewords == expected && zero.metrics == std::vector<uint32_t>(8, 0), "all-zero channel ties at L = 8");

  // the rate-0 half costs 32 * 31 and leaves the rate-1 half with zero alpha
  std::vector<int8_t> channel(64, 31);
  for (int i = 0; i < 32; ++i) channel[i] = -31;
  const ListResult saturated = decode_list(channel, records, 6, 8);
  check(saturated.codewords == expected && saturated.metrics == std::vector<uint32_t>(8, 992),
        "saturated channel ties at L = 8");

  const std::vector<int> survivors = list_survivors(std::vector<uint32_t>(8, 65535), std::vector<uint32_t>(8, 65535), 8);
  check(survivors == std::vector<int>({0, 1, 2, 3, 4, 5, 6, 7}), "saturated metrics survive by index");
  check(list_survivors({7, 3}, {3, 9}, 4) == std::vector<int>({1, 2, 0, 3}), "survivors by metric, then index");
  check(rank_paths({5, 2, 5, 0}) == std::vector<int>({3, 1, 0, 2}), "paths ranked by metric, then index");
  check(weakest_positions({4, -1, 1, 0, -4}, 4) == std::vector<int>({3, 1, 2, 0}), "weakest positions, ties by index");
  check(metric_add(65000, 600) == 65535 && metric_add(65535, 0) == 65535 && metric_add(3, 4) == 7, "metric saturation");
  check(list_steps(REC_RATE1, 2, 8) == 2 && list_steps(REC_RATE1, 64, 4) == 3 && list_steps(REC_SPC, 4, 8) == 3 &&
            list_steps(REC_SPC, 64, 2) == 1 && list_steps(REC_REP, 32, 8) == 1 && list_steps(REC_RATE0, 32, 8) == 0,
        "candidate steps per leaf");
}

// constructed codes of N = 32 to 2^n_max, each decoded at the list sizes whose L·N is within 32,768,
// with random magnitudes and with saturated ones
struct Noiseless {
  int frames = 0;
  bool exact = true;
  bool zero_metric = true;
};

Noiseless noiseless_lists(Rng& rng, int n_max, std::initializer_list<int> list_sizes) {
  Noiseless result;
  for (int n = 5; n <= n_max; ++n) {
    const int length = 1 << n;
    const int ks[] = {1, 2, length / 4, length / 2, 7 * length / 8, length - 1, length};
    for (int k : ks) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
      const std::vector<uint8_t> records = compile_profile(frozen);
      const std::vector<uint8_t> codeword = encode_codeword(random_bits(k, rng), frozen);
      for (int list_size : list_sizes) {
        if (list_size * length > 32768) continue;
        for (int magnitude : {0, 31}) {
          std::vector<int8_t> channel(length);
          for (int i = 0; i < length; ++i) {
            const int value = magnitude ? magnitude : int(1 + rng.below(31));
            channel[i] = int8_t(codeword[i] ? -value : value);
          }
          const ListResult list = decode_list(channel, records, n, list_size);
          ++result.frames;
          result.exact = result.exact && list.codewords[0] == codeword;
          result.zero_metric = result.zero_metric && list.metrics[0] == 0;
        }
      }
    }
  }
  return result;
}

void test_list_noiseless() {
  Rng rng(4242);
  const Noiseless noiseless = noiseless_lists(rng, 12, {2, 4, 8});
  check(noiseless.exact, "noiseless frames decode exactly at L = 2, 4, 8, N 32 to 4096 (" +
                             std::to_string(noiseless.frames) + " frames)");
  check(noiseless.zero_metric, "noiseless frames end with metric 0 on rank 0");

  // random masks exercise every leaf kind in the pointer shadow
  bool random_exact = true;
  for (int trial = 0; trial < 120; ++trial) {
    const int n = 5 + rng.below(6);
    const int length = 1 << n;
    const std::vector<uint8_t> frozen = random_mask(length, rng);
    const std::vector<uint8_t> codeword = random_codeword(frozen, rng);
    std::vector<int8_t> channel(length);
    for (int i = 0; i < length; ++i) channel[i] = int8_t((codeword[i] ? -1 : 1) * int(1 + rng.below(31)));
    const int list_size = 2 << rng.below(3);
    random_exact = random_exact && decode_list(channel, compile_profile(frozen), n, list_size).codewords[0] == codeword;
  }
  check(random_exact, "noiseless frames of random masks decode exactly in the list");
}

// the invariants inside decode_list throw on a violation
void test_list_invariants() {
  Rng rng(31337);
  int frames = 0;
  std::string error;
  bool ordered = true;
  for (int trial = 0; trial < 300 && error.empty(); ++trial) {
    const int n = 5 + rng.below(7);
    const int length = 1 << n;
    std::vector<uint8_t> frozen(length);
    if (trial % 2) {
      frozen = frozen_bhattacharyya(n, 1 + rng.below(length), 2.0);
    } else {
      const uint32_t density = 1 + rng.below(7);
      for (auto& bit : frozen) bit = rng.below(8) < density;
      if (mask_weight(frozen) == 0) frozen[0] = 0;
    }
    std::vector<int8_t> channel(length);
    for (auto& value : channel) value = int8_t(int(rng.below(63)) - 31);
    try {
      const ListResult result = decode_list(channel, compile_profile(frozen), n, 2 << rng.below(3));
      for (size_t r = 1; r < result.metrics.size(); ++r) ordered = ordered && result.metrics[r - 1] <= result.metrics[r];
      ++frames;
    } catch (const std::exception& exception) {
      error = exception.what();
    }
  }
  if (!error.empty()) std::printf("  %s\n", error.c_str());
  check(error.empty(), "lowest-key survivors and pointer versions hold on " + std::to_string(frames) + " noisy frames");
  check(ordered, "list results are in metric order");
}

// a wrong path that passes a short CRC ahead of the sent codeword wins the selection
// the first seed of a (32, 12) frame with a 2-bit CRC whose first passing rank, at min_rank or below it, is a
// wrong path ahead of the sent codeword, and the job of that frame
struct WrongPass {
  uint64_t seed = 0;
  DecodeJob job;
  std::vector<uint8_t> passing;
  std::vector<uint8_t> sent;
};

WrongPass wrong_path_first(int list_size, int min_rank) {
  const int n = 5;
  const int k = 12;
  const int crc_len = 2;
  const uint32_t poly = 0x3;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 1.0);
  const std::vector<uint8_t> records = compile_profile(frozen);
  Descriptor desc;
  desc.n_log2 = n;
  desc.list_size = uint8_t(list_size);
  desc.k = k;
  desc.e = 32;
  desc.crc_len = crc_len;
  desc.crc_poly = poly;
  desc.flags = FLAG_OUT_CODEWORD;
  WrongPass found;
  for (uint64_t seed = 1; seed < 5000; ++seed) {
    Rng rng(seed);
    const std::vector<uint8_t> payload = random_bits(k - crc_len, rng);
    const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, crc_len, poly, 0), frozen);
    const std::vector<int8_t> bytes = quantize(bpsk_awgn(codeword, 1.0, double(k - crc_len) / 32, rng), 8.0);
    const ListResult list = decode_list(front_end(bytes, n, 32, false), records, n, list_size);
    int sent_rank = -1;
    int first_pass = -1;
    for (size_t r = 0; r < list.codewords.size(); ++r) {
      std::vector<uint8_t> info;
      for (int position : info_positions(frozen)) info.push_back(list.codewords[r][position]);
      const std::vector<uint8_t> bits(info.begin(), info.begin() + (k - crc_len));
      if (attach_crc(bits, crc_len, poly, 0) == info && first_pass < 0) first_pass = int(r);
      if (list.codewords[r] == codeword && sent_rank < 0) sent_rank = int(r);
    }
    if (first_pass < min_rank || sent_rank <= first_pass) continue;
    found.seed = seed;
    found.job = decode_job(desc, 0, pack_bits(frozen), std::vector<uint8_t>(bytes.begin(), bytes.end()), {}, Build());
    found.passing = list.codewords[first_pass];
    found.sent = codeword;
    break;
  }
  return found;
}

void test_list_crc_selection() {
  const WrongPass found = wrong_path_first(8, 0);
  const DecodeJob& job = found.job;
  const bool selected = found.seed && job.modelled && job.record.flags == 1 &&
                        job.output == pack_bits(found.passing) && job.output != pack_bits(found.sent);
  if (found.seed) std::printf("  wrong path ahead of the sent codeword at seed %llu\n", (unsigned long long)found.seed);
  check(found.seed != 0, "a wrong path passes the CRC ahead of the sent codeword");
  check(selected, "the first passing rank is selected with CRC_OK");
}

void test_list_jobs() {
  Build build;
  Descriptor desc = crc11_descriptor();
  const auto [frozen, records, payload, codeword, bytes] = job_frame(17);

  bool fields = true;
  for (int list_size : {2, 4, 8}) {
    desc.list_size = list_size;
    const DecodeJob job = decode_job(desc, 5, pack_bits(frozen), bytes, {}, build);
    fields = fields && job.modelled && job.record.status == ST_OK && job.record.list_used == list_size &&
             job.record.attempts == 1 && job.record.flags == 1 && job.output == pack_bits(payload) &&
             job.bound == bound_list(records, 10, 64, list_size);
  }
  check(fields, "list jobs report LIST_USED = L, ATTEMPTS = 1, CRC_OK and the list bound");

  // a flipped CRC bit fails every path, so rank 0 is returned with CRC_OK clear
  Descriptor wrong = desc;
  wrong.list_size = 4;
  wrong.crc_init = 1;
  const DecodeJob failed_crc = decode_job(wrong, 0, pack_bits(frozen), bytes, {}, build);
  check(failed_crc.modelled && failed_crc.record.flags == 0 && failed_crc.output == pack_bits(payload),
        "no passing path returns rank 0 with CRC_OK clear");

  Descriptor plain = desc;
  plain.list_size = 2;
  plain.crc_len = 0;
  plain.k = 512;
  const DecodeJob no_crc = decode_job(plain, 0, pack_bits(frozen), bytes, {}, build);
  std::vector<uint8_t> info;
  for (int position : info_positions(frozen)) info.push_back(codeword[position]);
  check(no_crc.record.flags == 0 && no_crc.output == pack_bits(info), "without a CRC rank 0 is returned");

  Descriptor adaptive = desc;
  adaptive.list_size = 8;
  adaptive.flags = FLAG_ADAPTIVE;
  const DecodeJob first_pass = decode_job(adaptive, 0, pack_bits(frozen), bytes, {}, build);
  check(first_pass.modelled && first_pass.record.list_used == 1 && first_pass.record.attempts == 1 &&
            first_pass.record.flags == 1 && first_pass.bound == bound_l1(records, 10, 64),
        "adaptive job that passes at L = 1");

  // an adaptive job whose first attempt fails the CRC retries at Lmax
  bool retried = false;
  for (uint64_t seed = 1; seed < 400 && !retried; ++seed) {
    Rng noise(seed);
    const std::vector<uint8_t> sent = random_bits(501, noise);
    const std::vector<uint8_t> coded = encode_codeword(attach_crc(sent, 11, 0x621, 0), frozen);
    const std::vector<int8_t> received = quantize(bpsk_awgn(coded, 1.75, 501.0 / 1024, noise), 8.0);
    const std::vector<uint8_t> input(received.begin(), received.end());
    const DecodeJob retry = decode_job(adaptive, 0, pack_bits(frozen), input, {}, build);
    if (retry.record.attempts != 2) continue;
    Descriptor fixed = desc;
    fixed.list_size = 8;
    const DecodeJob list = decode_job(fixed, 0, pack_bits(frozen), input, {}, build);
    const std::vector<uint8_t> first_attempt = decode_l1(front_end(received, 10, 1024, false), records, 10);
    retried = retry.modelled && retry.record.list_used == 8 && retry.record.flags == list.record.flags &&
              retry.output == list.output && retry.bound == bound_l1(records, 10, 64) + bound_list(records, 10, 64, 8) &&
              first_attempt != coded;
  }
  check(retried, "adaptive job that fails at L = 1 retries at Lmax with ATTEMPTS = 2");

  Build small;
  small.n_max_log2 = 12;
  Descriptor wide = desc;
  wide.n_log2 = 11;
  wide.list_size = 4;
  check(validate(wide, true, small) == ST_INVALID, "LIST_SIZE times N above N_MAX");
  wide.list_size = 2;
  check(validate(wide, true, small) == ST_OK, "LIST_SIZE times N at N_MAX");
}

std::vector<int8_t> signed_values(std::initializer_list<int> values) {
  std::vector<int8_t> out;
  for (int value : values) out.push_back(int8_t(value));
  return out;
}

void test_chase_rank() {
  // all LLRs equal: ties go to the lower index
  const std::vector<int8_t> equal(32, 5);
  check(chase_rank(equal, 5, 32, false, 4) == std::vector<int>({0, 1, 2, 3}), "rank of equal LLRs");
  const std::vector<int8_t> punctured_equal = front_end(std::vector<int8_t>(20, -5), 5, 20, true);
  check(chase_rank(punctured_equal, 5, 20, true, 4) == std::vector<int>({12, 13, 14, 15}),
        "rank of equal LLRs skips the punctured zeros");

  // saturated inputs all have magnitude 31
  std::vector<int8_t> wide(32);
  for (int i = 0; i < 32; ++i) wide[i] = int8_t(i % 3 == 0 ? -128 : i % 3 == 1 ? 127 : 40);
  const std::vector<int8_t> saturated = front_end(wide, 5, 32, false);
  check(chase_rank(saturated, 5, 32, false, 6) == std::vector<int>({0, 1, 2, 3, 4, 5}), "rank of saturated LLRs");

  // shortened: positions 24 to 31 hold +31 and take no part
  std::vector<int8_t> input(24);
  for (int i = 0; i < 24; ++i) input[i] = int8_t(10 + i);
  input[0] = -3;
  input[5] = -1;
  input[17] = 2;
  input[23] = 1;
  const std::vector<int8_t> shortened = front_end(input, 5, 24, false);
  check(chase_rank(shortened, 5, 24, false, 4) == std::vector<int>({5, 23, 17, 0}), "rank of a shortened frame");
  check(chase_rank(shortened, 5, 24, false, 1) == std::vector<int>({5}), "rank at T = 1");
  check(chase_rank(shortened, 5, 24, false, 6) == std::vector<int>({5, 23, 17, 0, 1, 2}), "rank at T = 6");

  // punctured: the same input lands on positions 8 to 31
  const std::vector<int8_t> punctured = front_end(input, 5, 24, true);
  check(chase_rank(punctured, 5, 24, true, 4) == std::vector<int>({13, 31, 25, 8}), "rank of a punctured frame");

  // combining sums: 20 - 19 = 1, -5 + 5 = 0, -1 + 0 = 1, 2 + 0 = 2, and the shortened 31 - 30 = 1 is left out
  std::vector<int8_t> channel_input(28, 25);
  channel_input[3] = 20;
  channel_input[7] = -5;
  channel_input[10] = 31;
  channel_input[12] = 2;
  channel_input[20] = -1;
  std::vector<int8_t> stored(32, 0);
  stored[3] = -19;
  stored[7] = 5;
  stored[10] = 31;
  stored[29] = -30;
  const std::vector<int8_t> sums = combine(front_end(channel_input, 5, 28, false), stored);
  check(sums[3] == 1 && sums[7] == 0 && sums[10] == 31 && sums[29] == 1, "combining sums of the rank case");
  check(chase_rank(sums, 5, 28, false, 4) == std::vector<int>({7, 3, 20, 12}), "rank of combining sums");
  check(chase_rank(sums, 5, 28, false, 5) == std::vector<int>({7, 3, 20, 12, 0}), "rank of combining sums at T = 5");

  bool thrown = false;
  try {
    chase_rank(equal, 5, 32, false, 33);
  } catch (const std::invalid_argument&) {
    thrown = true;
  }
  check(thrown, "rank refuses T above E");
}

void test_chase_patterns() {
  // ranked {2, 4, 5} with hard decisions 0, 1, 0 (a zero LLR counts as 0)
  const std::vector<int8_t> channel = signed_values({5, -3, 0, 7, -1, 2, -31, 4});
  const std::vector<int> ranked = chase_rank(channel, 3, 8, false, 3);
  check(ranked == std::vector<int>({2, 4, 5}), "pattern case ranking");
  check(chase_apply(channel, ranked, 0) == signed_values({5, -3, 31, 7, -31, 31, -31, 4}), "pattern 0");
  check(chase_apply(channel, ranked, 1) == signed_values({5, -3, -31, 7, -31, 31, -31, 4}), "pattern 1");
  check(chase_apply(channel, ranked, 2) == signed_values({5, -3, 31, 7, 31, 31, -31, 4}), "pattern 2");
  check(chase_apply(channel, ranked, 5) == signed_values({5, -3, -31, 7, -31, -31, -31, 4}), "pattern 5");
  check(chase_apply(channel, ranked, 7) == signed_values({5, -3, -31, 7, 31, -31, -31, 4}), "pattern 7");
  check(chase_apply(channel, {}, 0) == channel, "pattern with no ranked position");
}

void test_chase_fields() {
  Build build;
  Descriptor desc = crc11_descriptor();
  desc.flags = chase_flags(4, 16);
  check(desc.flags == ((4 << 7) | (15 << 10)) && chase_t(desc) == 4 && chase_p(desc) == 16, "chase flags encoding");
  desc.flags = 0xFC00;
  check(chase_t(desc) == 0 && chase_p(desc) == 64, "CHASE_P of 63 is P = 64");

  Descriptor bad = desc;
  bad.flags = 0xFC00;
  check(validate(bad, true, build) == ST_OK, "CHASE_P ignored with CHASE_T zero");
  bad.flags = chase_flags(6, 64);
  check(validate(bad, true, build) == ST_OK, "T = 6 with P = 64");
  bad.flags = chase_flags(7, 1);
  check(validate(bad, true, build) == ST_INVALID, "CHASE_T above 6");
  bad.flags = chase_flags(2, 5);
  check(validate(bad, true, build) == ST_INVALID, "P above 2^T");
  bad.flags = chase_flags(2, 4);
  check(validate(bad, true, build) == ST_OK, "P of 2^T");
  bad.crc_len = 0;
  check(validate(bad, true, build) == ST_INVALID, "CHASE_T without a CRC");
  bad.flags = 0xFC00;
  check(validate(bad, true, build) == ST_OK, "no CRC needed with CHASE_T zero");
  bad = desc;
  bad.n_log2 = 5;
  bad.k = 2;
  bad.e = 3;
  bad.crc_len = 1;
  bad.crc_poly = 1;
  bad.flags = chase_flags(3, 8);
  check(validate(bad, true, build) == ST_OK, "CHASE_T equal to E");
  bad.flags = chase_flags(4, 1);
  check(validate(bad, true, build) == ST_INVALID, "CHASE_T above E");
  bad = desc;
  bad.flags = chase_flags(1, 1);
  check(validate(bad, false, build) == ST_INVALID, "CHASE_T in an encode descriptor");
  bad.flags = chase_flags(0, 2);
  check(validate(bad, false, build) == ST_INVALID, "CHASE_P in an encode descriptor");
  Build reduced;
  reduced.list_en = false;
  bad = desc;
  bad.flags = chase_flags(4, 16);
  check(validate(bad, true, reduced) == ST_OK, "chase at L = 1 in an SC-only build");

  // record byte 0x09 is a field, the reserved bytes are 0x18 to 0x1F
  Completion record;
  record.chase = CPL_CHASE_RAN | CPL_CHASE_PASSED | 37;
  std::vector<uint8_t> bytes = pack_completion(record);
  const Completion back = unpack_completion(bytes);
  check(bytes[0x09] == 0xE5 && back.chase == 0xE5 && back.reserved_zero, "completion CHASE byte");
  bytes[0x18] = 1;
  check(!unpack_completion(bytes).reserved_zero, "completion reserved byte 0x18");
  bytes[0x18] = 0;
  bytes[0x1F] = 0x80;
  check(!unpack_completion(bytes).reserved_zero, "completion reserved byte 0x1F");
  bytes[0x1F] = 0;
  const CplRecord image = record_from_image(bytes.data());
  check(image.c.chase == 0xE5 && image.reserved_zero, "record image CHASE byte");
  bytes[0x19] = 2;
  check(!record_from_image(bytes.data()).reserved_zero, "record image reserved byte 0x19");

  record.status = ST_OK;
  record.attempts = 5;
  record.list_used = 4;
  const Completion aborted = failed_record(record, ST_ABORTED, WriteBack::not_started, true);
  check(aborted.chase == CPL_CHASE_RAN && aborted.attempts == 5, "failed record during patterns keeps RAN alone");
  check(failed_record(record, ST_DMA_ERROR, WriteBack::not_started, false).chase == 0,
        "failed record before any attempt clears CHASE");
}

struct ChaseFrame {
  std::vector<uint8_t> sent;
  std::vector<uint8_t> input;
  std::vector<int8_t> channel;
};

ChaseFrame chase_frame(const std::vector<uint8_t>& frozen, int payload_len, double ebn0, uint64_t seed) {
  ChaseFrame frame;
  Rng noise(seed);
  frame.sent = random_bits(payload_len, noise);
  const std::vector<uint8_t> coded = encode_codeword(attach_crc(frame.sent, 11, 0x621, 0), frozen);
  const int length = int(frozen.size());
  const std::vector<int8_t> received =
      quantize(bpsk_awgn(coded, ebn0, double(payload_len) / length, noise), 8.0);
  frame.input.assign(received.begin(), received.end());
  frame.channel = front_end(received, 10, length, false);
  return frame;
}

// the attempt sequence rebuilt from its steps: decode, select and the CRC of each pattern in order
void test_chase_jobs() {
  Build build;
  Descriptor desc = crc11_descriptor();
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.0);
  const std::vector<uint8_t> records = compile_profile(frozen);
  const std::vector<int> positions = info_positions(frozen);
  const uint64_t single = bound_l1(records, 10, 64);
  const uint64_t list4 = bound_list(records, 10, 64, 4);
  auto payload_of = [&](const std::vector<uint8_t>& codeword) {
    std::vector<uint8_t> payload;
    for (int j = 0; j < 501; ++j) payload.push_back(codeword[positions[j]]);
    return payload;
  };
  auto passes = [&](const std::vector<uint8_t>& codeword) {
    std::vector<uint8_t> info;
    for (int position : positions) info.push_back(codeword[position]);
    return attach_crc(payload_of(codeword), 11, 0x621, 0) == info;
  };

  // a frame that decodes at L = 1 runs no pattern
  Descriptor chase = desc;
  chase.flags = chase_flags(4, 16);
  const ChaseFrame clean = chase_frame(frozen, 501, 6.0, 3);
  const DecodeJob plain = decode_job(chase, 0, pack_bits(frozen), clean.input, {}, build);
  check(plain.record.flags == CPL_CRC_OK && plain.record.chase == 0 && plain.record.attempts == 1 &&
            plain.passing_pattern == -1 && plain.attempt_bounds == std::vector<uint64_t>({single}) &&
            plain.output == pack_bits(clean.sent),
        "chase job whose regular attempt passes runs no pattern");

  // L = 1: pattern k passes after k failing patterns
  int found_late = 0;
  int found_none = 0;
  bool sequence_ok = true;
  for (uint64_t seed = 1; seed < 3000 && (found_late == 0 || found_none == 0); ++seed) {
    const ChaseFrame frame = chase_frame(frozen, 501, 2.25, seed);
    const std::vector<uint8_t> regular = decode_l1(frame.channel, records, 10);
    if (passes(regular)) continue;
    const std::vector<int> ranked = chase_rank(frame.channel, 10, 1024, false, 4);
    int first = -1;
    for (int j = 0; j < 16 && first < 0; ++j) {
      if (passes(decode_l1(chase_apply(frame.channel, ranked, j), records, 10))) first = j;
    }
    const DecodeJob job = decode_job(chase, 0, pack_bits(frozen), frame.input, {}, build);
    const int attempts = first < 0 ? 17 : first + 2;
    const std::vector<uint8_t> chosen =
        first < 0 ? regular : decode_l1(chase_apply(frame.channel, ranked, first), records, 10);
    const uint8_t byte = first < 0 ? CPL_CHASE_RAN : uint8_t(CPL_CHASE_RAN | CPL_CHASE_PASSED | first);
    sequence_ok = sequence_ok && job.record.status == ST_OK && job.record.attempts == attempts &&
                  job.record.list_used == 1 && job.record.chase == byte && job.passing_pattern == first &&
                  job.record.flags == (first < 0 ? 0 : CPL_CRC_OK) && job.output == pack_bits(payload_of(chosen)) &&
                  job.attempt_bounds == std::vector<uint64_t>(attempts, single) && job.bound == attempts * single;
    if (first > 0) ++found_late;
    if (first < 0) ++found_none;
  }
  check(found_late > 0 && found_none > 0 && sequence_ok,
        "chase at L = 1: ATTEMPTS, CHASE, CRC_OK, output and bounds of pattern k passing and of none passing");

  // OUT_CODEWORD of a job whose patterns all fail is the regular attempt's codeword
  Descriptor codeword_out = chase;
  codeword_out.flags = uint16_t(FLAG_OUT_CODEWORD | chase_flags(4, 2));
  bool none_codeword = false;
  for (uint64_t seed = 1; seed < 3000 && !none_codeword; ++seed) {
    const ChaseFrame frame = chase_frame(frozen, 501, 1.5, seed);
    const std::vector<uint8_t> regular = decode_l1(frame.channel, records, 10);
    const DecodeJob job = decode_job(codeword_out, 0, pack_bits(frozen), frame.input, {}, build);
    if (job.record.chase != CPL_CHASE_RAN) continue;
    none_codeword = job.record.attempts == 3 && job.output == pack_bits(regular) && job.codeword == regular &&
                    job.record.flags == 0;
  }
  check(none_codeword, "chase with no passing pattern writes the regular codeword");

  // L = 4 and the adaptive order: L = 1, Lmax, then patterns at Lmax
  Descriptor listed = desc;
  listed.list_size = 4;
  listed.flags = chase_flags(3, 8);
  Descriptor adaptive = listed;
  adaptive.flags |= FLAG_ADAPTIVE;
  auto list_pick = [&](const std::vector<int8_t>& channel, bool& ok) {
    const ListResult list = decode_list(channel, records, 10, 4);
    for (const auto& codeword : list.codewords) {
      if (passes(codeword)) {
        ok = true;
        return codeword;
      }
    }
    ok = false;
    return list.codewords[0];
  };
  bool list_found = false;
  bool list_ok = true;
  bool adaptive_ok = true;
  for (uint64_t seed = 1; seed < 3000 && !list_found; ++seed) {
    const ChaseFrame frame = chase_frame(frozen, 501, 1.75, seed);
    bool regular_ok = false;
    const std::vector<uint8_t> regular = list_pick(frame.channel, regular_ok);
    if (regular_ok) continue;
    const std::vector<int> ranked = chase_rank(frame.channel, 10, 1024, false, 3);
    int first = -1;
    std::vector<uint8_t> chosen = regular;
    for (int j = 0; j < 8 && first < 0; ++j) {
      bool ok = false;
      const std::vector<uint8_t> pattern = list_pick(chase_apply(frame.channel, ranked, j), ok);
      if (ok) {
        first = j;
        chosen = pattern;
      }
    }
    const int patterns = first < 0 ? 8 : first + 1;
    const DecodeJob job = decode_job(listed, 0, pack_bits(frozen), frame.input, {}, build);
    list_ok = list_ok && job.record.attempts == 1 + patterns && job.record.list_used == 4 &&
              job.passing_pattern == first && job.output == pack_bits(payload_of(chosen)) &&
              job.attempt_bounds == std::vector<uint64_t>(1 + patterns, list4);
    const DecodeJob retry = decode_job(adaptive, 0, pack_bits(frozen), frame.input, {}, build);
    const bool first_fails = !passes(decode_l1(frame.channel, records, 10));
    std::vector<uint64_t> bounds = {single, list4};
    bounds.insert(bounds.end(), patterns, list4);
    adaptive_ok = adaptive_ok && first_fails && retry.record.attempts == 2 + patterns &&
                  retry.record.list_used == 4 && retry.record.chase == job.record.chase &&
                  retry.record.flags == job.record.flags && retry.output == job.output &&
                  retry.attempt_bounds == bounds;
    list_found = first > 0;
  }
  check(list_found && list_ok, "chase at L = 4: patterns at L after the regular attempt");
  check(list_found && adaptive_ok, "adaptive chase: L = 1, Lmax, then patterns at Lmax");

  // DR-30: with CHASE_T zero a job is decoded as before, whatever CHASE_P holds
  bool unchanged = true;
  for (uint64_t seed = 1; seed < 40; ++seed) {
    const ChaseFrame frame = chase_frame(frozen, 501, 2.0, seed);
    for (int list_size : {1, 4}) {
      Descriptor off = desc;
      off.list_size = uint8_t(list_size);
      const DecodeJob reference = decode_job(off, 0, pack_bits(frozen), frame.input, {}, build);
      off.flags = 0xFC00;
      const DecodeJob ignored = decode_job(off, 0, pack_bits(frozen), frame.input, {}, build);
      unchanged = unchanged && ignored.output == reference.output && ignored.record.flags == reference.record.flags &&
                  ignored.record.attempts == 1 && ignored.record.chase == 0 && ignored.bound == reference.bound &&
                  ignored.attempt_bounds.size() == 1;
    }
  }
  check(unchanged, "CHASE_T zero leaves the record and output as without Chase");
}

std::vector<uint8_t> bit_string(const std::string& text) {
  std::vector<uint8_t> bits;
  if (text == "-") return bits;
  for (char c : text) bits.push_back(c == '1');
  return bits;
}

// cases and expected bits computed with galois by gf2_reference.py
void test_gf2_cases(const char* path) {
  std::ifstream in(path ? path : "");
  int cases = 0;
  int wrong = 0;
  int not_systematic = 0;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    int n, e, puncture, crc_len, systematic;
    uint64_t poly, init;
    std::string frozen, payload, expected;
    if (!(fields >> n >> e >> puncture >> crc_len >> poly >> init >> frozen >> payload >> expected >> systematic)) {
      ++wrong;
      continue;
    }
    ++cases;
    const std::vector<uint8_t> bits = encode(bit_string(payload), bit_string(frozen), crc_len, uint32_t(poly),
                                             uint32_t(init), e, puncture != 0);
    if (bits != bit_string(expected)) {
      ++wrong;
      std::printf("  galois case %d: n=%d e=%d puncture=%d crc_len=%d differs\n", cases, n, e, puncture, crc_len);
    }
    not_systematic += systematic ? 0 : 1;
  }
  check(cases > 0, "galois reference cases read");
  check(wrong == 0, "encoder equals the galois reference (" + std::to_string(cases) + " cases)");
  check(not_systematic == 0, "galois reference finds x_A equal to the information bits");
}

// combining flags, failed records, record responses after a failure and the full-ring cause
void test_record_rules() {
  Build build;
  Descriptor desc;
  desc.n_log2 = 5;
  desc.k = 16;
  desc.e = 32;
  desc.crc_len = 6;
  desc.crc_poly = 0x21;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(5, 16, 2.0);
  Rng rng(23);
  const std::vector<uint8_t> payload = random_bits(10, rng);
  const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, 6, 0x21, 0), frozen);
  const std::vector<int8_t> llrs = noiseless_llrs(codeword, 9);
  const std::vector<uint8_t> input(llrs.begin(), llrs.end());
  const DecodeJob plain = decode_job(desc, 0, pack_bits(frozen), input, {}, build);
  check(plain.record.status == ST_OK && plain.record.flags == CPL_CRC_OK, "plain job flags CRC_OK only");

  desc.flags = FLAG_COMBINE;
  const DecodeJob combined = decode_job(desc, 0, pack_bits(frozen), input, std::vector<uint8_t>(32, 0), build);
  check(combined.record.status == ST_OK && combined.record.flags == (CPL_CRC_OK | CPL_COMB_WRITTEN),
        "combining job flags CRC_OK and COMB_WRITTEN");

  const Completion written = failed_record(combined.record, ST_DMA_ERROR, WriteBack::completed, true);
  check(written.status == ST_DMA_ERROR && written.flags == CPL_COMB_WRITTEN && written.attempts == 1,
        "result write failure keeps COMB_WRITTEN and the attempts");
  const Completion untouched = failed_record(combined.record, ST_DMA_ERROR, WriteBack::not_started, false);
  check(untouched.flags == 0 && untouched.attempts == 0 && untouched.list_used == 0,
        "input read failure clears both flags and the attempts");
  const Completion undefined = failed_record(combined.record, ST_DMA_ERROR, WriteBack::failed, false);
  check(undefined.flags == CPL_COMB_UNDEFINED, "write-back failure sets COMB_UNDEFINED alone");

  // CPL_PROD = 10, responses OKAY, SLVERR, OKAY, OKAY
  const std::vector<uint8_t> responses = {0, 2, 0, 0};
  const CplResponses cleared = count_responses(10, responses, false);
  check(cleared.prod == 11 && cleared.counted == 1 && cleared.failed && !cleared.halt,
        "responses after a failure count nothing with CPL_EN clear");
  const CplResponses set = count_responses(10, responses, true);
  check(set.prod == 11 && set.counted == 1 && set.failed && set.halt,
        "responses after a failure count nothing with CPL_EN set");
  const CplResponses clean = count_responses(11, {0, 0, 0}, true);
  check(clean.prod == 14 && !clean.failed, "records written again count in order");

  // COALESCE_COUNT 64 on a ring of 16 with no timeout
  CoalesceState state;
  state.waiting = 14;
  state.oldest_cycle = 100;
  check(!cpl_cause(state, 1, 500, 64, 0, 14, 0, 16), "fifteen of sixteen records hold the cause back");
  check(cpl_cause(state, 2, 500, 64, 0, 14, 0, 16), "a full ring sets the cause");
  check(cpl_cause(state, 0, 500, 64, 0, 16, 0, 16), "a ring that stays full keeps setting the cause");
  state.waiting = 0;
  check(!cpl_cause(state, 0, 500, 64, 0, 16, 0, 16), "no cause with no record waiting");
  state.waiting = 3;
  check(cpl_cause(state, 0, 110, 64, 10, 3, 0, 16) && !cpl_cause(state, 0, 109, 64, 10, 3, 0, 16),
        "the timeout counts from the oldest record");
  check(cpl_cause(state, 0, 100, 1, 0, 3, 0, 16) && cpl_cause(state, 0, 100, 0, 0, 3, 0, 16),
        "a count of 0 or 1 signals every record");
}

// a list decoder written from the leaf rules alone, each path a whole copy of its history
class PlainList {
 public:
  PlainList(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n, int list_size)
      : records_(records), n_(n), list_size_(list_size) {
    Path first;
    first.alpha.resize(n + 1);
    first.left.resize(n + 1);
    first.beta.resize(n + 1);
    first.alpha[n].assign(channel.begin(), channel.end());
    paths_.push_back(first);
  }

  ListResult run() {
    node(n_, -1);
    if (next_ != records_.size()) throw std::runtime_error("plain list: records left over");
    std::vector<int> order(paths_.size());
    for (size_t p = 0; p < order.size(); ++p) order[p] = int(p);
    std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return paths_[a].metric < paths_[b].metric; });
    ListResult result;
    result.paths = int(paths_.size());
    for (int p : order) {
      result.codewords.push_back(paths_[p].beta[n_]);
      result.metrics.push_back(paths_[p].metric);
    }
    return result;
  }

 private:
  struct Path {
    uint32_t metric = 0;
    std::vector<std::vector<int>> alpha;
    std::vector<std::vector<uint8_t>> left;
    std::vector<std::vector<uint8_t>> beta;
    std::vector<int> ranked;
  };

  static int sign_min(int a, int b) {
    const int magnitude = std::min(std::abs(a), std::abs(b));
    return (a < 0) == (b < 0) ? magnitude : -magnitude;
  }

  static int clamp127(int value) { return value > 127 ? 127 : value < -127 ? -127 : value; }

  static uint32_t add(uint32_t metric, uint64_t penalty) {
    return uint32_t(std::min<uint64_t>(65535, metric + penalty));
  }

  static uint64_t penalty(const std::vector<int>& alpha, const std::vector<uint8_t>& beta) {
    uint64_t sum = 0;
    for (size_t i = 0; i < alpha.size(); ++i) {
      if (beta[i] != (alpha[i] < 0 ? 1 : 0)) sum += std::abs(alpha[i]);
    }
    return sum;
  }

  // candidate 2p + b, where b = 1 is the path changed by the leaf rule
  void fork(const std::vector<Path>& changed) {
    std::vector<std::pair<uint32_t, int>> keys;
    for (size_t p = 0; p < paths_.size(); ++p) {
      keys.push_back({paths_[p].metric, int(2 * p)});
      keys.push_back({changed[p].metric, int(2 * p + 1)});
    }
    std::sort(keys.begin(), keys.end());
    keys.resize(std::min<size_t>(list_size_, keys.size()));
    std::vector<Path> next;
    for (const auto& key : keys) next.push_back((key.second & 1) ? changed[key.second / 2] : paths_[key.second / 2]);
    paths_.swap(next);
  }

  void node(int stage, int forced) {
    if (forced < 0 && next_ >= records_.size()) throw std::runtime_error("plain list: records end early");
    const int kind = forced >= 0 ? forced : records_[next_++];
    const size_t length = size_t(1) << stage;
    const size_t half = length / 2;
    if (kind == REC_INTERNAL || kind == REC_REPSPC) {
      for (Path& path : paths_) {
        path.alpha[stage - 1].resize(half);
        for (size_t i = 0; i < half; ++i) path.alpha[stage - 1][i] = sign_min(path.alpha[stage][i], path.alpha[stage][i + half]);
      }
      node(stage - 1, kind == REC_REPSPC ? REC_REP : -1);
      for (Path& path : paths_) {
        path.left[stage - 1] = path.beta[stage - 1];
        for (size_t i = 0; i < half; ++i) {
          const int a = path.alpha[stage][i];
          const int b = path.alpha[stage][i + half];
          path.alpha[stage - 1][i] = clamp127(path.left[stage - 1][i] ? b - a : b + a);
        }
      }
      node(stage - 1, kind == REC_REPSPC ? REC_SPC : -1);
      for (Path& path : paths_) {
        std::vector<uint8_t>& beta = path.beta[stage];
        beta.resize(length);
        for (size_t i = 0; i < half; ++i) {
          beta[i] = path.left[stage - 1][i] ^ path.beta[stage - 1][i];
          beta[i + half] = path.beta[stage - 1][i];
        }
      }
      return;
    }
    if (kind == REC_RATE0) {
      for (Path& path : paths_) {
        path.beta[stage].assign(length, 0);
        path.metric = add(path.metric, penalty(path.alpha[stage], path.beta[stage]));
      }
      return;
    }
    if (kind == REC_REP || kind == REC_LEAF_IF) {
      std::vector<Path> changed = paths_;
      for (size_t p = 0; p < paths_.size(); ++p) {
        if (kind == REC_REP) {
          paths_[p].beta[stage].assign(length, 0);
          changed[p].beta[stage].assign(length, 1);
        } else {
          paths_[p].beta[stage] = {0, 0};
          changed[p].beta[stage] = {1, 0};
        }
        paths_[p].metric = add(paths_[p].metric, penalty(paths_[p].alpha[stage], paths_[p].beta[stage]));
        changed[p].metric = add(changed[p].metric, penalty(changed[p].alpha[stage], changed[p].beta[stage]));
      }
      fork(changed);
      return;
    }
    if (kind != REC_RATE1 && kind != REC_SPC) throw std::runtime_error("plain list: unknown record");

    // rate-1 and SPC: positions by (magnitude, index) on the path's own alpha
    const size_t taking = kind == REC_RATE1 ? std::min<size_t>(list_size_ - 1, length)
                                            : std::min<size_t>(list_size_, length);
    for (Path& path : paths_) {
      const std::vector<int>& alpha = path.alpha[stage];
      path.beta[stage].resize(length);
      for (size_t i = 0; i < length; ++i) path.beta[stage][i] = alpha[i] < 0 ? 1 : 0;
      std::vector<std::pair<int, int>> keys;
      for (size_t i = 0; i < length; ++i) keys.push_back({std::abs(alpha[i]), int(i)});
      std::sort(keys.begin(), keys.end());
      path.ranked.clear();
      for (size_t t = 0; t < taking; ++t) path.ranked.push_back(keys[t].second);
      if (kind == REC_SPC) {
        int parity = 0;
        for (uint8_t bit : path.beta[stage]) parity ^= bit;
        if (parity) {
          path.beta[stage][path.ranked[0]] ^= 1;
          path.metric = add(path.metric, std::abs(alpha[path.ranked[0]]));
        }
      }
    }
    for (size_t t = kind == REC_SPC ? 1 : 0; t < taking; ++t) {
      std::vector<Path> changed = paths_;
      for (Path& path : changed) {
        const std::vector<int>& alpha = path.alpha[stage];
        const int q = path.ranked[t];
        uint64_t added = std::abs(alpha[q]);
        path.beta[stage][q] ^= 1;
        if (kind == REC_SPC) {
          const int q0 = path.ranked[0];
          const bool inverted = path.beta[stage][q0] != (alpha[q0] < 0 ? 1 : 0);
          added = inverted ? added - std::abs(alpha[q0]) : added + std::abs(alpha[q0]);
          path.beta[stage][q0] ^= 1;
        }
        path.metric = add(path.metric, added);
      }
      fork(changed);
    }
  }

  const std::vector<uint8_t>& records_;
  size_t next_ = 0;
  int n_;
  int list_size_;
  std::vector<Path> paths_;
};

std::vector<uint8_t> with_flips(std::vector<uint8_t> bits, const std::vector<int>& positions) {
  for (int position : positions) bits.at(position) ^= 1;
  return bits;
}

std::vector<uint8_t> hard_bits(const std::vector<int8_t>& channel) {
  std::vector<uint8_t> bits;
  for (int8_t value : channel) bits.push_back(value < 0 ? 1 : 0);
  return bits;
}

void test_list32_cycles() {
  check(cand_cycles(2) == 4 && cand_cycles(8) == 4 && cand_cycles(16) == 6 && cand_cycles(32) == 6,
        "candidate step of 4 cycles up to L = 8 and 6 at 16 and 32");
  check(copy_cycles(2) == 0 && copy_cycles(8) == 0 && copy_cycles(16) == 4 && copy_cycles(32) == 4,
        "row copy of 4 cycles at L = 16 and 32 only");
  check(list_steps(REC_RATE1, 32, 32) == 31 && list_steps(REC_RATE1, 1024, 32) == 31 &&
            list_steps(REC_RATE1, 8, 32) == 8 && list_steps(REC_RATE1, 32, 16) == 15 &&
            list_steps(REC_SPC, 32, 32) == 31 && list_steps(REC_SPC, 1024, 32) == 31 &&
            list_steps(REC_SPC, 16, 32) == 15 && list_steps(REC_SPC, 8, 16) == 7 && list_steps(REC_REP, 1024, 32) == 1 &&
            list_steps(REC_LEAF_IF, 2, 16) == 1 && list_steps(REC_RATE0, 64, 32) == 0,
        "candidate steps per leaf at L = 16 and 32");
  check(list_phase_cycles(REC_RATE1, 32, 32) == 12 + 31 * 6 + 4 && list_phase_cycles(REC_SPC, 1024, 32) == 202 &&
            list_phase_cycles(REC_REP, 64, 16) == 12 + 6 + 4 && list_phase_cycles(REC_RATE1, 64, 8) == 12 + 7 * 4 &&
            list_phase_cycles(REC_RATE0, 64, 32) == 0,
        "list phase of RES_LAT, the steps and the copy");

  check(bound_list({2}, 5, 64, 32) == 1 + 12 + 31 * 6 + 4, "list bound N=32 rate-1 root at L = 32 (203)");
  check(bound_list({4}, 5, 64, 32) == 1 + 12 + 31 * 6 + 4, "list bound N=32 SPC root at L = 32 (203)");
  check(bound_list({4}, 10, 64, 32) == 8 + 12 + 31 * 6 + 4, "list bound N=1024 SPC root at L = 32 (210)");
  check(bound_list({2}, 11, 64, 16) == 16 + 12 + 15 * 6 + 4, "list bound N=2048 rate-1 root at L = 16 (122)");
  check(bound_list({3}, 5, 64, 16) == 1 + 12 + 6 + 4, "list bound N=32 REP root at L = 16 (23)");
  check(bound_list({6}, 1, 64, 32) == 1 + 12 + 6 + 4, "list bound leaf IF root at L = 32 (23)");
  check(bound_list({1}, 10, 64, 32) == 8, "list bound rate-0 root at L = 32");
  check(bound_list({2}, 7, 16, 32) == 4 + 12 + 31 * 6 + 4, "list bound N=128 rate-1 root at L = 32, 16 lanes");

  // the every-leaf tree: REP-SPC forks to 16 paths, the IF leaf to 32, the rate-1 and SPC of 8 run 8 and 7 steps
  const std::vector<uint8_t> tree32 = compile_profile(mask_from(every_leaf_32));
  check(bound_list(tree32, 5, 64, 32) == 550, "list bound every-leaf 32, L = 32, 64 lanes");
  check(bound_list(tree32, 5, 64, 16) == 438, "list bound every-leaf 32, L = 16, 64 lanes");
  check(decode_list(std::vector<int8_t>(32, 5), tree32, 5, 32).paths == 32, "every-leaf 32 ends with 32 paths");
  check(decode_list(std::vector<int8_t>(32, 5), tree32, 5, 16).paths == 16, "every-leaf 32 ends with 16 paths");
}

// q_t = t: four zero-magnitude positions, position 4 of magnitude 1, then magnitude 31
void test_list32_rate1_root() {
  const std::vector<uint8_t> records = {REC_RATE1};
  std::vector<int8_t> channel(32);
  for (int i = 5; i < 32; ++i) channel[i] = int8_t(i % 3 == 0 ? -31 : 31);
  channel[4] = -1;
  const std::vector<uint8_t> hard = hard_bits(channel);

  // the four free steps give 16 paths of metric 0, path i inverting q_(3-j) for bit j of i; at L = 32 step 4
  // keeps both candidates of every path, b = 0 ranked first, and the 26 steps after it keep b = 0 alone
  std::vector<std::vector<uint8_t>> expected32;
  std::vector<uint32_t> metrics32;
  std::vector<std::vector<uint8_t>> expected16;
  for (int flip4 = 0; flip4 < 2; ++flip4) {
    for (int i = 0; i < 16; ++i) {
      std::vector<int> positions;
      for (int j = 0; j < 4; ++j) {
        if ((i >> j) & 1) positions.push_back(3 - j);
      }
      if (flip4) positions.push_back(4);
      expected32.push_back(with_flips(hard, positions));
      metrics32.push_back(uint32_t(flip4));
      if (!flip4) expected16.push_back(with_flips(hard, positions));
    }
  }
  const ListResult l32 = decode_list(channel, records, 5, 32);
  check(l32.paths == 32 && l32.codewords == expected32 && l32.metrics == metrics32,
        "rate-1 root N=32 at L = 32: 31 candidate steps");
  const ListResult l16 = decode_list(channel, records, 5, 16);
  check(l16.paths == 16 && l16.codewords == expected16 && l16.metrics == std::vector<uint32_t>(16, 0),
        "rate-1 root N=32 at L = 16: 15 candidate steps");
}

// q_0 to q_4 of magnitude 0, q_5 of magnitude 1, the rest 31; every step inverts q_0 with q_t
void test_list32_spc_root() {
  std::vector<int8_t> channel(32);
  for (int i = 6; i < 32; ++i) channel[i] = int8_t(i % 5 == 0 ? -31 : 31);
  channel[5] = 1;
  const std::vector<uint8_t> hard = hard_bits(channel);
  int parity = 0;
  for (uint8_t bit : hard) parity ^= bit;
  check(parity == 1, "SPC case has odd parity, so q_0 is inverted before the steps");

  // steps 1 to 4 cost nothing, step 5 costs 1 and keeps both candidates, steps 6 to 31 keep b = 0
  std::vector<std::vector<uint8_t>> expected;
  std::vector<uint32_t> metrics;
  std::vector<std::vector<uint8_t>> expected16;
  for (int flip5 = 0; flip5 < 2; ++flip5) {
    for (int i = 0; i < 16; ++i) {
      std::vector<int> positions;
      int inversions_of_q0 = 1;
      for (int j = 0; j < 4; ++j) {
        if ((i >> j) & 1) {
          positions.push_back(4 - j);
          ++inversions_of_q0;
        }
      }
      if (flip5) {
        positions.push_back(5);
        ++inversions_of_q0;
      }
      if (inversions_of_q0 & 1) positions.push_back(0);
      expected.push_back(with_flips(hard, positions));
      metrics.push_back(uint32_t(flip5));
      if (!flip5) expected16.push_back(with_flips(hard, positions));
    }
  }
  const ListResult root = decode_list(channel, {REC_SPC}, 5, 32);
  check(root.paths == 32 && root.codewords == expected && root.metrics == metrics,
        "SPC root N=32 at L = 32: 31 candidate steps over 32 positions");
  const ListResult l16 = decode_list(channel, {REC_SPC}, 5, 16);
  check(l16.paths == 16 && l16.codewords == expected16 && l16.metrics == std::vector<uint32_t>(16, 0),
        "SPC root N=32 at L = 16: 15 candidate steps");
  bool even = true;
  for (const auto& codeword : root.codewords) {
    int ones = 0;
    for (uint8_t bit : codeword) ones += bit;
    even = even && ones % 2 == 0;
  }
  check(even, "every SPC path at L = 32 has even parity");

  // SPC of 64 at the root: positions 32 to 63 never take part
  std::vector<int8_t> wide(channel);
  for (int i = 32; i < 64; ++i) wide.push_back(int8_t(i % 2 ? 31 : -31));
  const std::vector<uint8_t> wide_hard = hard_bits(wide);
  int wide_parity = 0;
  for (uint8_t bit : wide_hard) wide_parity ^= bit;
  std::vector<std::vector<uint8_t>> wide_expected;
  for (const auto& codeword : expected) {
    std::vector<uint8_t> bits(codeword);
    if (!wide_parity) bits[0] ^= 1;
    bits.insert(bits.end(), wide_hard.begin() + 32, wide_hard.end());
    wide_expected.push_back(bits);
  }
  const ListResult root64 = decode_list(wide, {REC_SPC}, 6, 32);
  check(root64.codewords == wide_expected && root64.metrics == metrics, "SPC root N=64 at L = 32: q_0 to q_31 only");

  // SPC of 32 as the right child: a zero left half gives alpha f = 0 on the rate-0 child and g = b on the SPC
  std::vector<int8_t> right_child(32, 0);
  right_child.insert(right_child.end(), channel.begin(), channel.end());
  std::vector<std::vector<uint8_t>> child_expected;
  for (const auto& codeword : expected) {
    std::vector<uint8_t> bits(codeword);
    bits.insert(bits.end(), codeword.begin(), codeword.end());
    child_expected.push_back(bits);
  }
  const std::vector<uint8_t> child_records = compile_profile(mask_from(
      "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF FIIIIIIIIIIIIIIIIIIIIIIIIIIIIIII"));
  check(child_records == std::vector<uint8_t>({0, 1, 4}), "records rate-0 then SPC of 32");
  const ListResult child = decode_list(right_child, child_records, 6, 32);
  check(child.codewords == child_expected && child.metrics == metrics, "SPC of 32 as a right child at L = 32");
}

// DR-37: the IF leaf at [0, 1] ranks u0 = 1 first (0 against 3), the trailing rate-0 leaf adds 13 to it and 7 to
// u0 = 0, so u0 = 0 is selected with 10 against 13
void test_list32_trailing_rate0() {
  std::vector<uint8_t> frozen(32, 1);
  frozen[0] = 0;
  const std::vector<uint8_t> records = compile_profile(frozen);
  check(records == std::vector<uint8_t>({0, 0, 0, 0, 6, 1, 1, 1, 1}), "records N=32 K=1 with u0 free");
  std::vector<int8_t> channel(32, 31);
  channel[0] = 3;
  channel[16] = -10;
  std::vector<uint8_t> first(32, 0);
  first[0] = 1;
  check(decode_l1(channel, records, 5) == first, "DR-37 frame at L = 1 decides u0 = 1");
  for (int list_size : {2, 8, 16, 32}) {
    const ListResult result = decode_list(channel, records, 5, list_size);
    check(result.paths == 2 && result.codewords == std::vector<std::vector<uint8_t>>({std::vector<uint8_t>(32, 0), first}) &&
              result.metrics == std::vector<uint32_t>({10, 13}),
          "DR-37 trailing rate-0 reverses the order at L = " + std::to_string(list_size));

    Descriptor desc;
    desc.n_log2 = 5;
    desc.k = 1;
    desc.e = 32;
    desc.list_size = uint8_t(list_size);
    const DecodeJob job =
        decode_job(desc, 0, pack_bits(frozen), std::vector<uint8_t>(channel.begin(), channel.end()), {}, Build());
    check(job.record.status == ST_OK && job.output == std::vector<uint8_t>({0}) && job.record.flags == 0 &&
              job.record.list_used == list_size && job.record.attempts == 1,
          "DR-37 job returns u0 = 0 at L = " + std::to_string(list_size));
  }

  // mirrored: the leaf ranks u0 = 0 first (0 against 3), the trailing leaf adds 13 to it and nothing to u0 = 1
  channel[0] = -10;
  channel[16] = -3;
  check(decode_l1(channel, records, 5) == std::vector<uint8_t>(32, 0), "mirrored DR-37 frame at L = 1 decides u0 = 0");
  for (int list_size : {2, 32}) {
    const ListResult result = decode_list(channel, records, 5, list_size);
    check(result.codewords == std::vector<std::vector<uint8_t>>({first, std::vector<uint8_t>(32, 0)}) &&
              result.metrics == std::vector<uint32_t>({3, 13}),
          "mirrored DR-37 returns u0 = 1 at L = " + std::to_string(list_size));
  }
}

// every LLR saturated: the rate-0 half costs 992 on every path and leaves zero alpha on the rate-1 half, so
// survivor i of each of the 31 steps is candidate i and path i inverts q_(30-j) for bit j of i
void test_list32_ties() {
  const std::vector<uint8_t> records = compile_profile(mask_from(
      "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF IIIIIIIIIIIIIIIIIIIIIIIIIIIIIIII"));
  std::vector<int8_t> channel(64, 31);
  for (int i = 0; i < 32; ++i) channel[i] = -31;
  for (int list_size : {16, 32}) {
    const int steps = list_size - 1;
    const int bits = list_size == 32 ? 5 : 4;
    std::vector<std::vector<uint8_t>> expected;
    for (int i = 0; i < list_size; ++i) {
      std::vector<uint8_t> half(32, 0);
      for (int j = 0; j < bits; ++j) half[steps - 1 - j] = (i >> j) & 1;
      std::vector<uint8_t> codeword(half);
      codeword.insert(codeword.end(), half.begin(), half.end());
      expected.push_back(codeword);
    }
    const ListResult result = decode_list(channel, records, 6, list_size);
    check(result.codewords == expected && result.metrics == std::vector<uint32_t>(list_size, 992),
          "saturated channel ties at L = " + std::to_string(list_size));
  }

  std::vector<int> identity(32);
  std::iota(identity.begin(), identity.end(), 0);
  check(list_survivors(std::vector<uint32_t>(16, 65535), std::vector<uint32_t>(16, 65535), 32) == identity,
        "32 saturated candidates survive by index");
  std::vector<int> odd;
  for (int c = 1; c < 64; c += 2) odd.push_back(c);
  check(list_survivors(std::vector<uint32_t>(32, 5), std::vector<uint32_t>(32, 4), 32) == odd,
        "64 candidates at L = 32: the 32 lower b = 1 candidates survive");
  std::vector<int> split;
  for (int c = 1; c < 32; c += 2) split.push_back(c);
  for (int c = 0; c < 32; c += 2) split.push_back(c);
  check(list_survivors(std::vector<uint32_t>(16, 5), std::vector<uint32_t>(16, 4), 32) == split,
        "32 candidates of 16 paths all survive at L = 32, by metric then index");

  // metric (31 - p) / 2: pairs of equal metrics, the lower index first
  std::vector<uint32_t> metrics;
  for (int p = 0; p < 32; ++p) metrics.push_back(uint32_t((31 - p) / 2));
  std::vector<int> order;
  for (int metric = 0; metric < 16; ++metric) {
    order.push_back(30 - 2 * metric);
    order.push_back(31 - 2 * metric);
  }
  check(rank_paths(metrics) == order, "32 paths ranked by metric, then index");
}

void test_list32_reference() {
  Rng rng(3232);
  int frames = 0;
  int differ = 0;
  std::string error;
  for (int trial = 0; trial < 240 && error.empty(); ++trial) {
    const int n = 5 + rng.below(6);
    const int length = 1 << n;
    const std::vector<uint8_t> frozen =
        trial % 3 == 0 ? frozen_bhattacharyya(n, 1 + rng.below(length), 2.0) : random_mask(length, rng);
    const std::vector<uint8_t> codeword = random_codeword(frozen, rng);
    const int noise = int(rng.below(40));
    std::vector<int8_t> channel(length);
    for (int i = 0; i < length; ++i) {
      const int value = (codeword[i] ? -12 : 12) + int(rng.below(2 * noise + 1)) - noise;
      channel[i] = int8_t(sat_channel(value));
    }
    const std::vector<uint8_t> records = compile_profile(frozen);
    const int list_size = trial % 2 ? 32 : 2 << rng.below(4);
    try {
      const ListResult model = decode_list(channel, records, n, list_size);
      const ListResult plain = PlainList(channel, records, n, list_size).run();
      ++frames;
      if (model.codewords != plain.codewords || model.metrics != plain.metrics || model.paths != plain.paths) {
        if (differ == 0) std::printf("  trial %d: N=%d L=%d differs from the path-copying decoder\n", trial, length, list_size);
        ++differ;
      }
    } catch (const std::exception& exception) {
      error = exception.what();
    }
  }
  if (!error.empty()) std::printf("  %s\n", error.c_str());
  check(error.empty() && differ == 0,
        "model equals the path-copying decoder at L = 2 to 32 on " + std::to_string(frames) + " frames");

  // the hand-worked cases again through the second decoder
  std::vector<uint8_t> frozen(32, 1);
  frozen[0] = 0;
  std::vector<int8_t> channel(32, 31);
  channel[0] = 3;
  channel[16] = -10;
  const ListResult plain = PlainList(channel, compile_profile(frozen), 5, 32).run();
  check(plain.metrics == std::vector<uint32_t>({10, 13}) && plain.codewords[0] == std::vector<uint8_t>(32, 0),
        "path-copying decoder agrees on the DR-37 case");
}

void test_list32_noiseless() {
  Rng rng(1632);
  const Noiseless noiseless = noiseless_lists(rng, 11, {16, 32});
  check(noiseless.exact,
        "noiseless frames decode exactly at L = 16 and 32 (" + std::to_string(noiseless.frames) + " frames)");
  check(noiseless.zero_metric, "noiseless frames at L = 16 and 32 end with metric 0 on rank 0");
}

void test_list32_validation() {
  Build build;
  Descriptor desc;
  desc.n_log2 = 11;
  desc.k = 1024;
  desc.e = 2048;
  desc.crc_len = 11;
  desc.crc_poly = 0x621;
  desc.list_size = 16;
  check(validate(desc, true, build) == ST_OK, "L = 16 at N = 2048");
  desc.n_log2 = 12;
  desc.e = 4096;
  check(validate(desc, true, build) == ST_INVALID, "L = 16 at N = 4096");
  desc.n_log2 = 10;
  desc.k = 512;
  desc.e = 1024;
  desc.list_size = 32;
  check(validate(desc, true, build) == ST_OK, "L = 32 at N = 1024");
  desc.n_log2 = 11;
  desc.e = 2048;
  check(validate(desc, true, build) == ST_INVALID, "L = 32 at N = 2048");
  desc.n_log2 = 10;
  desc.e = 1024;
  bool others = true;
  for (int size : {0, 3, 5, 6, 12, 24, 31, 33, 48, 64, 128, 255}) {
    desc.list_size = uint8_t(size);
    others = others && validate(desc, true, build) == ST_INVALID;
  }
  check(others, "list sizes other than 1, 2, 4, 8, 16 and 32 are INVALID");

  desc.list_size = 32;
  desc.flags = FLAG_ADAPTIVE;
  check(validate(desc, true, build) == ST_OK, "adaptive Lmax 32 with a CRC");
  desc.list_size = 16;
  check(validate(desc, true, build) == ST_OK, "adaptive Lmax 16 with a CRC");
  desc.list_size = 32;
  desc.crc_len = 0;
  check(validate(desc, true, build) == ST_INVALID, "adaptive Lmax 32 without a CRC");
  desc.crc_len = 11;
  desc.flags = chase_flags(3, 8);
  check(validate(desc, true, build) == ST_OK, "Chase at L = 32");

  Build nolist;
  nolist.list_en = false;
  desc.flags = 0;
  for (int size : {16, 32}) {
    desc.list_size = uint8_t(size);
    check(validate(desc, true, nolist) == ST_UNSUPPORTED, "L = " + std::to_string(size) + " without list decoding");
  }
  desc.list_size = 64;
  check(validate(desc, true, nolist) == ST_INVALID, "L = 64 without list decoding is INVALID");

  Build layout;
  layout.lanes = 16;
  layout.n_max_log2 = 12;
  desc.list_size = 32;
  desc.n_log2 = 7;
  desc.k = 64;
  desc.e = 128;
  check(validate(desc, true, layout) == ST_OK, "layout build: L = 32 at N = 128");
  desc.n_log2 = 8;
  desc.e = 256;
  check(validate(desc, true, layout) == ST_INVALID, "layout build: L = 32 at N = 256");
  desc.list_size = 16;
  check(validate(desc, true, layout) == ST_OK, "layout build: L = 16 at N = 256");
  desc.n_log2 = 9;
  desc.e = 512;
  check(validate(desc, true, layout) == ST_INVALID, "layout build: L = 16 at N = 512");
}

void test_list32_jobs() {
  Build build;
  Descriptor desc = crc11_descriptor();
  const auto [frozen, records, payload, codeword, bytes] = job_frame(1717);

  bool fields = true;
  for (int list_size : {16, 32}) {
    desc.list_size = uint8_t(list_size);
    const DecodeJob job = decode_job(desc, 5, pack_bits(frozen), bytes, {}, build);
    fields = fields && job.record.status == ST_OK && job.record.list_used == list_size && job.record.attempts == 1 &&
             job.record.flags == CPL_CRC_OK && job.output == pack_bits(payload) &&
             job.bound == bound_list(records, 10, 64, list_size) && job.bound > bound_list(records, 10, 64, 8);
  }
  check(fields, "jobs at L = 16 and 32 report LIST_USED, ATTEMPTS = 1, CRC_OK and the list bound");

  // adaptive Lmax 32: the retry decodes the same LLRs as a job at L = 32
  Descriptor adaptive = desc;
  adaptive.flags = FLAG_ADAPTIVE;
  int retried = 0;
  bool retry_ok = true;
  for (uint64_t seed = 1; seed < 400 && retried < 3; ++seed) {
    Rng noise(seed);
    const std::vector<uint8_t> sent = random_bits(501, noise);
    const std::vector<uint8_t> coded = encode_codeword(attach_crc(sent, 11, 0x621, 0), frozen);
    const std::vector<int8_t> received = quantize(bpsk_awgn(coded, 1.5, 501.0 / 1024, noise), 8.0);
    const std::vector<uint8_t> input(received.begin(), received.end());
    for (int lmax : {16, 32}) {
      adaptive.list_size = uint8_t(lmax);
      const DecodeJob retry = decode_job(adaptive, 0, pack_bits(frozen), input, {}, build);
      if (retry.record.attempts != 2) continue;
      Descriptor fixed = desc;
      fixed.list_size = uint8_t(lmax);
      const DecodeJob list = decode_job(fixed, 0, pack_bits(frozen), input, {}, build);
      retry_ok = retry_ok && retry.record.list_used == lmax && retry.record.flags == list.record.flags &&
                 retry.output == list.output &&
                 retry.bound == bound_l1(records, 10, 64) + bound_list(records, 10, 64, lmax);
      if (lmax == 32) ++retried;
    }
  }
  check(retried == 3 && retry_ok, "adaptive Lmax 16 and 32 retry at Lmax with ATTEMPTS = 2");

  // Chase at L = 32: each pattern is charged the L = 32 bound
  Descriptor chase = desc;
  chase.list_size = 32;
  chase.flags = chase_flags(3, 8);
  chase.crc_init = 1;
  const DecodeJob failing = decode_job(chase, 0, pack_bits(frozen), bytes, {}, build);
  const uint64_t list32 = bound_list(records, 10, 64, 32);
  check(failing.record.attempts == 9 && failing.record.chase == CPL_CHASE_RAN && failing.record.list_used == 32 &&
            failing.attempt_bounds == std::vector<uint64_t>(9, list32) && failing.record.flags == 0,
        "Chase at L = 32 whose patterns all fail runs 8 patterns at L = 32");
}

// a wrong path that passes a 2-bit CRC ahead of the sent codeword at L = 32
void test_list32_crc_selection() {
  const WrongPass found = wrong_path_first(32, 1);
  const DecodeJob& job = found.job;
  const bool selected = job.record.flags == CPL_CRC_OK && job.output == pack_bits(found.passing) &&
                        job.output != pack_bits(found.sent);
  if (found.seed) std::printf("  wrong path past rank 0 ahead of the sent codeword at L = 32, seed %llu\n",
                              (unsigned long long)found.seed);
  check(found.seed != 0 && selected, "at L = 32 the first passing rank is selected, a wrong path past rank 0");
}

// packed jobs

// a build with both packed data paths, as the next release will have them
Build packed_build(int lanes = 64, int n_max_log2 = 15) {
  Build build;
  build.lanes = lanes;
  build.n_max_log2 = n_max_log2;
  build.pack_decode_en = true;
  build.pack_encode_en = true;
  return build;
}

// LLR bytes of the E transmitted positions of a codeword, noiseless when ebn0 is below zero
std::vector<uint8_t> transmitted_llrs(const std::vector<uint8_t>& codeword, int e, bool puncture, double ebn0,
                                      double rate, Rng& rng) {
  const int length = int(codeword.size());
  std::vector<int8_t> llrs(length);
  if (ebn0 < 0) {
    for (int i = 0; i < length; ++i) llrs[i] = int8_t((codeword[i] ? -1 : 1) * int(1 + rng.below(127)));
  } else {
    llrs = quantize(bpsk_awgn(codeword, ebn0, rate, rng), 8.0);
  }
  const int first = puncture ? length - e : 0;
  return std::vector<uint8_t>(llrs.begin() + first, llrs.begin() + first + e);
}

struct PackedTally {
  int jobs = 0;
  int frames = 0;
  int mixed = 0;
  int all_pass = 0;
  int none_pass = 0;
};

// one packed job against each of its frames decoded alone as a one-frame L = 1 job
bool packed_matches_alone(const Descriptor& desc, const std::vector<uint8_t>& frozen, int frames, double ebn0, Rng& rng,
                          PackedTally& tally) {
  const bool puncture = desc.flags & FLAG_PUNCTURE;
  const double rate = double(desc.k - desc.crc_len) / desc.e;
  std::vector<uint8_t> input;
  std::vector<std::vector<uint8_t>> frame_inputs;
  for (int f = 0; f < frames; ++f) {
    const std::vector<uint8_t> payload = random_bits(desc.k - desc.crc_len, rng);
    const std::vector<uint8_t> codeword =
        encode_codeword(attach_crc(payload, desc.crc_len, desc.crc_poly, desc.crc_init), frozen);
    frame_inputs.push_back(transmitted_llrs(codeword, desc.e, puncture, ebn0, rate, rng));
    input.insert(input.end(), frame_inputs.back().begin(), frame_inputs.back().end());
  }

  Descriptor packed = desc;
  packed.frames = uint8_t(frames - 1);
  const std::vector<uint8_t> mask = pack_bits(frozen);
  const DecodeJob job = decode_job(packed, 9, mask, input, {}, packed_build(), true);
  if (job.record.status != ST_OK || job.record.list_used != 1 || job.record.attempts != 1 || job.record.chase != 0)
    return false;
  if (job.output.size() != decode_out_bytes(desc, frames) || job.codeword.size() != frames * frozen.size())
    return false;
  if (job.bound != bound_packed(job.records, desc.n_log2, 64, frames) || job.attempt_bounds.size() != 1) return false;

  Descriptor single = desc;
  single.frames = 0;
  const size_t result_bytes = decode_out_bytes(desc);
  const size_t length = frozen.size();
  uint32_t passes = 0;
  for (int f = 0; f < frames; ++f) {
    const DecodeJob alone = decode_job(single, 9, mask, frame_inputs[f], {}, Build());
    if (alone.record.status != ST_OK || alone.record.crc_pass != 0) return false;
    if (!std::equal(alone.output.begin(), alone.output.end(), job.output.begin() + f * result_bytes)) return false;
    if (!std::equal(alone.codeword.begin(), alone.codeword.end(), job.codeword.begin() + f * length)) return false;
    if (alone.record.flags & CPL_CRC_OK) passes |= 1u << f;
  }
  const uint32_t every = frames == 32 ? 0xFFFFFFFFu : (1u << frames) - 1;
  const bool crc_ok = desc.crc_len > 0 && passes == every;
  ++tally.jobs;
  tally.frames += frames;
  if (desc.crc_len > 0) {
    if (passes == every) ++tally.all_pass;
    else if (passes == 0) ++tally.none_pass;
    else ++tally.mixed;
  }
  return job.record.crc_pass == passes && job.record.flags == (crc_ok ? CPL_CRC_OK : 0);
}

void test_packed_frames() {
  Rng rng(0x9AC4ED);
  PackedTally tally;
  bool match = true;
  for (int n : {5, 6, 8, 10, 12}) {
    const int length = 1 << n;
    for (int frames : {2, 3, 7, 31, 32}) {
      int padded = 1;
      while (padded < frames) padded <<= 1;
      if (padded * length > 32768) continue;
      for (int variant = 0; variant < 4; ++variant) {
        // full length, shortened to an odd E, punctured to an odd E
        const bool puncture = variant == 3;
        const int e = variant < 2 ? length : (length / 2 + 1 + int(rng.below(length / 2 - 1))) | 1;
        const int k = 8 + int(rng.below(e - 8));
        const int crc_len = variant == 0 ? 0 : n <= 6 ? 6 : 11;
        const uint16_t flags = uint16_t((puncture ? FLAG_PUNCTURE : 0) | (variant == 2 ? FLAG_OUT_CODEWORD : 0));
        const double ebn0 = variant == 0 || (variant == 3 && frames % 2) ? -1.0 : 0.5 + 0.25 * rng.below(9);
        Descriptor desc;
        desc.n_log2 = uint8_t(n);
        desc.k = uint16_t(k);
        desc.e = uint16_t(e);
        desc.crc_len = uint8_t(crc_len);
        desc.crc_poly = crc_len == 6 ? 0x21 : crc_len == 11 ? 0x621 : 0;
        desc.crc_init = crc_len ? 0x15 : 0;
        desc.flags = flags;
        const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, puncture, 1.5);
        const bool same = packed_matches_alone(desc, frozen, frames, ebn0, rng, tally);
        if (!same)
          std::printf("  packed job differs: N %d K %d E %d C %d flags %x F %d Eb/N0 %.2f\n", length, k, e, crc_len,
                      flags, frames, ebn0);
        match = match && same;
      }
    }
  }
  std::printf("  packed jobs: %d jobs, %d frames, CRC of every frame passed in %d, of none in %d, of some in %d\n",
              tally.jobs, tally.frames, tally.all_pass, tally.none_pass, tally.mixed);
  check(match, "every frame of a packed decode equals the frame decoded alone, N 32 to 4096, F 2 to 32");
  check(tally.mixed > 0 && tally.all_pass > 0, "packed jobs with CRCs that pass on some frames and on every frame");

  // K = N, a leaf root, and one information bit
  bool corners = true;
  for (int k : {32, 1, 31}) {
    Descriptor desc;
    desc.n_log2 = 5;
    desc.k = uint16_t(k);
    desc.e = 32;
    corners = corners && packed_matches_alone(desc, frozen_bhattacharyya(5, k, 2.0), 32, 1.0, rng, tally);
  }
  check(corners, "packed jobs of rate-1, REP and SPC roots at N = 32 and F = 32");

  // the byte is read only with PACK_EN
  Descriptor desc;
  desc.n_log2 = 8;
  desc.k = 100;
  desc.e = 256;
  desc.crc_len = 11;
  desc.crc_poly = 0x621;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 100, 2.0);
  std::vector<uint8_t> input(256 * 4);
  for (auto& byte : input) byte = uint8_t(rng.next());
  const DecodeJob clean = decode_job(desc, 1, pack_bits(frozen), input, {}, packed_build(), false);
  bool ignored = clean.record.status == ST_OK;
  for (uint8_t junk : {0x03, 0x1F, 0xFF}) {
    Descriptor dirty = desc;
    dirty.frames = junk;
    const DecodeJob job = decode_job(dirty, 1, pack_bits(frozen), input, {}, packed_build(), false);
    ignored = ignored && job.record.status == ST_OK && job.output == clean.output && job.bound == clean.bound &&
              job.record.crc_pass == 0;
  }
  check(ignored, "byte 0x0D is ignored while PACK_EN is clear");
  desc.frames = 3;
  const DecodeJob four = decode_job(desc, 1, pack_bits(frozen), input, {}, packed_build(), true);
  check(four.record.status == ST_OK && four.output.size() == 4 * 12 &&
            std::equal(clean.output.begin(), clean.output.end(), four.output.begin()),
        "FRAMES of 3 reads four frames and writes frame 0 first");
}

// packed encode: frame f's payload from byte f·ceil((K − C)/8), its output from byte f·ceil(E/8)
void test_packed_encode() {
  Rng rng(0xE4C0DE);
  bool match = true;
  bool tails = true;
  for (int n : {5, 9, 15}) {
    const int length = 1 << n;
    for (bool puncture : {false, true}) {
      const int e = (length / 2 + 1 + int(rng.below(length / 2 - 1))) | 1;
      const int k = 12 + int(rng.below(e - 12));
      const std::vector<uint8_t> frozen = rate_matched_mask(n, k, e, puncture, 1.0);
      Descriptor desc;
      desc.n_log2 = uint8_t(n);
      desc.k = uint16_t(k);
      desc.e = uint16_t(e);
      desc.crc_len = 11;
      desc.crc_poly = 0x621;
      desc.flags = puncture ? FLAG_PUNCTURE : 0;
      const int frames = n == 15 ? 32 : 5;
      desc.frames = uint8_t(frames - 1);
      const size_t payload_bytes = encode_in_bytes(desc);
      std::vector<uint8_t> payload(payload_bytes * frames);
      for (auto& byte : payload) byte = uint8_t(rng.next());
      const EncodeJob job = encode_job(desc, 2, pack_bits(frozen), payload, packed_build(), true);
      match = match && job.record.status == ST_OK && job.output.size() == encode_out_bytes(desc, frames);
      Descriptor single = desc;
      single.frames = 0;
      const size_t out_bytes = encode_out_bytes(desc);
      for (int f = 0; f < frames && match; ++f) {
        const std::vector<uint8_t> part(payload.begin() + f * payload_bytes, payload.begin() + (f + 1) * payload_bytes);
        const EncodeJob alone = encode_job(single, 2, pack_bits(frozen), part, Build());
        match = match && std::equal(alone.output.begin(), alone.output.end(), job.output.begin() + f * out_bytes);
        tails = tails && (job.output[(f + 1) * out_bytes - 1] >> (e % 8)) == 0;
      }
    }
  }
  check(match, "every frame of a packed encode equals the frame encoded alone");
  check(tails, "each packed encode frame ends on a byte with its unused high bits zero");
}

void test_packed_bound() {
  Rng rng(0xB0D);
  bool same = true;
  int profiles = 0;
  for (int trial = 0; trial < 300; ++trial) {
    const int n = 5 + rng.below(8);
    const std::vector<uint8_t> records = compile_profile(random_mask(1 << n, rng));
    for (int lanes : {16, 64}) {
      same = same && bound_packed(records, n, lanes, 1) == bound_l1(records, n, lanes);
      ++profiles;
    }
  }
  for (const auto& code : {std::make_pair(15, 29492), std::make_pair(11, 1723), std::make_pair(10, 512)}) {
    const std::vector<uint8_t> records = compile_profile(frozen_bhattacharyya(code.first, code.second, 4.0));
    for (int lanes : {16, 64})
      same = same && bound_packed(records, code.first, lanes, 1) == bound_l1(records, code.first, lanes);
    profiles += 2;
  }
  check(same, "packed bound at F = 1 equals the L = 1 bound on " + std::to_string(profiles) + " profiles");

  // N = 64 with a rate-0 left and a rate-1 right child, records 0 1 2, at 16 lanes:
  //   F = 1: f step ceil(32/16) = 2, rate-0 1, g step 2, rate-1 W = ceil(32/32) = 1, so 6
  //   F = 2: f step ceil(2·32/16) = 4, rate-0 1, g step 4, rate-1 W = ceil(2·32/32) = 2, so 11
  //   F = 3: f step ceil(3·32/16) = 6, rate-0 1, g step 6, rate-1 W = ceil(3·32/32) = 3, so 16
  // and at 64 lanes with F = 32: f step ceil(32·32/64) = 16, 1, 16, W = ceil(32·32/128) = 8, so 41
  std::vector<uint8_t> half(64, 0);
  for (int i = 0; i < 32; ++i) half[i] = 1;
  const std::vector<uint8_t> half_records = compile_profile(half);
  check(half_records == std::vector<uint8_t>({0, 1, 2}), "packed bound example records");
  check(bound_packed(half_records, 6, 16, 1) == 6 && bound_l1(half_records, 6, 16) == 6, "packed bound N=64 F=1");
  check(bound_packed(half_records, 6, 16, 2) == 11, "packed bound N=64 F=2 at 16 lanes");
  check(bound_packed(half_records, 6, 16, 3) == 16, "packed bound N=64 F=3 at 16 lanes");
  check(bound_packed(half_records, 6, 64, 32) == 41, "packed bound N=64 F=32 at 64 lanes");

  // the example of the decoder specification: 64 lanes, F = 3, so 2 + 1 + 2 + 1 = 6 against 4 at F = 1
  check(bound_packed(half_records, 6, 64, 3) == 6 && bound_packed(half_records, 6, 64, 1) == 4,
        "packed bound of the specification's example");

  // N = 32 of REP 8, SPC 8, REP-SPC and rate-1 8, records 0 0 3 4 0 5 2, at 16 lanes:
  //   F = 1: root f and g ceil(16/16) = 1 each, left f and g ceil(8/16) = 1 each, REP W(8) = 1 + 4 = 5,
  //          SPC 5, right f and g 1 each, REP-SPC W(8) + 1 = 2, rate-1 W = 1, so 2 + 2 + 5 + 5 + 2 + 2 + 1 = 19
  //   F = 2: root f and g ceil(32/16) = 2 each, left f and g ceil(16/16) = 1 each, REP W = ceil(16/32) = 1
  //          so 5, SPC 5, right 1 and 1, REP-SPC 1 + 1, rate-1 1, so 4 + 2 + 5 + 5 + 2 + 2 + 1 = 21
  //   F = 3: root ceil(48/16) = 3 each, left ceil(24/16) = 2 each, REP W = ceil(24/32) = 1 so 5, SPC 5,
  //          right 2 and 2, REP-SPC 1 + 1, rate-1 1, so 6 + 4 + 5 + 5 + 4 + 2 + 1 = 27
  //   F = 32: root ceil(512/16) = 32 each, left ceil(256/16) = 16 each, REP W = ceil(256/32) = 8 so 12,
  //          SPC 12, right 16 and 16, REP-SPC 8 + 1 = 9, rate-1 8, so 64 + 32 + 12 + 12 + 32 + 9 + 8 = 169
  // and at 64 lanes with F = 32: root ceil(512/64) = 8 each, left ceil(256/64) = 4 each, REP
  //   W = ceil(256/128) = 2 so 6, SPC 6, right 4 and 4, REP-SPC 2 + 1 = 3, rate-1 W = 2, so
  //   16 + 8 + 6 + 6 + 8 + 3 + 2 = 49
  const std::vector<uint8_t> mixed = compile_profile(mask_from("FFFFFFFI FIIIIIII FFFIFIII IIIIIIII"));
  check(mixed == std::vector<uint8_t>({0, 0, 3, 4, 0, 5, 2}), "packed bound second example records");
  check(bound_packed(mixed, 5, 16, 1) == 19 && bound_l1(mixed, 5, 16) == 19, "packed bound N=32 F=1");
  check(bound_packed(mixed, 5, 16, 2) == 21, "packed bound N=32 F=2 at 16 lanes");
  check(bound_packed(mixed, 5, 16, 3) == 27, "packed bound N=32 F=3 at 16 lanes");
  check(bound_packed(mixed, 5, 16, 32) == 169, "packed bound N=32 F=32 at 16 lanes");
  check(bound_packed(mixed, 5, 64, 32) == 49, "packed bound N=32 F=32 at 64 lanes");

  // N = 32 of 16 leaf IF nodes under 15 internal nodes, at 16 lanes:
  //   F = 1: steps into 16, 8, 4 and 2 of 1 cycle each, 2 + 4 + 8 + 16, and 16 leaves of W(2) = 1, so 46
  //   F = 3: steps ceil(48/16) = 3, ceil(24/16) = 2, 1 and 1, so 6 + 8 + 8 + 16, leaves ceil(6/32) = 1, so 54
  //   F = 32: steps 32, 16, 8 and 4, so 64 + 64 + 64 + 64, leaves ceil(64/32) = 2, so 288
  std::vector<uint8_t> alternating(32);
  for (int i = 0; i < 32; ++i) alternating[i] = i & 1;
  const std::vector<uint8_t> leaves = compile_profile(alternating);
  check(std::count(leaves.begin(), leaves.end(), REC_LEAF_IF) == 16 && leaves.size() == 31,
        "packed bound leaf IF example records");
  check(bound_packed(leaves, 5, 16, 1) == 46 && bound_l1(leaves, 5, 16) == 46, "packed bound leaf IF F=1");
  check(bound_packed(leaves, 5, 16, 3) == 54, "packed bound leaf IF F=3 at 16 lanes");
  check(bound_packed(leaves, 5, 16, 32) == 288, "packed bound leaf IF F=32 at 16 lanes");

  // a rate-1 root of 256 keeps its floor of 3 until the words pass it
  check(bound_packed({2}, 8, 64, 1) == 3 && bound_packed({2}, 8, 64, 2) == 4 && bound_packed({2}, 8, 64, 3) == 6,
        "packed bound rate-1 root of 256 at F = 1, 2 and 3");
}

void test_packed_validation() {
  const Build shipped;
  const Build packed = packed_build();
  Descriptor desc;
  desc.n_log2 = 10;
  desc.k = 512;
  desc.e = 1024;
  desc.crc_len = 11;
  desc.crc_poly = 0x621;

  // byte 0x0D is ignored without PACK_EN, on every job kind
  bool ignored = true;
  std::vector<Descriptor> kinds;
  for (uint16_t flags : {uint16_t(0), uint16_t(FLAG_OUT_CODEWORD), uint16_t(FLAG_COMBINE), chase_flags(3, 8),
                         uint16_t(FLAG_IN_SG | FLAG_OUT_SG | FLAG_COMB_SG)}) {
    Descriptor d = desc;
    d.flags = flags;
    kinds.push_back(d);
  }
  for (int list_size : {2, 8, 32}) {
    Descriptor d = desc;
    d.list_size = uint8_t(list_size);
    kinds.push_back(d);
    d.flags = FLAG_ADAPTIVE;
    kinds.push_back(d);
  }
  for (const Descriptor& kind : kinds) {
    for (uint8_t junk : {0x01, 0x03, 0x1F, 0x20, 0xFF}) {
      Descriptor d = kind;
      d.frames = junk;
      ignored = ignored && validate(d, true, shipped, false) == ST_OK && validate(d, true, packed, false) == ST_OK;
      ignored = ignored && validate(d, false, shipped, false) == validate(kind, false, shipped, false);
    }
  }
  check(ignored, "FRAMES is ignored on every job kind while PACK_EN is clear");

  // F = 1 with PACK_EN is the same job
  bool one = true;
  for (const Descriptor& kind : kinds) {
    for (const Build& build : {shipped, packed}) {
      one = one && validate(kind, true, build, true) == validate(kind, true, build, false);
      one = one && validate(kind, false, build, true) == validate(kind, false, build, false);
    }
  }
  check(one, "FRAMES of 0 with PACK_EN validates as without it");

  // FRAMES above 31, any job kind
  bool frames_limit = true;
  for (uint8_t frames : {32, 33, 0x7F, 0xFF}) {
    Descriptor d = desc;
    d.frames = frames;
    frames_limit = frames_limit && validate(d, true, packed, true) == ST_INVALID &&
                   validate(d, false, packed, true) == ST_INVALID && validate(d, true, shipped, true) == ST_INVALID &&
                   validate(d, false, shipped, true) == ST_INVALID;
  }
  desc.frames = 31;
  frames_limit = frames_limit && validate(desc, true, packed, true) == ST_OK &&
                 validate(desc, false, packed, true) == ST_OK;
  check(frames_limit, "FRAMES above 31 is INVALID, FRAMES of 31 is valid");

  // decode-only restrictions on F > 1, each valid at F = 1
  struct Rule {
    const char* what;
    uint8_t list_size;
    uint16_t flags;
  };
  const Rule rules[] = {{"LIST_SIZE 2", 2, 0},
                        {"LIST_SIZE 32", 32, 0},
                        {"ADAPTIVE", 4, FLAG_ADAPTIVE},
                        {"COMBINE", 1, FLAG_COMBINE},
                        {"COMBINE with COMB_SG", 1, FLAG_COMBINE | FLAG_COMB_SG},
                        {"CHASE_T 1", 1, chase_flags(1, 1)},
                        {"CHASE_T 6", 1, chase_flags(6, 64)}};
  for (const Rule& rule : rules) {
    Descriptor d = desc;
    d.list_size = rule.list_size;
    d.flags = rule.flags;
    d.frames = 0;
    const bool alone = validate(d, true, packed, true) == ST_OK;
    d.frames = 1;
    check(alone && validate(d, true, packed, true) == ST_INVALID && validate(d, true, shipped, true) == ST_INVALID,
          std::string("packed decode with ") + rule.what + " is INVALID");
    check(validate(d, false, packed, true) != ST_OK || !(rule.flags & ~FLAGS_ENC_VALID),
          std::string("encode keeps its own flag rule with ") + rule.what);
  }
  desc.list_size = 0;
  desc.frames = 1;
  check(validate(desc, true, packed, true) == ST_INVALID, "packed decode with LIST_SIZE 0");
  desc.list_size = 1;
  desc.frames = 1;
  desc.flags = uint16_t(FLAG_OUT_CODEWORD | FLAG_PUNCTURE | FLAG_IN_SG | FLAG_OUT_SG);
  check(validate(desc, true, packed, true) == ST_OK, "packed decode with OUT_CODEWORD, PUNCTURE and scatter lists");
  desc.flags = chase_flags(0, 64);
  check(validate(desc, true, packed, true) == ST_OK, "packed decode ignores CHASE_P with T = 0");
  desc.flags = 0;

  // N and P·N, with P the frame count rounded up to a power of two
  struct Size {
    int n_log2;
    int frames;
    int n_max_log2;
    uint8_t status;
  };
  const Size sizes[] = {{12, 8, 15, ST_OK},       {12, 5, 15, ST_OK},       {12, 9, 15, ST_INVALID},
                        {13, 2, 15, ST_INVALID},  {15, 2, 15, ST_INVALID},  {10, 32, 15, ST_OK},
                        {11, 17, 15, ST_INVALID}, {11, 16, 15, ST_OK},      {5, 32, 15, ST_OK},
                        {7, 32, 12, ST_OK},       {8, 17, 12, ST_INVALID},  {8, 16, 12, ST_OK},
                        {12, 2, 12, ST_INVALID},  {11, 2, 12, ST_OK},       {11, 3, 12, ST_INVALID}};
  for (const Size& size : sizes) {
    Descriptor d = desc;
    d.n_log2 = uint8_t(size.n_log2);
    d.e = uint16_t(1 << size.n_log2);
    d.k = uint16_t(d.e / 2);
    d.frames = uint8_t(size.frames - 1);
    const Build build = packed_build(size.n_max_log2 == 12 ? 16 : 64, size.n_max_log2);
    char what[96];
    std::snprintf(what, sizeof what, "packed decode N=%d F=%d N_MAX=%d", 1 << size.n_log2, size.frames,
                  1 << size.n_max_log2);
    check(validate(d, true, build, true) == size.status, what);
    check(validate(d, false, build, true) == ST_OK, std::string(what) + ": encode has no rule on N·F");
  }

  // builds whose CAP bits are clear
  desc.frames = 1;
  Build nolist = packed_build();
  nolist.list_en = false;
  Build decode_only = packed_build();
  decode_only.pack_encode_en = false;
  Build no_packed_decode;
  no_packed_decode.pack_decode_en = false;
  check(pack_decode_accepted(shipped) && !pack_encode_accepted(shipped) && pack_decode_accepted(packed) &&
            pack_encode_accepted(packed) && !pack_decode_accepted(nolist) && pack_encode_accepted(nolist),
        "CAP bits 19 and 20 of the build descriptions");
  check(validate(desc, true, no_packed_decode, true) == ST_UNSUPPORTED, "packed decode with CAP bit 19 clear");
  check(validate(desc, true, nolist, true) == ST_UNSUPPORTED, "packed decode without list decoding");
  check(validate(desc, false, shipped, true) == ST_UNSUPPORTED, "packed encode with CAP bit 20 clear");
  check(validate(desc, false, decode_only, true) == ST_UNSUPPORTED && validate(desc, true, decode_only, true) == ST_OK,
        "packed encode unsupported beside packed decode");
  desc.n_log2 = 15;
  desc.e = 32768;
  desc.k = 16384;
  desc.frames = 31;
  check(validate(desc, false, packed, true) == ST_OK && validate(desc, false, shipped, true) == ST_UNSUPPORTED,
        "packed encode of 32 frames at N = 32768");
  desc.n_log2 = 10;
  desc.e = 1024;
  desc.k = 512;

  // INVALID wins
  Descriptor both = desc;
  both.frames = 1;
  both.list_size = 2;
  check(validate(both, true, shipped, true) == ST_INVALID && validate(both, true, nolist, true) == ST_INVALID,
        "packed list decode is INVALID over UNSUPPORTED");
  both = desc;
  both.frames = 40;
  check(validate(both, false, shipped, true) == ST_INVALID, "FRAMES above 31 on encode is INVALID over UNSUPPORTED");
  both = desc;
  both.frames = 1;
  both.k = 0;
  check(validate(both, true, shipped, true) == ST_INVALID && validate(both, false, shipped, true) == ST_INVALID,
        "K of 0 on a packed job is INVALID over UNSUPPORTED");
  both = desc;
  both.frames = 2;
  both.n_log2 = 13;
  both.e = 8192;
  both.flags = FLAG_COMBINE;
  Build nocombine = shipped;
  nocombine.combine_en = false;
  check(validate(both, true, nocombine, true) == ST_INVALID, "packed combining decode above N 4096 without combining");
  both = desc;
  both.frames = 1;
  both.flags = FLAG_COMBINE;
  check(validate(both, true, nocombine, true) == ST_INVALID, "packed combining decode without combining is INVALID");
  both.frames = 0;
  check(validate(both, true, nocombine, true) == ST_UNSUPPORTED, "combining decode of one frame without combining");

  // a failing descriptor does no memory access, and its record has no CRC_PASS
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.0);
  std::vector<uint8_t> input(1024 * 2, 0x11);
  Descriptor failing = desc;
  failing.frames = 1;
  const DecodeJob unsupported = decode_job(failing, 4, pack_bits(frozen), input, {}, no_packed_decode, true);
  check(unsupported.record.status == ST_UNSUPPORTED && !unsupported.reads_mask && !unsupported.reads_input &&
            unsupported.output.empty() && unsupported.record.crc_pass == 0 && unsupported.record.attempts == 0,
        "packed decode UNSUPPORTED reads nothing");
  failing.list_size = 4;
  const DecodeJob invalid = decode_job(failing, 4, pack_bits(frozen), input, {}, packed, true);
  check(invalid.record.status == ST_INVALID && !invalid.reads_mask && invalid.record.crc_pass == 0,
        "packed list decode INVALID reads nothing");
  failing.list_size = 1;
  failing.k = 511;
  const DecodeJob mismatch = decode_job(failing, 4, pack_bits(frozen), input, {}, packed, true);
  check(mismatch.record.status == ST_INVALID && mismatch.reads_mask && !mismatch.reads_input &&
            mismatch.record.crc_pass == 0,
        "packed decode whose K differs from the mask");
  const EncodeJob encode_unsupported = encode_job(failing, 4, pack_bits(frozen), input, shipped, true);
  check(encode_unsupported.record.status == ST_UNSUPPORTED && !encode_unsupported.reads_mask,
        "packed encode UNSUPPORTED reads nothing");
}

// CRC_PASS: the record field, and zero for a job of one frame and for any status but OK
void test_packed_records() {
  Completion record;
  record.crc_pass = 0x80000005u;
  std::vector<uint8_t> bytes = pack_completion(record);
  check(bytes[0x14] == 0x05 && bytes[0x17] == 0x80 && unpack_completion(bytes).crc_pass == 0x80000005u &&
            unpack_completion(bytes).reserved_zero,
        "CRC_PASS at record offset 0x14");
  const CplRecord image = record_from_image(bytes.data());
  check(image.c.crc_pass == 0x80000005u && image.reserved_zero, "record image CRC_PASS");
  bytes[0x18] = 1;
  check(!unpack_completion(bytes).reserved_zero && !record_from_image(bytes.data()).reserved_zero,
        "record reserved byte 0x18");
  bytes[0x18] = 0;
  bytes[0x1F] = 0x40;
  check(!unpack_completion(bytes).reserved_zero && !record_from_image(bytes.data()).reserved_zero,
        "record reserved byte 0x1F");

  Descriptor desc;
  desc.frames = 0x1F;
  const std::vector<uint8_t> image_bytes = pack_descriptor(desc);
  const auto ring_image = desc_image(desc);
  check(image_bytes[0x0D] == 0x1F && unpack_descriptor(image_bytes).frames == 0x1F && ring_image[0x0D] == 0,
        "FRAMES at descriptor byte 0x0D");
  desc.n_log2 = 10;
  desc.k = 512;
  desc.e = 1001;
  desc.crc_len = 11;
  check(decode_in_bytes(desc, 3) == 3003 && decode_out_bytes(desc, 3) == 3 * 63 && encode_in_bytes(desc, 3) == 3 * 63 &&
            encode_out_bytes(desc, 3) == 3 * 126 && decode_in_bytes(desc) == 1001,
        "buffer lengths of three frames");
  desc.flags = FLAG_OUT_CODEWORD;
  check(decode_out_bytes(desc, 32) == 32 * 128, "codeword buffer of 32 frames");

  // frames of a job of one frame, whose CRC passes, with and without PACK_EN
  desc = crc11_descriptor();
  const auto [frozen, records, payload, codeword, frame_bytes] = job_frame(4242);
  bool zero = true;
  for (bool pack_en : {false, true}) {
    for (uint16_t flags : {uint16_t(0), uint16_t(FLAG_OUT_CODEWORD), chase_flags(2, 4)}) {
      for (int list_size : {1, 4, 32}) {
        Descriptor d = desc;
        d.flags = flags;
        d.list_size = uint8_t(list_size);
        const DecodeJob job = decode_job(d, 0, pack_bits(frozen), frame_bytes, {}, packed_build(), pack_en);
        zero = zero && job.record.status == ST_OK && job.record.flags == CPL_CRC_OK && job.record.crc_pass == 0;
      }
    }
  }
  check(zero, "CRC_PASS is zero for jobs of one frame whose CRC passes");

  // a packed job that ends early keeps nothing of CRC_PASS
  std::vector<uint8_t> four;
  for (int f = 0; f < 4; ++f) four.insert(four.end(), frame_bytes.begin(), frame_bytes.end());
  desc.frames = 3;
  const DecodeJob job = decode_job(desc, 0, pack_bits(frozen), four, {}, packed_build(), true);
  check(job.record.status == ST_OK && job.record.crc_pass == 0xF && job.record.flags == CPL_CRC_OK,
        "CRC_PASS of four passing frames");
  bool cleared = true;
  for (uint8_t status : {ST_DMA_ERROR, ST_SG_ERROR, ST_ABORTED})
    for (bool decoded : {false, true})
      cleared = cleared && failed_record(job.record, status, WriteBack::not_started, decoded).crc_pass == 0;
  check(cleared, "CRC_PASS is zero for every status but OK");

  // without a CRC no frame passes, and CRC_OK stays clear
  desc.crc_len = 0;
  desc.crc_poly = 0;
  desc.k = 512;
  const DecodeJob no_crc = decode_job(desc, 0, pack_bits(frozen), four, {}, packed_build(), true);
  check(no_crc.record.status == ST_OK && no_crc.record.crc_pass == 0 && no_crc.record.flags == 0,
        "packed job without a CRC");
}

// a model exception fails the group and lets the suite go on
void guarded(void (*group)(), const char* name) {
  try {
    group();
  } catch (const std::exception& exception) {
    check(false, std::string(name) + ": " + exception.what());
  }
}

}  // namespace

int main(int argc, char** argv) {
  test_records();
  test_bound();
  test_fixed_point();
  test_eight_five();
  test_crc();
  test_construction();
  test_noiseless();
  test_rate_matching();
  test_random_masks();
  test_jobs();
  guarded(test_record_rules, "record rules");
  guarded(test_list_bound, "list bound");
  guarded(test_list_steps, "list steps");
  guarded(test_list_ties, "list ties");
  guarded(test_list_noiseless, "list noiseless");
  guarded(test_list_invariants, "list invariants");
  guarded(test_list_crc_selection, "list CRC selection");
  guarded(test_list_jobs, "list jobs");
  guarded(test_chase_rank, "chase rank");
  guarded(test_chase_patterns, "chase patterns");
  guarded(test_chase_fields, "chase fields");
  guarded(test_chase_jobs, "chase jobs");
  guarded(test_list32_cycles, "list cycles at L = 16 and 32");
  guarded(test_list32_rate1_root, "rate-1 root at L = 32");
  guarded(test_list32_spc_root, "SPC root at L = 32");
  guarded(test_list32_trailing_rate0, "trailing rate-0");
  guarded(test_list32_ties, "ties at L = 32");
  guarded(test_list32_noiseless, "noiseless at L = 16 and 32");
  guarded(test_list32_reference, "path-copying decoder");
  guarded(test_list32_validation, "validation at L = 16 and 32");
  guarded(test_list32_jobs, "jobs at L = 16 and 32");
  guarded(test_list32_crc_selection, "CRC selection at L = 32");
  guarded(test_packed_frames, "packed decode frames");
  guarded(test_packed_encode, "packed encode frames");
  guarded(test_packed_bound, "packed bound");
  guarded(test_packed_validation, "packed validation");
  guarded(test_packed_records, "packed records");
  test_gf2_cases(argc > 1 ? argv[1] : nullptr);
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
