#include <cstdlib>
#include <fstream>

#include "data_env.h"

using namespace pcp;

namespace {

struct EncodeCase {
  Descriptor desc;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> payload;
  std::vector<std::pair<uint64_t, size_t>> pieces;
};

EncodeCase encode_case(DataEnv& env, int n, int k, int e, int crc_len, bool puncture, bool doorbell = true,
                       uint16_t extra_flags = 0) {
  EncodeCase c;
  c.frozen = e == (1 << n) ? frozen_bhattacharyya(n, k, double(env.rng() % 5))
                           : rate_matched_mask(n, k, e, puncture, double(env.rng() % 5));
  c.desc = code_desc(n, k, e, crc_len, uint16_t((puncture ? PCP_FLAG_PUNCTURE : 0) | extra_flags));
  c.desc.crc_poly |= uint32_t(env.rng()) << 24;
  c.desc.crc_init = crc_len ? uint32_t(env.rng()) : 0;
  c.payload = random_bits(k - crc_len, env.rng);
  env.encode(c.frozen, c.desc, c.payload, doorbell, name("encode", c.desc));
  c.pieces = env.last_out_pieces;
  return c;
}

std::string bit_text(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text += char('0' + bit);
  return text.empty() ? "-" : text;
}

}  // namespace

PCP_TEST(encode_every_n) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    const int odd_e = (length / 2 + 1 + int(env.rng() % (length / 2 - 2))) | 1;
    encode_case(env, n, 1, length, 0, false);
    encode_case(env, n, length - 1, length, 24, false);
    encode_case(env, n, length, length, int(env.rng() % 25), false);
    for (bool puncture : {false, true}) {
      const int k = 1 + int(env.rng() % odd_e);
      encode_case(env, n, k, odd_e, k > 12 ? int(env.rng() % 12) : 0, puncture);
    }
    jobs += 5;
    if (jobs % 10 == 0) env.finish(kLimit);
  }
  env.finish(kLimit);
}

PCP_TEST(encode_crc_lengths) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int crc_len = 0; crc_len <= 24; ++crc_len) {
    for (int variant = 0; variant < 3; ++variant) {
      Descriptor d = code_desc(8, 100 + variant * 50, 256, crc_len);
      if (variant > 0 && crc_len > 0) d.crc_poly = (uint32_t(env.rng()) | 1u) & ((1u << crc_len) - 1);
      d.crc_poly |= uint32_t(env.rng()) << 25;
      d.crc_init = variant == 2 ? uint32_t(env.rng()) : 0;
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, d.k, 2.0);
      env.encode(frozen, d, random_bits(d.k - crc_len, env.rng), true, name("CRC sweep", d));
    }
    env.finish(kLimit);
  }
}

PCP_TEST(encode_back_to_back) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  const int ns[] = {15, 5, 11, 15, 7, 13, 6, 15, 9, 12, 5, 14};
  for (int n : ns) {
    const int length = 1 << n;
    const int k = 1 + int(env.rng() % length);
    encode_case(env, n, k, length, k > 24 ? int(env.rng() % 25) : 0, false, false);
  }
  env.doorbell(false);
  env.finish(kLimit);
}

// both engines at once under random latency, backpressure and reordering
PCP_TEST(encode_decode_together) {
  DataEnv env(AxiMemConfig::stress());
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (int round = 0; round < 10; ++round) {
    const int n = 5 + int(env.rng() % 11);
    const int length = 1 << n;
    const int k = 1 + int(env.rng() % length);
    encode_case(env, n, k, length, k > 24 ? 16 : 0, false, true,
                uint16_t((round % 2 ? PCP_FLAG_IN_SG : 0) | (round % 3 ? PCP_FLAG_OUT_SG : 0)));
    const int dn = 5 + int(env.rng() % 11);
    const int dk = 1 + int(env.rng() % (1 << dn));
    decode_frame(env, frozen_bhattacharyya(dn, dk, 2.0), code_desc(dn, dk, 1 << dn, dk > 24 ? 11 : 0), 2.0,
                 "decode beside the encoder");
    jobs += 2;
    if (jobs % 8 == 0) env.finish(kLimit);
  }
  env.finish(kLimit);
}

// the block's own codeword, sent noiseless, decodes to the payload
PCP_TEST(encode_then_decode) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  for (int n = 5; n <= 15; ++n) {
    const int length = 1 << n;
    const bool puncture = n % 2 == 0;
    const int e = n % 3 == 0 ? length : (length / 2 + 1 + int(env.rng() % (length / 2 - 2))) | 1;
    const int k = 1 + int(env.rng() % e);
    const int crc_len = k > 24 ? int(env.rng() % 25) : 0;
    EncodeCase c = encode_case(env, n, k, e, crc_len, puncture && e < length);
    env.finish(kLimit);
    const std::vector<uint8_t> sent = unpack_bits(env.output_of(c.pieces), e);
    std::vector<uint8_t> input(e);
    for (int i = 0; i < e; ++i) {
      const int magnitude = 1 + int(env.rng() % 127);
      input[i] = uint8_t(sent[i] ? -magnitude : magnitude);
    }
    Descriptor d = c.desc;
    d.flags &= PCP_FLAG_PUNCTURE;
    env.decode(c.frozen, d, input, true, name("decode of the encoder output", d));
    check(env.last_decode.output == pack_bits(c.payload), "%s: the model does not return the payload",
          name("encode then decode", d).c_str());
    env.finish(kLimit);
  }
}

// the block's encoder outputs against the galois reference
PCP_TEST(encode_galois) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  std::vector<EncodeCase> cases;
  for (int n = 5; n <= 15; n += 2) {
    const int length = 1 << n;
    const int e = n == 9 ? (length - 3) : length;
    const int k = 1 + int(env.rng() % e);
    cases.push_back(encode_case(env, n, k, e, k > 24 ? int(env.rng() % 25) : 0, false));
  }
  env.finish(kLimit);

  const char* build_dir = std::getenv("PCP_DATA_BUILD");
  const std::string path = std::string(build_dir ? build_dir : "build/data") + "/gf2_rtl.txt";
  std::ofstream out(path);
  for (const EncodeCase& c : cases) {
    const Descriptor& d = c.desc;
    const std::vector<uint8_t> seen = unpack_bits(env.output_of(c.pieces), d.e);
    out << int(d.n_log2) << ' ' << d.e << ' ' << ((d.flags & PCP_FLAG_PUNCTURE) ? 1 : 0) << ' ' << int(d.crc_len)
        << ' ' << d.crc_poly << ' ' << d.crc_init << ' ' << bit_text(c.frozen) << ' ' << bit_text(c.payload) << ' '
        << bit_text(seen) << '\n';
  }
  out.close();
  const char* python = std::getenv("PCP_PYTHON");
  const std::string command = std::string(python ? python : "python3") + " dv/model/gf2_reference.py check " + path;
  check(std::system(command.c_str()) == 0, "encoder outputs differ from the galois reference (%s)", command.c_str());
}
