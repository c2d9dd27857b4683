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
               "       model_tool mask N_LOG2 K DESIGN_SNR_DB\n");
  return 2;
}

// frames of random payloads, systematic codewords, BPSK over AWGN; the fixed-point decoder runs on
// round(y * SCALE) and the received values can be dumped for the floating-point model
int fer(int argc, char** argv) {
  if (argc < 9) return usage();
  const int n = std::atoi(argv[2]);
  const int k = std::atoi(argv[3]);
  const double design = std::atof(argv[4]);
  const double scale = std::atof(argv[5]);
  const int frames = std::atoi(argv[6]);
  const uint64_t seed = std::strtoull(argv[7], nullptr, 0);
  const double ebn0 = std::atof(argv[8]);
  const std::string prefix = argc > 9 ? argv[9] : "";
  const int length = 1 << n;

  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, design);
  const std::vector<uint8_t> records = compile_profile(frozen);
  Rng rng(seed);
  FILE* received_file = prefix.empty() ? nullptr : std::fopen((prefix + ".y").c_str(), "wb");
  FILE* codeword_file = prefix.empty() ? nullptr : std::fopen((prefix + ".cw").c_str(), "wb");
  if (!prefix.empty()) {
    FILE* mask_file = std::fopen((prefix + ".mask").c_str(), "wb");
    if (!received_file || !codeword_file || !mask_file) return 1;
    std::fwrite(frozen.data(), 1, frozen.size(), mask_file);
    std::fclose(mask_file);
  }

  int errors = 0;
  std::vector<float> received_float(length);
  for (int frame = 0; frame < frames; ++frame) {
    std::vector<uint8_t> payload(k);
    for (auto& bit : payload) bit = rng.next() & 1;
    const std::vector<uint8_t> codeword = encode_codeword(payload, frozen);
    const std::vector<double> received = bpsk_awgn(codeword, ebn0, double(k) / length, rng);
    const std::vector<int8_t> channel = front_end(quantize(received, scale), n, length, false);
    if (decode_l1(channel, records, n) != codeword) ++errors;
    if (received_file) {
      for (int i = 0; i < length; ++i) received_float[i] = float(received[i]);
      std::fwrite(received_float.data(), sizeof(float), length, received_file);
      std::fwrite(codeword.data(), 1, length, codeword_file);
    }
  }
  if (received_file) std::fclose(received_file);
  if (codeword_file) std::fclose(codeword_file);
  std::printf("fixed %.3f %d %d\n", ebn0, errors, frames);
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
  if (command == "fer") return fer(argc, argv);
  if (command == "mask") return mask(argc, argv);
  return usage();
}
