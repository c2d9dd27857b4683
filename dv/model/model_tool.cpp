#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "pcp_model.h"

using namespace pcp;

namespace {

int usage() {
  std::fprintf(stderr,
               "usage: model_tool fer N_LOG2 K DESIGN_SNR_DB SCALE FRAMES SEED EBN0_DB [DUMP_PREFIX]\n"
               "       model_tool fer-list N_LOG2 K DESIGN_SNR_DB SCALE FRAMES SEED EBN0_DB LIST CRC_LEN CRC_POLY\n"
               "                           [DUMP_PREFIX]\n"
               "       model_tool fer-chase N_LOG2 K DESIGN_SNR_DB SCALE FRAMES SEED EBN0_DB LIST CRC_LEN CRC_POLY\n"
               "                            T P [DUMP_PREFIX]\n"
               "       model_tool fer-point N_LOG2 K DESIGN_SNR_DB SCALE FRAMES SEED CRC_LEN CRC_POLY TARGET_FER\n"
               "                            LOW_DB HIGH_DB\n"
               "       model_tool mask N_LOG2 K DESIGN_SNR_DB\n");
  return 2;
}

// a decode that writes the whole codeword, so that any wrong bit is a frame error
Descriptor codeword_desc(int n, int k, int list_size, int crc_len, uint32_t poly, uint16_t flags = 0) {
  Descriptor desc;
  desc.n_log2 = n;
  desc.list_size = list_size;
  desc.flags = uint16_t(FLAG_OUT_CODEWORD | flags);
  desc.k = k;
  desc.e = 1 << n;
  desc.crc_len = crc_len;
  desc.crc_poly = poly;
  return desc;
}

// a random payload with its CRC, systematically encoded and sent as BPSK over AWGN
struct Sent {
  std::vector<uint8_t> codeword;
  std::vector<double> received;
};

Sent send_frame(Rng& rng, const std::vector<uint8_t>& frozen, int k, int crc_len, uint32_t poly, double ebn0) {
  std::vector<uint8_t> payload(k - crc_len);
  for (auto& bit : payload) bit = rng.next() & 1;
  Sent sent;
  sent.codeword = encode_codeword(attach_crc(payload, crc_len, poly, 0), frozen);
  sent.received = bpsk_awgn(sent.codeword, ebn0, double(k - crc_len) / frozen.size(), rng);
  return sent;
}

// the received values as floats and the codeword of every frame, and the mask, for the floating-point model
struct FrameDump {
  FILE* received = nullptr;
  FILE* codeword = nullptr;

  // an empty prefix dumps nothing; false where a file does not open
  bool open(const std::string& prefix, const std::vector<uint8_t>& frozen) {
    if (prefix.empty()) return true;
    received = std::fopen((prefix + ".y").c_str(), "wb");
    codeword = std::fopen((prefix + ".cw").c_str(), "wb");
    FILE* mask_file = std::fopen((prefix + ".mask").c_str(), "wb");
    if (!received || !codeword || !mask_file) return false;
    std::fwrite(frozen.data(), 1, frozen.size(), mask_file);
    std::fclose(mask_file);
    return true;
  }

  void write(const Sent& sent) {
    if (!received) return;
    const std::vector<float> values(sent.received.begin(), sent.received.end());
    std::fwrite(values.data(), sizeof(float), values.size(), received);
    std::fwrite(sent.codeword.data(), 1, sent.codeword.size(), codeword);
  }

