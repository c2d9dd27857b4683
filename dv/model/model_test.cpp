#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "pcp_model.h"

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
    std::vector<uint8_t> frozen(length);
    const uint32_t density = 1 + rng.below(7);
    for (auto& bit : frozen) bit = rng.below(8) < density;
    if (mask_weight(frozen) == 0) frozen[length - 1] = 0;
    const std::vector<uint8_t> u_info = random_bits(mask_weight(frozen), rng);
    std::vector<uint8_t> u(length, 0);
    const std::vector<int> positions = info_positions(frozen);
    for (size_t j = 0; j < positions.size(); ++j) u[positions[j]] = u_info[j];
    const std::vector<uint8_t> codeword = polar_transform(u);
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
  check(validate(bad, true, build) == ST_INVALID, "reserved flag");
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
  test_gf2_cases(argc > 1 ? argv[1] : nullptr);
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
