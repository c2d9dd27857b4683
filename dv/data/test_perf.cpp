#include "data_env.h"

using namespace pcp;

namespace {

constexpr double kClockHz = 333e6;

// cycle at which each new record is seen, polled every few cycles
struct Arrivals {
  std::vector<uint64_t> decode;
  std::vector<uint64_t> encode;
};

void wait_records(DataEnv& env, unsigned count, Arrivals& arrivals, uint64_t limit) {
  const uint64_t end = env.tb.cycle() + limit;
  unsigned got = 0;
  while (got < count) {
    if (env.tb.cycle() > end) fatal("%u of %u records after %llu cycles", got, count, (unsigned long long)limit);
    const size_t before = env.records.size();
    got += env.drain();
    for (size_t i = before; i < env.records.size(); ++i)
      (env.records[i].c.type == 0 ? arrivals.decode : arrivals.encode).push_back(env.tb.cycle());
    if (got < count) env.tb.step(4);
  }
  env.check_cycles();
}

}  // namespace

// back-to-back (32768, 29492) frames at L = 1
PCP_TEST(perf_decode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int frames = 8;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(15, 29492, 4.5);
  const Descriptor d = code_desc(15, 29492, 1 << 15, 0);
  for (int frame = 0; frame < frames; ++frame) decode_frame(env, frozen, d, 4.75, "perf frame", false);
  const uint64_t bound = env.last_decode.bound;
  env.doorbell(true);
  Arrivals arrivals;
  wait_records(env, frames, arrivals, 4000000);

  double worst = 0;
  for (const CplRecord& r : env.records) worst = std::max(worst, double(r.c.cycles) / double(bound));
  const double span = double(arrivals.decode.back() - arrivals.decode.front());
  const double bits_per_cycle = 29492.0 * (frames - 1) / span;
  std::printf("perf: (32768, 29492) L=1 bound %llu cycles, worst decode cycles %.0f, ratio %.3f (target 1.1)\n",
              (unsigned long long)bound, worst * bound, worst);
  std::printf("perf: (32768, 29492) L=1 %.1f cycles per frame, %.3f Gbit/s at 333 MHz (target 1.0)\n",
              span / (frames - 1), bits_per_cycle * kClockHz / 1e9);
  check(worst <= 1.1, "decode cycles %.3f times the bound, target 1.1", worst);
  check(bits_per_cycle * kClockHz >= 1e9, "information throughput %.3f Gbit/s, target 1.0",
        bits_per_cycle * kClockHz / 1e9);
}

// back-to-back N = 32768 encode frames while the decoder loads
PCP_TEST(perf_encode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int frames = 8;
  const std::vector<uint8_t> enc_frozen = frozen_bhattacharyya(15, 27568, 4.0);
  const std::vector<uint8_t> dec_frozen = frozen_bhattacharyya(15, 29492, 4.5);
  for (int frame = 0; frame < frames; ++frame) {
    env.encode(enc_frozen, code_desc(15, 27568, 1 << 15, 24), random_bits(27568 - 24, env.rng), false, "perf encode");
    if (frame % 2 == 0) decode_frame(env, dec_frozen, code_desc(15, 29492, 1 << 15, 0), 4.75, "perf decode load", false);
  }
  env.doorbell(true);
  env.doorbell(false);
  Arrivals arrivals;
  wait_records(env, frames + frames / 2, arrivals, 4000000);
  const double span = double(arrivals.encode.back() - arrivals.encode.front());
  const double bits_per_cycle = 32768.0 * (frames - 1) / span;
  std::printf("perf: encoder N=32768 %.1f cycles per frame, %.2f coded bits per cycle (target 32)\n",
              span / (frames - 1), bits_per_cycle);
  check(bits_per_cycle >= 32, "encoder %.2f coded bits per cycle, target 32", bits_per_cycle);
}

// back-to-back (2048, 1723) frames with an 11-bit CRC at L = 4
PCP_TEST(perf_list_decode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int frames = 8;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(11, 1723, 4.25);
  const Descriptor d = code_desc(11, 1723, 1 << 11, 11, 0, 4);
  for (int frame = 0; frame < frames; ++frame) decode_frame(env, frozen, d, 4.25, name("perf list frame", d), false);
  const uint64_t bound = bound_list(compile_profile(frozen), 11, build().lanes, 4);
  check(env.last_decode.bound == bound, "the job model gives a bound of %llu cycles, bound_list %llu",
        (unsigned long long)env.last_decode.bound, (unsigned long long)bound);
  env.doorbell(true);
  Arrivals arrivals;
  wait_records(env, frames, arrivals, 4000000);

  double worst = 0;
  unsigned ok = 0;
  for (const CplRecord& r : env.records) {
    worst = std::max(worst, double(r.c.cycles) / double(bound));
    ok += r.c.status == ST_OK ? 1 : 0;
  }
  check(ok == unsigned(frames), "%u of %d list frames completed OK", ok, frames);
  std::printf("perf: (2048, 1723) C=11 L=4 bound %llu cycles, worst decode cycles %.0f, ratio %.3f (target 1.15)\n",
              (unsigned long long)bound, worst * bound, worst);
  check(worst <= 1.15, "list decode cycles %.3f times the bound, target 1.15", worst);
}