  ~FrameDump() {
    if (received) std::fclose(received);
    if (codeword) std::fclose(codeword);
  }
};

// frames of random payloads, systematic codewords, BPSK over AWGN; the fixed-point decoder runs on
// round(y * SCALE) and the received values can be dumped for the floating-point model
int fer(int argc, char** argv, bool list) {
  const int fixed_args = list ? 12 : 9;
  if (argc < fixed_args) return usage();
  const int n = std::atoi(argv[2]);
  const int k = std::atoi(argv[3]);
  const double design = std::atof(argv[4]);
  const double scale = std::atof(argv[5]);
  const int frames = std::atoi(argv[6]);
  const uint64_t seed = std::strtoull(argv[7], nullptr, 0);
  const double ebn0 = std::atof(argv[8]);
  const int list_size = list ? std::atoi(argv[9]) : 1;
  const int crc_len = list ? std::atoi(argv[10]) : 0;
  const uint32_t poly = list ? uint32_t(std::strtoul(argv[11], nullptr, 0)) : 0;
  const std::string prefix = argc > fixed_args ? argv[fixed_args] : "";
  const int length = 1 << n;

  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, design);
  const std::vector<uint8_t> records = compile_profile(frozen);
  const std::vector<uint8_t> mask_bits = pack_bits(frozen);
  const Descriptor desc = codeword_desc(n, k, list_size, crc_len, poly);
  if (validate(desc, true, Build()) != ST_OK) return usage();

  Rng rng(seed);
  FrameDump dump;
  if (!dump.open(prefix, frozen)) return 1;

  int errors = 0;
  for (int frame = 0; frame < frames; ++frame) {
    const Sent sent = send_frame(rng, frozen, k, crc_len, poly, ebn0);
    const std::vector<int8_t> bytes = quantize(sent.received, scale);
    if (list) {
      const DecodeJob job = decode_job(desc, 0, mask_bits, std::vector<uint8_t>(bytes.begin(), bytes.end()), {}, Build());
      if (job.record.status != ST_OK || job.output != pack_bits(sent.codeword)) ++errors;
    } else if (decode_l1(front_end(bytes, n, length, false), records, n) != sent.codeword) {
      ++errors;
    }
    dump.write(sent);
  }
  std::printf("fixed %.3f %d %d\n", ebn0, errors, frames);
  return 0;
}

// a regular attempt that fails its CRC has returned a wrong codeword, so the errors without Chase are those of the
// jobs that ran no pattern plus every job that did
int fer_chase(int argc, char** argv) {
  if (argc < 14) return usage();
  const int n = std::atoi(argv[2]);
  const int k = std::atoi(argv[3]);
  const double design = std::atof(argv[4]);
  const double scale = std::atof(argv[5]);
  const int frames = std::atoi(argv[6]);
  const uint64_t seed = std::strtoull(argv[7], nullptr, 0);
  const double ebn0 = std::atof(argv[8]);
  const int list_size = std::atoi(argv[9]);
  const int crc_len = std::atoi(argv[10]);
  const uint32_t poly = uint32_t(std::strtoul(argv[11], nullptr, 0));
  const int t = std::atoi(argv[12]);
  const int p = std::atoi(argv[13]);
  const std::string prefix = argc > 14 ? argv[14] : "";
  if (t < 1 || p < 1 || p > 64) return usage();

  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, design);
  const std::vector<uint8_t> mask_bits = pack_bits(frozen);
  const Descriptor desc = codeword_desc(n, k, list_size, crc_len, poly, chase_flags(t, p));
  if (validate(desc, true, Build()) != ST_OK) return usage();

  Rng rng(seed);
  FrameDump dump;
  if (!dump.open(prefix, frozen)) return 1;

  int errors = 0;
  int plain_errors = 0;
  int false_ok = 0;
  int ran = 0;
  for (int frame = 0; frame < frames; ++frame) {
    const Sent sent = send_frame(rng, frozen, k, crc_len, poly, ebn0);
    const std::vector<int8_t> bytes = quantize(sent.received, scale);
    const DecodeJob job = decode_job(desc, 0, mask_bits, std::vector<uint8_t>(bytes.begin(), bytes.end()), {}, Build());
    if (job.record.status != ST_OK) return 1;
    const bool wrong = job.output != pack_bits(sent.codeword);
    const bool patterns = job.record.chase & CPL_CHASE_RAN;
    errors += wrong;
    false_ok += wrong && (job.record.flags & CPL_CRC_OK);
    plain_errors += patterns || wrong;
    ran += patterns;
    dump.write(sent);
  }
  std::printf("fixed %.3f %d %d %d %d %d\n", ebn0, errors, frames, plain_errors, false_ok, ran);
  return 0;
}

