#include <functional>

#include "data_env.h"

using namespace pcp;

namespace pcp {

// the specification's bound on the addresses of a failed transfer, checked beside the error timing
// tests
std::function<void()> watch_stop(DataEnv& env, bool write, unsigned id, const std::vector<std::pair<uint64_t, size_t>>& data,
                                 uint64_t list_lo, uint64_t list_hi, const std::string& what);

}  // namespace pcp

namespace {

enum class Stage { compile, load, decode, select, write_back };

const char* stage_name(Stage stage) {
  switch (stage) {
    case Stage::compile:
      return "compile";
    case Stage::load:
      return "load";
    case Stage::decode:
      return "decode";
    case Stage::select:
      return "select";
    default:
      return "write-back";
  }
}

std::vector<uint8_t> alternating_mask(int n) {
  std::vector<uint8_t> frozen(size_t(1) << n);
  for (size_t i = 0; i < frozen.size(); ++i) frozen[i] = i & 1;
  return frozen;
}

// beats of LLR reads (ID 2) accepted since a point in the log
unsigned llr_beats(DataEnv& env, size_t since) {
  unsigned beats = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    if (!a.write && a.id == 2) beats += a.beats;
  }
  return beats;
}

}  // namespace

// a four-slot job fails in each stage, and the jobs behind it with other profiles complete
PCP_TEST(stage_errors) {
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);
  const std::vector<uint8_t> big = alternating_mask(15);
  const Descriptor big_desc = code_desc(15, mask_weight(big), 1 << 15, 0);

  for (Stage stage : {Stage::compile, Stage::load, Stage::decode, Stage::select, Stage::write_back}) {
    const std::string what = std::string("four-slot job failing in ") + stage_name(stage);
    const bool aborted = stage == Stage::decode || stage == Stage::select;

    // for the select stage, a long codeword write-back ahead of the job is held on the W channel, so the job
    // waits after its decode for the selector
    const unsigned saved_w_ready = env.mem.config().w_ready_pct;
    if (stage == Stage::select) {
      env.mem.config().w_ready_pct = 0;
      const std::vector<uint8_t> ahead = frozen_bhattacharyya(15, 30000, 4.0);
      decode_frame(env, ahead, code_desc(15, 30000, 1 << 15, 0, PCP_FLAG_OUT_CODEWORD), -1.0,
                   "codeword write-back held ahead of the select abort");
    }
    const size_t since = env.mem.log().size();
    decode_frame(env, big, big_desc, 1.0, what, false, aborted);
    const uint16_t index = env.dec_expect.back().index;
    const uint64_t bound = env.last_decode.bound;
    const uint64_t big_mask_addr = env.last_mask_addr;
    Expect& expect = env.dec_expect.back();
    int handle = -1;
    std::function<void()> check_stop;
    if (stage == Stage::compile) {
      handle = env.mem.add_error(env.last_mask_addr, 4096, RESP_SLVERR, true, false);
      check_stop = watch_stop(env, false, 1, {{env.last_mask_addr, 4096}}, 0, 0, what + ", mask read");
    }
    if (stage == Stage::load) {
      handle = env.mem.add_error(env.last_in_addr + 9000, 16, RESP_DECERR, true, false);
      check_stop = watch_stop(env, false, 2, {{env.last_in_addr, big_desc.e}}, 0, 0, what + ", LLR read");
    }
    if (stage == Stage::write_back) {
      handle = env.mem.add_error(env.last_out_addr + 100, 1, RESP_SLVERR, false, true);
      check_stop = watch_stop(env, true, 2, env.last_out_pieces, 0, 0, what + ", result write");
    }
    if (!aborted) {
      expect.record.status = ST_DMA_ERROR;
      expect.record.flags = 0;
      expect.record.list_used = stage == Stage::write_back ? 1 : 0;
      expect.record.attempts = stage == Stage::write_back ? 1 : 0;
      expect.check_output = false;
    }

    // two jobs with other profiles behind it
    for (int k : {300, 700}) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, k, 2.0);
      decode_frame(env, frozen, code_desc(10, k, 1024, 8), 3.0, what + ", job behind it", false);
    }
    env.doorbell(true);

    if (aborted) {
      const unsigned need = (big_desc.e + 15) / 16;
      env.tb.wait_until([&] { return llr_beats(env, since) >= need && env.mem.rd_outstanding(2) == 0; }, 400000,
                        "the LLR load of the four-slot job");
      env.tb.step(stage == Stage::decode ? 200 : bound + bound / 4);
      env.wr(PCP_DEC_ABORT, index);
      env.mem.config().w_ready_pct = saved_w_ready;
    }
    env.finish(4000000);
    if (handle >= 0) env.mem.remove_error(handle);
    if (check_stop) check_stop();

    // the compile that failed left no profile behind, so the next job of that profile compiles again
    if (stage == Stage::load) {
      unsigned mask_reads = 0;
      for (size_t i = since; i < env.mem.log().size(); ++i) {
        const AxiAccess& a = env.mem.log()[i];
        mask_reads += !a.write && a.id == 1 && a.addr + 16 > big_mask_addr && a.addr < big_mask_addr + 4096 ? 1 : 0;
      }
      check(mask_reads > 0, "the profile whose compile failed was hit afterwards");
    }
  }
}