namespace {

// frames of the code at the given Eb/N0 whose outcome in the model is the one asked for
std::vector<std::vector<uint8_t>> chosen_frames(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d,
                                                double ebn0_db, bool chase_runs, int count) {
  std::vector<std::vector<uint8_t>> inputs;
  const double rate = double(d.k - d.crc_len) / d.e;
  for (int trial = 0; trial < 50 * count && int(inputs.size()) < count; ++trial) {
    const std::vector<uint8_t> payload = random_bits(d.k - d.crc_len, env.rng);
    const std::vector<uint8_t> info = attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init);
    const std::vector<uint8_t> codeword = encode_codeword(info, frozen);
    const std::vector<uint8_t> input = transmitted(awgn(codeword, ebn0_db, rate, env.rng()), d.e, false);
    const DecodeJob job = decode_job(d, 0, pack_bits(frozen), input, {}, build());
    const bool ran = job.record.chase & PCP_CPL_CHASE_RAN;
    if (job.record.status == ST_OK && ran == chase_runs && (chase_runs || (job.record.flags & PCP_CPL_FLAG_CRC_OK)))
      inputs.push_back(input);
  }
  if (int(inputs.size()) < count)
    fatal("%s: %zu of %d frames found at %.2f dB", name("perf search", d).c_str(), inputs.size(), count, ebn0_db);
  return inputs;
}

// decode cycles of each pattern attempt over its bound: the frame with Chase off, then on
double pattern_ratio(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d,
                     const std::vector<uint8_t>& input, unsigned& patterns) {
  Descriptor plain = d;
  plain.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
  env.decode(frozen, plain, input, true, name("perf frame, Chase off", plain));
  env.finish(kLimit);
  const Completion off = env.records.back().c;
  env.decode(frozen, d, input, true, name("perf frame, Chase on", d));
  const DecodeJob model = env.last_decode;
  env.finish(kLimit);
  const Completion on = env.records.back().c;
  patterns = model.record.attempts - 1;
  if (!check(off.status == ST_OK && on.status == ST_OK && on.attempts == model.record.attempts && patterns > 0,
             "%s: records %s and %s, ATTEMPTS %u", name("perf", d).c_str(), status_name(off.status).c_str(),
             status_name(on.status).c_str(), on.attempts))
    return 0;
  const double per_pattern = double(on.cycles - std::min(on.cycles, off.cycles)) / patterns;
  return per_pattern / double(model.attempt_bounds.back());
}

}  // namespace

// back-to-back (32768, 29492) frames at L = 1 with Chase enabled, on frames that pass at once
PCP_TEST(perf_chase_decode) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  const int frames = 8;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(15, 29492, 4.5);
  const Descriptor d = code_desc(15, 29492, 1 << 15, 11, chase_flags(4, 16));
  const std::vector<std::vector<uint8_t>> inputs = chosen_frames(env, frozen, d, 4.75, false, frames);
  for (const auto& input : inputs) env.decode(frozen, d, input, false, name("perf Chase frame", d));
  const uint64_t bound = env.last_decode.bound;
  env.doorbell(true);
  Arrivals arrivals;
  wait_records(env, frames, arrivals, 4000000);

  double worst = 0;
  for (const CplRecord& r : env.records) worst = std::max(worst, double(r.c.cycles) / double(bound));
  const double span = double(arrivals.decode.back() - arrivals.decode.front());
  const double bits_per_cycle = double(d.k - d.crc_len) * (frames - 1) / span;
  std::printf("perf: (32768, 29492) C=11 L=1 T=4 P=16 on frames that pass at once, bound %llu cycles, ratio %.3f"
              " (target 1.1)\n", (unsigned long long)bound, worst);
  std::printf("perf: (32768, 29492) C=11 L=1 T=4 P=16 %.1f cycles per frame, %.3f Gbit/s of payload at 333 MHz"
              " (target 1.0)\n", span / (frames - 1), bits_per_cycle * kClockHz / 1e9);
  check(worst <= 1.1, "decode cycles %.3f times the bound with Chase enabled, target 1.1", worst);
  check(bits_per_cycle * kClockHz >= 1e9, "payload throughput %.3f Gbit/s with Chase enabled, target 1.0",
        bits_per_cycle * kClockHz / 1e9);
}

