#include "data_env.h"

using namespace pcp;

// a decode at L = 1 and a noisy list decode at L = 4, each against the model
PCP_TEST(gates_list_decode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int n = 7;
  const int k = 48;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
  for (int list_size : {1, 4}) {
    const Descriptor d = code_desc(n, k, 1 << n, 11, 0, list_size);
    decode_frame(env, frozen, d, 2.0, name("gate-level decode", d));
  }
  env.finish(kLimit);
  check(env.records.size() == 2, "gate-level decode: %zu completion records, expected 2", env.records.size());
}