// a long result write-back behind encoder traffic, then a short job
PCP_TEST(long_write_back) {
  AxiMemConfig config = AxiMemConfig::stress();
  config.w_ready_pct = 15;
  config.aw_ready_pct = 40;
  DataEnv env(config);
  env.power_on();
  env.start(3, 3, 4);
  const std::vector<uint8_t> enc_frozen = frozen_bhattacharyya(15, 27568, 4.0);
  for (int frame = 0; frame < 3; ++frame)
    env.encode(enc_frozen, code_desc(15, 27568, 1 << 15, 24), random_bits(27568 - 24, env.rng), true,
               "encoder traffic");
  const std::vector<uint8_t> long_frozen = frozen_bhattacharyya(15, 29492, 4.5);
  decode_frame(env, long_frozen, code_desc(15, 29492, 1 << 15, 0), 4.75, "long job", false);
  const std::vector<uint8_t> short_frozen = frozen_bhattacharyya(6, 40, 2.0);
  for (int frame = 0; frame < 3; ++frame)
    decode_frame(env, short_frozen, code_desc(6, 40, 64, 6), 3.0, "short job behind it", false);
  env.doorbell(true);
  env.finish(6000000);
}

// a shortened job whose right spine ends in a length-2 leaf, with short jobs right behind it:
// selection of the long job still reads every partial-sum stage while the next job decodes
PCP_TEST(select_interlock) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 5);
  std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 700, 2.0);
  frozen[1022] = 0;
  frozen[1023] = 1;
  int k = 0;
  for (uint8_t bit : frozen) k += bit ? 0 : 1;
  check(compile_profile(frozen).back() == REC_LEAF_IF, "the long job's last leaf is not the length-2 leaf");
  const std::vector<uint8_t> short_frozen = frozen_bhattacharyya(5, 16, 2.0);
  for (int round = 0; round < 4; ++round) {
    const Descriptor d = code_desc(10, k, 1023, 11, PCP_FLAG_OUT_CODEWORD);
    decode_frame(env, frozen, d, 3.0, name("long shortened job", d), false);
    for (int frame = 0; frame < 3; ++frame) {
      const Descriptor s = code_desc(5, 16, 32, 0, round & 1 ? PCP_FLAG_OUT_CODEWORD : 0);
      decode_frame(env, short_frozen, s, frame == 0 ? 1.0 : -1, name("short job behind it", s), false);
    }
    env.doorbell(true);
    env.finish(kLimit);
  }
}