// decode cycles of each pattern attempt over its bound, at L = 1 on (32768, 29492) and at L = 4
// on (2048, 1723)
PCP_TEST(perf_chase_patterns) {
  DataEnv env(AxiMemConfig::fast());
  env.power_on();
  env.start(4, 4, 5);
  struct Case {
    int n;
    int k;
    double design_db;
    double frame_db;
    int list_size;
    int t;
    double target;
  };
  const Case cases[] = {{15, 29492, 4.5, 4.25, 1, 2, 1.1}, {11, 1723, 4.25, 3.25, 4, 3, 1.15}};
  for (const Case& c : cases) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(c.n, c.k, c.design_db);
    const Descriptor d = code_desc(c.n, c.k, 1 << c.n, 11, chase_flags(c.t, 1 << c.t), c.list_size);
    const std::vector<uint8_t> input = chosen_frames(env, frozen, d, c.frame_db, true, 1)[0];
    unsigned patterns = 0;
    const double ratio = pattern_ratio(env, frozen, d, input, patterns);
    std::printf("perf: (%d, %d) C=11 L=%d %u pattern attempts, decode cycles per pattern %.3f times the bound"
                " (target %.2f)\n", 1 << c.n, c.k, c.list_size, patterns, ratio, c.target);
    check(ratio > 0 && ratio <= c.target, "(%d, %d) L = %d: pattern decode cycles %.3f times the bound, target %.2f",
          1 << c.n, c.k, c.list_size, ratio, c.target);
  }
}

// back-to-back frames with an 11-bit CRC: (2048, 1723) at L = 16 and (1024, 512) at L = 32
PCP_TEST(perf_list32_decode) {
  struct Case {
    int code;
    int list_size;
  };
  for (const Case& c : {Case{2, 16}, Case{0, 32}}) {
    DataEnv env(AxiMemConfig::fast());
    env.power_on();
    env.start(4, 4, 5);
    const int frames = 8;
    const TestCode& code = kTestCodes[c.code];
    const int length = 1 << code.n_log2;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(code.n_log2, code.k, code.design_db);
    const Descriptor d = code_desc(code.n_log2, code.k, length, 11, 0, c.list_size);
    for (int frame = 0; frame < frames; ++frame)
      decode_frame(env, frozen, d, code.frame_db, name("perf list frame", d), false);
    const uint64_t bound = bound_list(compile_profile(frozen), code.n_log2, build().lanes, c.list_size);
    check(env.last_decode.bound == bound, "the job model gives a bound of %llu cycles, bound_list %llu",
          (unsigned long long)env.last_decode.bound, (unsigned long long)bound);
    env.doorbell(true);
    Arrivals arrivals;
    wait_records(env, frames, arrivals, 8000000);

    double worst = 0;
    unsigned ok = 0;
    for (const CplRecord& r : env.records) {
      worst = std::max(worst, double(r.c.cycles) / double(bound));
      ok += r.c.status == ST_OK ? 1 : 0;
    }
    check(ok == unsigned(frames), "%u of %d list frames completed OK", ok, frames);
    const double span = double(arrivals.decode.back() - arrivals.decode.front());
    const double bits_per_cycle = double(code.k - 11) * (frames - 1) / span;
    std::printf("perf: (%d, %d) C=11 L=%d bound %llu cycles, worst decode cycles %.0f, ratio %.3f (target 1.15)\n",
                length, code.k, c.list_size, (unsigned long long)bound, worst * bound, worst);
    std::printf("perf: (%d, %d) C=11 L=%d %.1f cycles per frame, %.1f Mbit/s of payload at 333 MHz\n", length, code.k,
                c.list_size, span / (frames - 1), bits_per_cycle * kClockHz / 1e6);
    check(worst <= 1.15, "(%d, %d) L = %d: list decode cycles %.3f times the bound, target 1.15", length, code.k,
          c.list_size, worst);
  }
}

namespace {

// FER 1e-2 at L = 1 for (1024, 512) with the 11-bit CRC, from the model's fer-point search (2.797 dB)
constexpr double kAdaptive32Ebn0 = 2.80;

}  // namespace