// frame errors at L = 1 of frames that carry a CRC; every point draws the same payloads and noise samples
int errors_l1(int n, int k, const std::vector<uint8_t>& frozen, const std::vector<uint8_t>& records, double scale,
              int frames, uint64_t seed, int crc_len, uint32_t poly, double ebn0) {
  const int length = 1 << n;
  Rng rng(seed);
  int errors = 0;
  for (int frame = 0; frame < frames; ++frame) {
    const Sent sent = send_frame(rng, frozen, k, crc_len, poly, ebn0);
    if (decode_l1(front_end(quantize(sent.received, scale), n, length, false), records, n) != sent.codeword) ++errors;
  }
  return errors;
}

// bisects Eb/N0 for the target frame-error rate at L = 1, then interpolates log FER between the two last points
int fer_point(int argc, char** argv) {
  if (argc < 13) return usage();
  const int n = std::atoi(argv[2]);
  const int k = std::atoi(argv[3]);
  const double design = std::atof(argv[4]);
  const double scale = std::atof(argv[5]);
  const int frames = std::atoi(argv[6]);
  const uint64_t seed = std::strtoull(argv[7], nullptr, 0);
  const int crc_len = std::atoi(argv[8]);
  const uint32_t poly = uint32_t(std::strtoul(argv[9], nullptr, 0));
  const double target = std::atof(argv[10]);
  double low = std::atof(argv[11]);
  double high = std::atof(argv[12]);
  if (n < 5 || n > 15 || k <= crc_len || k > (1 << n) || frames <= 0 || !(target > 0) || !(low < high)) return usage();

  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, design);
  const std::vector<uint8_t> records = compile_profile(frozen);
  auto point = [&](double ebn0) {
    const int errors = errors_l1(n, k, frozen, records, scale, frames, seed, crc_len, poly, ebn0);
    std::printf("fixed %.4f %d %d\n", ebn0, errors, frames);
    std::fflush(stdout);
    return double(errors) / frames;
  };
  double fer_low = point(low);
  double fer_high = point(high);
  if (fer_low <= target || fer_high > target) {
    std::fprintf(stderr, "FER %.4f at %.3f dB and %.4f at %.3f dB do not bracket %.4f\n", fer_low, low, fer_high,
                 high, target);
    return 1;
  }
  while (high - low > 0.01) {
    const double middle = (low + high) / 2;
    const double fer_middle = point(middle);
    if (fer_middle > target) {
      low = middle;
      fer_low = fer_middle;
    } else {
      high = middle;
      fer_high = fer_middle;
    }
  }
  double ebn0 = high;
  if (fer_high > 0) ebn0 = low + (high - low) * std::log(fer_low / target) / std::log(fer_low / fer_high);
  std::printf("fer %g at %.3f dB: (%d, %d) C=%d, design %.2f dB, %d frames a point, seed %llu\n", target, ebn0,
              1 << n, k, crc_len, design, frames, (unsigned long long)seed);
  return 0;
}

int mask(int argc, char** argv) {
  if (argc < 5) return usage();
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(std::atoi(argv[2]), std::atoi(argv[3]), std::atof(argv[4]));
  for (uint8_t bit : frozen) std::putchar('0' + bit);
  std::putchar('\n');
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) return usage();
  const std::string command = argv[1];
  if (command == "fer") return fer(argc, argv, false);
  if (command == "fer-list") return fer(argc, argv, true);
  if (command == "fer-chase") return fer_chase(argc, argv);
  if (command == "fer-point") return fer_point(argc, argv);
  if (command == "mask") return mask(argc, argv);
  return usage();
}
