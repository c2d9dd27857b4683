#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vpcp_crc_par.h"
#include "verilated.h"

static uint32_t crc_ref(const std::vector<int>& bits, uint32_t poly, int len, uint32_t init) {
  if (len == 0) return 0;
  uint32_t mask = (len == 32) ? ~0u : ((1u << len) - 1);
  uint32_t r = init & mask;
  poly &= mask;
  for (int b : bits) {
    int t = b ^ ((r >> (len - 1)) & 1);
    r = (r << 1) & mask;
    if (t) r ^= poly;
  }
  return r;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vpcp_crc_par dut;
  const int width = WIDTH;
  std::mt19937_64 rng(1);
  uint64_t cycle = 0;
  auto tick = [&]() {
    dut.clk_i = 0;
    dut.eval();
    dut.clk_i = 1;
    dut.eval();
    cycle++;
  };
  int passed = 0, failed = 0;

  // data offered while reset is held must not be taken
  dut.rst_ni = 0;
  dut.init_i = 0;
  dut.data_valid_i = 1;
  dut.data_bits_i = width;
  bool ready_in_reset = false;
  for (int i = 0; i < 2; i++) {
    dut.clk_i = 0;
    dut.eval();
    ready_in_reset |= dut.data_ready_o;
    tick();
  }
  if (ready_in_reset) {
    failed++;
    printf("data ready in reset\n");
  } else {
    passed++;
  }
  dut.data_valid_i = 0;
  dut.rst_ni = 1;
  tick();
  for (int trial = 0; trial < 400; trial++) {
    int len = rng() % 25;
    if (trial < 25) len = trial;
    uint32_t poly = rng() & 0xffffff;
    uint32_t seed = rng() & 0xffffff;
    int nbits = 1 + rng() % (trial % 4 == 0 ? 40 : 700);
    std::vector<int> bits(nbits);
    for (auto& b : bits) b = rng() & 1;
    dut.init_i = 1;
    dut.poly_i = poly;
    dut.len_i = len;
    dut.seed_i = seed;
    tick();
    dut.init_i = 0;
    size_t pos = 0;
    uint64_t start = cycle;
    while (pos < bits.size()) {
      int chunk = (rng() % 3 == 0) ? (rng() % (width + 1)) : width;
      if (chunk > (int)(bits.size() - pos)) chunk = bits.size() - pos;
      uint64_t word[2] = {0, 0};
      for (int i = 0; i < chunk; i++) word[i / 64] |= (uint64_t)bits[pos + i] << (i % 64);
      for (int i = chunk; i < width; i++) word[i / 64] |= (uint64_t)(rng() & 1) << (i % 64);
      while (rng() % 4 == 0) tick();
      dut.data_valid_i = 1;
#if WIDTH > 32
      dut.data_i = word[0];
#else
      dut.data_i = (uint32_t)word[0];
#endif
      dut.data_bits_i = chunk;
      dut.eval();
      while (!dut.data_ready_o) {
        tick();
        if (cycle - start > 100000) break;
      }
      tick();
      dut.data_valid_i = 0;
      pos += chunk;
    }
    dut.eval();
    while (!dut.idle_o && cycle - start < 100000) tick();
    uint32_t want = crc_ref(bits, poly, len, seed);
    if (dut.idle_o && dut.crc_o == want) {
      passed++;
    } else {
      failed++;
      if (failed < 10)
        printf("crc mismatch trial %d len %d bits %d: got %06x want %06x\n", trial, len, nbits,
               dut.crc_o, want);
    }
  }
  printf("crc width %d: %d passed, %d failed\n", width, passed, failed);
  return failed ? 1 : 0;
}