// (1024, 512) with the 11-bit CRC near FER 1e-2 at L = 1, adaptive at Lmax = 32 and then plain at L = 1
PCP_TEST(perf_adaptive_l32) {
  DataEnv env(AxiMemConfig::fast(), 400000000);
  env.power_on();
  env.start(5, 4, 6);
  const int frames = 2000;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.5);
  const Descriptor adaptive = code_desc(10, 512, 1024, 11, PCP_FLAG_ADAPTIVE, 32);
  Descriptor plain = adaptive;
  plain.flags = 0;
  plain.list_size = 1;

  std::vector<std::vector<uint8_t>> inputs;
  for (int frame = 0; frame < frames; ++frame) {
    const std::vector<uint8_t> payload = random_bits(512 - 11, env.rng);
    const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, 11, plain.crc_poly, plain.crc_init), frozen);
    inputs.push_back(transmitted(awgn(codeword, kAdaptive32Ebn0, 501.0 / 1024, env.rng()), 1024, false));
  }

  auto run = [&](const Descriptor& d, const char* what, double& average, unsigned& retries, double& worst) {
    const size_t first_record = env.records.size();
    retries = 0;
    std::vector<uint64_t> bounds;
    for (const auto& input : inputs) {
      env.decode(frozen, d, input, false, what);
      retries += env.last_decode.record.attempts == 2;
      bounds.push_back(env.last_decode.bound);
    }
    env.doorbell(true);
    env.finish(400000000);
    uint64_t sum = 0;
    unsigned counted = 0;
    worst = 0;
    for (size_t i = first_record; i < env.records.size(); ++i) {
      const Completion& c = env.records[i].c;
      if (c.status != ST_OK) continue;
      sum += c.cycles;
      worst = std::max(worst, double(c.cycles) / double(bounds.at(i - first_record)));
      ++counted;
    }
    check(counted == unsigned(frames), "%s: %u of %d records OK", what, counted, frames);
    average = counted ? double(sum) / counted : 0;
  };
  double adaptive_average = 0, plain_average = 0, adaptive_worst = 0, plain_worst = 0;
  unsigned retries = 0, plain_retries = 0;
  run(adaptive, "perf adaptive Lmax 32 frame", adaptive_average, retries, adaptive_worst);
  run(plain, "perf L = 1 frame", plain_average, plain_retries, plain_worst);

  const double ratio = plain_average > 0 ? adaptive_average / plain_average : 0;
  std::printf("perf: (1024, 512) C=11 adaptive Lmax=32 at %.2f dB, %d frames, %u retried, average decode cycles %.1f"
              " over %.1f at L=1, ratio %.3f\n",
              kAdaptive32Ebn0, frames, retries, adaptive_average, plain_average, ratio);
  std::printf("perf: (1024, 512) C=11 worst decode cycles over the bound of the attempts, %.3f adaptive and %.3f at"
              " L=1\n", adaptive_worst, plain_worst);

  // about 20 of 2,000 frames fail at L = 1 at this point
  check(retries >= 5 && retries <= 60, "%u of %d adaptive jobs retried at the FER 1e-2 point", retries, frames);
  check(plain_retries == 0, "%u jobs at L = 1 report two attempts", plain_retries);
}

namespace {

// the build with packed decode, as the specification defines it
Build packed_target() {
  Build b = build();
  b.pack_decode_en = true;
  return b;
}

// a packed job of the given frames, checked in full by the environment against the model
uint64_t queue_packed(DataEnv& env, const std::vector<uint8_t>& frozen, Descriptor d,
                      const std::vector<std::vector<uint8_t>>& inputs, const std::string& what) {
  env.make_room(true);
  d.frames = uint8_t(inputs.size() - 1);
  d.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  const std::vector<uint8_t> mask = pack_bits(frozen);
  std::vector<uint8_t> input;
  for (const auto& frame : inputs) input.insert(input.end(), frame.begin(), frame.end());
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = env.place(input, input.size(), false, 1);
  const DecodeJob job = decode_job(d, 0, mask, input, {}, packed_target(), true);
  Expect e;
  e.record = job.record;
  e.output = job.output;
  e.bound = job.bound;
  e.check_output = job.record.status == ST_OK;
  d.out_addr = env.place({}, decode_out_bytes(d, int(inputs.size())), false, 1, &e.out);
  const uint16_t index = env.put(true, d, e);
  env.mem.wr8(env.entry_addr(env.dec, index, kDescBytes) + PCP_DESC_FRAMES, d.frames);
  JobInfo& j = env.info[d.tag];
  j.bound = job.bound;
  j.what = what;
  j.start_cycle = env.tb.cycle();
  return job.bound;
}

}  // namespace

// Packed decode jobs of 32 frames at N = 32, 64, 128 and 256 and of (1024, 512), K = N/2, against the
// packed bound, and frames per 1,000 cycles from the doorbell to the last record beside the same
// frames as single jobs, at the default memory latency
PCP_TEST(perf_packed_decode) {
  struct Row {
    int n;
    int k;
    int crc_len;
  };
  const Row rows[] = {{5, 16, 6}, {6, 32, 11}, {7, 64, 11}, {8, 128, 11}, {10, 512, 11}};
  const int frames = 32;
  const int jobs = 4;
  for (const Row& row : rows) {
    DataEnv env(AxiMemConfig::fast());
    env.power_on();
    env.start(8, 4, 8, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN | PCP_CTRL_PACK_EN);
    const uint32_t cap = env.rd(PCP_CAP);
    check(cap & PCP_CAP_PACK_DEC_EN, "CAP %08x: bit 19 reads 0, so packed decode jobs complete UNSUPPORTED", cap);
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(row.n, row.k, 2.0);
    const Descriptor d = code_desc(row.n, row.k, 1 << row.n, row.crc_len);
    const double rate = double(row.k - row.crc_len) / d.e;
    std::vector<std::vector<uint8_t>> inputs;
    for (int f = 0; f < frames * jobs; ++f) {
      const std::vector<uint8_t> payload = random_bits(row.k - row.crc_len, env.rng);
      const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, row.crc_len, d.crc_poly, d.crc_init), frozen);
      inputs.push_back(transmitted(awgn(codeword, 3.0, rate, env.rng()), d.e, false));
    }
    char label[64];
    std::snprintf(label, sizeof label, "(%d, %d) C=%d", 1 << row.n, row.k, row.crc_len);

    // packed jobs, then the same frames as single jobs
    uint64_t bound = 0;
    for (int job = 0; job < jobs; ++job)
      bound = queue_packed(env, frozen, d,
                           std::vector<std::vector<uint8_t>>(inputs.begin() + job * frames,
                                                             inputs.begin() + (job + 1) * frames),
                           std::string("perf packed ") + label);
    uint64_t start = env.tb.cycle();
    env.doorbell(true);
    Arrivals arrivals;
    wait_records(env, jobs, arrivals, 4000000);
    const double packed_span = double(arrivals.decode.back() - start);
    double worst = 0;
    unsigned ok = 0;
    for (const CplRecord& r : env.records) {
      worst = std::max(worst, double(r.c.cycles) / double(bound));
      ok += r.c.status == ST_OK ? 1 : 0;
    }

    const size_t first_single = env.records.size();
    for (const auto& input : inputs) env.decode(frozen, d, input, false, std::string("perf single ") + label);
    start = env.tb.cycle();
    env.doorbell(true);
    Arrivals singles;
    wait_records(env, frames * jobs, singles, 8000000);
    const double single_span = double(singles.decode.back() - start);
    unsigned single_ok = 0;
    for (size_t i = first_single; i < env.records.size(); ++i) single_ok += env.records[i].c.status == ST_OK ? 1 : 0;
    check(single_ok == unsigned(frames * jobs), "%s: %u of %d single jobs OK", label, single_ok, frames * jobs);

    const double single_rate = 1000.0 * frames * jobs / single_span;
    if (!check(ok == unsigned(jobs), "%s: %u of %d packed jobs of %d frames OK, so no packed figure is measured",
               label, ok, jobs, frames)) {
      std::printf("perf: %s packed F=%d not measured; single jobs %.1f frames per 1,000 cycles\n", label, frames,
                  single_rate);
      continue;
    }
    const double packed_rate = 1000.0 * frames * jobs / packed_span;
    std::printf("perf: %s packed F=%d bound %llu cycles, worst decode cycles %.0f, ratio %.3f (target 1.1)\n", label,
                frames, (unsigned long long)bound, worst * double(bound), worst);
    std::printf("perf: %s packed F=%d %.1f frames per 1,000 cycles end to end, single jobs %.1f%s\n", label, frames,
                packed_rate, single_rate, row.n == 5 ? " (target 160 packed)" : "");
    check(worst <= 1.1, "%s: packed decode cycles %.3f times the packed bound, target 1.1", label, worst);
    if (row.n == 5)
      check(packed_rate >= 160, "%s: %.1f packed frames per 1,000 cycles, target 160", label, packed_rate);
  }
}
