#include "top_env.h"

using namespace pcp;

namespace {

struct CodeSpec {
  unsigned n_log2, k, e, crc;
  uint16_t flags;
};

// small codes, with shortening and puncturing
const CodeSpec kCodes[] = {
    {5, 16, 32, 0, 0},
    {5, 20, 32, 6, 0},
    {6, 32, 64, 6, 0},
    {7, 64, 128, 11, 0},
    {8, 128, 256, 16, PCP_FLAG_OUT_CODEWORD},
    {8, 100, 200, 11, 0},
    {9, 400, 512, 24, 0},
    {9, 256, 480, 16, PCP_FLAG_PUNCTURE},
    {10, 512, 1024, 16, 0},
    {10, 860, 1000, 24, 0},
    {10, 512, 900, 0, PCP_FLAG_PUNCTURE | PCP_FLAG_OUT_CODEWORD},
};

Code code_of(const CodeSpec& s, uint16_t profile_id) {
  bool punct = s.flags & PCP_FLAG_PUNCTURE;
  // a punctured code is built at full length, shortening needs the tail frozen
  Code c = make_code(s.n_log2, s.k, punct ? (1u << s.n_log2) : s.e, s.crc, profile_id);
  c.desc.e = uint16_t(s.e);
  return c;
}

unsigned count_id(Env& env, bool write, unsigned id) {
  unsigned n = 0;
  for (auto& a : env.mem.log())
    if (a.write == write && a.id == id) n++;
  return n;
}

void run_codes(bool decode, const AxiMemConfig& cfg, unsigned repeat) {
  Env env(cfg, 4000000);
  env.power_on();
  env.start(3, 3, 4);
  uint32_t tag = decode ? 0xDE000000 : 0xE0000000;
  unsigned outstanding = 0;
  for (unsigned r = 0; r < repeat; r++)
    for (size_t i = 0; i < sizeof kCodes / sizeof kCodes[0]; i++) {
      Code c = code_of(kCodes[i], uint16_t(i + 1));
      Env::JobOpts o;
      o.flags = decode ? kCodes[i].flags : kCodes[i].flags & PCP_FLAG_PUNCTURE;
      env.put_job(decode, c, tag++, o);
      if (++outstanding == 4) {
        env.collect(outstanding);
        outstanding = 0;
      }
    }
  env.collect(outstanding);
  env.wait_idle();
}

}  // namespace

PCP_TEST(decode_small) { run_codes(true, AxiMemConfig::fast(), 1); }
PCP_TEST(encode_small) { run_codes(false, AxiMemConfig::fast(), 1); }
PCP_TEST(decode_stress_memory) { run_codes(true, AxiMemConfig::stress(), 2); }
PCP_TEST(encode_stress_memory) { run_codes(false, AxiMemConfig::stress(), 2); }

// decode and encode records interleave; each engine keeps its own order
PCP_TEST(decode_encode_interleave) {
  Env env(AxiMemConfig::stress(), 4000000);
  env.power_on();
  env.start(4, 4, 5);
  unsigned jobs = 0;
  for (unsigned round = 0; round < 4; round++) {
    for (unsigned i = 0; i < 6; i++) {
      size_t which = env.rng() % (sizeof kCodes / sizeof kCodes[0]);
      const CodeSpec& s = kCodes[which];
      bool decode = env.rng() % 2;
      Code c = code_of(s, uint16_t(1 + which));
      Env::JobOpts o;
      o.flags = decode ? s.flags : s.flags & PCP_FLAG_PUNCTURE;
      o.doorbell = false;
      env.put_job(decode, c, 0x11000 + jobs++, o);
      if (env.rng() % 4 == 0) env.put_invalid(env.rng() % 2, 0x12000 + jobs++);
    }
    env.doorbell(true);
    env.doorbell(false);
    env.collect(unsigned(env.dec_expect.size() + env.enc_expect.size()));
  }
  unsigned switches = 0;
  for (size_t i = 1; i < env.records.size(); i++)
    if (env.records[i].c.type != env.records[i - 1].c.type) switches++;
  check(switches >= 4, "only %u changes of engine among %zu records", switches, env.records.size());
  env.wait_idle();
}

// scatter lists on the input and the output, with pieces at any byte address
PCP_TEST(scatter_lists) {
  Env env(AxiMemConfig::stress(), 4000000);
  env.power_on();
  env.start(3, 3, 4);
  unsigned tag = 0x5C000;
  for (unsigned i = 0; i < 16; i++) {
    const CodeSpec& s = kCodes[i % (sizeof kCodes / sizeof kCodes[0])];
    bool decode = i % 2 == 0;
    Env::JobOpts o;
    o.flags = decode ? s.flags : s.flags & PCP_FLAG_PUNCTURE;
    o.in_sg = i % 4 != 3;
    o.out_sg = i % 4 != 0;
    o.pieces = 1 + unsigned(env.rng() % 5);
    env.put_job(decode, code_of(s, uint16_t(20 + i)), tag++, o);
    if (i % 4 == 3) env.collect(4);
  }
  env.wait_idle();
}

// every buffer and list starts just below a 4 KB boundary
PCP_TEST(buffers_across_4k) {
  Env env(AxiMemConfig::stress(), 4000000);
  env.power_on();
  env.start(3, 3, 4);
  env.straddle = true;
  for (unsigned i = 0; i < 12; i++) {
    const CodeSpec& s = kCodes[4 + i % 7];
    bool decode = i % 3 != 1;
    Env::JobOpts o;
    o.flags = decode ? s.flags : s.flags & PCP_FLAG_PUNCTURE;
    o.in_sg = i % 4 == 2;
    o.out_sg = i % 4 == 3;
    env.put_job(decode, code_of(s, uint16_t(4 + i % 7)), 0x4C000 + i, o);
    if (i % 4 == 3) env.collect(4);
  }
  env.wait_idle();
}

// the walker never reads past an entry with the last flag
PCP_TEST(scatter_last_entry) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[8], 3);
  for (unsigned i = 0; i < 4; i++) {
    bool decode = i % 2 == 0;
    Env::JobOpts o;
    o.in_sg = true;
    o.pieces = 1 + i;
    o.doorbell = false;
    uint16_t index = env.put_job(decode, c, 0x1A00 + i, o);
    // memory past the list is unmapped
    Ring& r = decode ? env.dec : env.enc;
    uint64_t list = env.mem.rd64(env.entry_addr(r, index, kDescBytes) + 0x20);
    unsigned entries = 0;
    while (!(env.mem.rd32(list + 16 * entries + 12) & 1)) entries++;
    env.mem.add_error(list + 16 * (entries + 1), 64, RESP_DECERR);
    env.doorbell(decode);
    env.collect(1);
  }
  env.wait_idle();
}

// zero-length entries and lists that end early complete SG_ERROR
PCP_TEST(scatter_errors) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[8], 4);
  for (unsigned i = 0; i < 8; i++) {
    bool decode = i % 2 == 0;
    bool zero = i < 4;
    Env::JobOpts o;
    o.in_sg = i % 4 < 2;
    o.out_sg = !o.in_sg;
    o.pieces = 3;
    o.doorbell = false;
    uint16_t index = env.put_job(decode, c, 0x1B00 + i, o);
    Ring& r = decode ? env.dec : env.enc;
    uint64_t list = env.mem.rd64(env.entry_addr(r, index, kDescBytes) + (o.in_sg ? 0x20 : 0x28));
    unsigned entries = 0;
    while (!(env.mem.rd32(list + 16 * entries + 12) & 1)) entries++;
    if (zero) {
      env.mem.wr32(list + 16 * std::min(1u, entries) + 8, 0);
    } else if (entries == 0) {
      // a single entry loses half its piece, so the list ends before the buffer
      env.mem.wr32(list + 8, env.mem.rd32(list + 8) / 2);
    } else {
      env.mem.wr32(list + 16 * (entries - 1) + 12, 1);
    }
    Expect& e = (decode ? env.dec_expect : env.enc_expect).back();
    e.record.status = ST_SG_ERROR;
    e.record.flags = 0;
    if (o.in_sg) e.record.list_used = e.record.attempts = 0;
    e.check_output = false;
    env.doorbell(decode);
    env.collect(1);
  }
  env.wait_idle();
}

namespace {

// an error response on one buffer of a job; the job behind it completes normally
void buffer_error(bool decode, unsigned which, unsigned resp) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[8], uint16_t(40 + which));
  Env::JobOpts o;
  o.doorbell = false;
  o.in_sg = which == 3;
  uint16_t index = env.put_job(decode, c, 0xBAD0 + which, o);
  Ring& r = decode ? env.dec : env.enc;
  uint64_t entry = env.entry_addr(r, index, kDescBytes);
  uint64_t addr = env.mem.rd64(entry + (which == 0 ? 0x18 : which == 2 ? 0x28 : 0x20));
  Expect& e = (decode ? env.dec_expect : env.enc_expect).back();
  e.record.status = ST_DMA_ERROR;
  e.record.flags = 0;
  if (which != 2) e.record.list_used = e.record.attempts = 0;
  e.check_output = false;
  bool write = which == 2;
  int err = env.mem.add_error(addr + (which == 3 ? 0 : 5), 16, resp, !write, write);
  env.doorbell(decode);
  env.collect(1);
  env.mem.remove_error(err);

  // the next job of the same code completes, and after a failed mask read it reads the mask again
  env.mem.clear_log();
  env.put_job(decode, c, 0xBAE0 + which, o);
  env.doorbell(decode);
  env.collect(1);
  if (decode && which == 0) check(count_id(env, false, 1) > 0, "no mask read after a compile that failed");
  env.mem.clear_log();
  env.put_job(decode, c, 0xBAF0 + which, o);
  env.doorbell(decode);
  env.collect(1);
  if (decode) check(count_id(env, false, 1) == 0, "mask read again after a job that compiled the profile");
  env.wait_idle();
}

}  // namespace

PCP_TEST(decode_mask_error) { buffer_error(true, 0, RESP_SLVERR); }
PCP_TEST(decode_input_error) { buffer_error(true, 1, RESP_DECERR); }
PCP_TEST(decode_output_error) { buffer_error(true, 2, RESP_SLVERR); }
PCP_TEST(decode_list_error) { buffer_error(true, 3, RESP_DECERR); }
PCP_TEST(encode_mask_error) { buffer_error(false, 0, RESP_DECERR); }
PCP_TEST(encode_payload_error) { buffer_error(false, 1, RESP_SLVERR); }
PCP_TEST(encode_output_error) { buffer_error(false, 2, RESP_DECERR); }
PCP_TEST(encode_list_error) { buffer_error(false, 3, RESP_SLVERR); }

// a profile hit skips the mask read, PROFILE_FLUSH makes the next job miss
PCP_TEST(profile_hit_and_flush) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[8], 77);
  env.put_job(true, c, 0x7701);
  env.collect(1);
  env.mem.clear_log();
  env.put_job(true, c, 0x7702);
  env.collect(1);
  check(count_id(env, false, 1) == 0, "mask read on a profile hit");
  env.wr(PCP_CMD, PCP_CMD_PROFILE_FLUSH);
  env.mem.clear_log();
  env.put_job(true, c, 0x7703);
  env.collect(1);
  check(count_id(env, false, 1) > 0, "no mask read after PROFILE_FLUSH");

  // the same profile ID at another length is another profile
  Code other = code_of(kCodes[6], 77);
  env.mem.clear_log();
  env.put_job(true, other, 0x7704);
  env.collect(1);
  check(count_id(env, false, 1) > 0, "no mask read for a new length under a known profile ID");
}

// K that disagrees with the mask completes INVALID without reading the LLRs
PCP_TEST(k_mismatch) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  for (bool decode : {true, false}) {
    Code c = code_of(kCodes[8], 90);
    c.desc.k = uint16_t(c.desc.k + 1);
    env.mem.clear_log();
    env.put_job(decode, c, decode ? 0x9901 : 0x9902);
    env.collect(1);
    if (decode) {
      check(count_id(env, false, 2) == 0, "LLRs read for a job whose K disagrees with its mask");
      check(count_id(env, true, 2) == 0, "result written for a job whose K disagrees with its mask");
    } else {
      check(count_id(env, true, 3) == 0, "output written for an encode job whose K disagrees with its mask");
    }
  }
  // and again from the profile cache
  Code c = code_of(kCodes[8], 90);
  c.desc.k = uint16_t(c.desc.k - 1);
  env.mem.clear_log();
  env.put_job(true, c, 0x9903);
  env.collect(1);
  check(count_id(env, false, 2) == 0, "LLRs read on a profile hit whose K disagrees");
  env.wait_idle();
}

namespace {

// holds one client's reads so that the job waits in that stage, then aborts it by ring index
void abort_held(bool decode, unsigned held_id) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[8], uint16_t(60 + held_id));
  env.mem.hold_reads(1u << held_id);
  Env::JobOpts o;
  uint16_t index = env.put_job(decode, c, 0xAB00 + held_id, o);
  env.put_job(decode, c, 0xAB10 + held_id, o);
  Expect& e = (decode ? env.dec_expect : env.enc_expect).front();
  e.record = Completion();
  e.record.status = ST_ABORTED;
  e.record.tag = 0xAB00 + held_id;
  e.record.type = decode ? 0 : 1;
  e.check_output = false;
  env.tb.wait_until([&] { return env.mem.rd_outstanding(int(held_id)) > 0; }, 20000, "the held read");
  env.tb.step(20);

  // indices that name no job in flight have no effect, nor does a write without strobe 0 or 1;
  // the abort itself has byte 1 of the index without its strobe, so it is taken as zero
  uint32_t reg = decode ? PCP_DEC_ABORT : PCP_ENC_ABORT;
  env.wr(reg, uint16_t(index + 5));
  env.wr(reg, uint16_t(index - 1));
  env.wr(decode ? PCP_ENC_ABORT : PCP_DEC_ABORT, index);
  env.wr(reg, index, 0xC);
  env.wr(reg, 0xFFFFFF00u | index, 0x1);
  env.tb.step(20);
  env.mem.hold_reads(0);
  env.collect(2);
  env.wait_idle();
}

}  // namespace

PCP_TEST(abort_in_profile) { abort_held(true, 1); }
PCP_TEST(abort_in_load) { abort_held(true, 2); }
PCP_TEST(abort_encode_mask) { abort_held(false, 4); }
PCP_TEST(abort_encode_payload) { abort_held(false, 5); }

// an abort that names no job in flight, or a finished one, changes nothing
PCP_TEST(abort_unknown_index) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  Code c = code_of(kCodes[4], 61);
  env.put_job(true, c, 0xAC01);
  env.collect(1);
  env.wr(PCP_DEC_ABORT, 0);
  env.wr(PCP_DEC_ABORT, 7);
  env.wr(PCP_ENC_ABORT, 0);
  env.put_job(true, c, 0xAC02);
  env.put_job(false, c, 0xAC03);
  env.wr(PCP_DEC_ABORT, 2);
  env.wr(PCP_ENC_ABORT, 1);
  env.collect(2);
  env.wait_idle();
}

// an abort of a job that already failed keeps the job's own status
PCP_TEST(abort_failed_job) {
  Env env(AxiMemConfig::fast());
  env.power_on();
  env.start(3, 3, 4);
  env.mem.hold_writes(1u << 0);
  env.put_invalid(true, 0xAD00);
  env.put_invalid(true, 0xAD01);
  env.doorbell(true);
  env.tb.wait_until([&] { return env.mem.wr_outstanding(0) > 0; }, 5000, "first record write");
  env.tb.step(50);
  env.wr(PCP_DEC_ABORT, 1);
  env.wr(PCP_DEC_ABORT, 0);
  env.mem.hold_writes(0);
  env.collect(2);
  env.wait_idle();
}

// abort writes swept across a job's life: the record says OK with the full result, or ABORTED
// when the abort came before write-back
PCP_TEST(abort_race_writeback) {
  for (bool decode : {true, false}) {
    for (unsigned delay = 0; delay < 400; delay += 9) {
      char context[96];
      snprintf(context, sizeof context, "%s job, abort written %u cycles after the doorbell", decode ? "decode" : "encode",
               delay);
      test_state().context = context;
      Env env(AxiMemConfig::fast());
      env.power_on();
      env.start(3, 3, 4);
      Code c = code_of(kCodes[4], 62);
      uint16_t index = env.put_job(decode, c, 0xAE00 + delay);
      Expect& e = (decode ? env.dec_expect : env.enc_expect).back();
      e.status_either_ok_or_aborted = true;
      env.put_job(decode, c, 0xAF00 + delay);
      env.tb.step(delay);
      env.axil.random_delays = false;
      env.wr(decode ? PCP_DEC_ABORT : PCP_ENC_ABORT, index);
      env.axil.random_delays = true;
      uint64_t abort_cycle = std::max(env.axil.aw_cycle(), env.axil.w_cycle());
      uint64_t first_out = UINT64_MAX;
      for (auto& a : env.mem.log())
        if (a.write && a.id == (decode ? 2u : 3u)) {
          first_out = a.cycle;
          break;
        }
      note("abort written at cycle %llu, first output address at %llu", (unsigned long long)abort_cycle,
           (unsigned long long)first_out);
      env.collect(2);
      for (auto& r : env.records)
        if (r.c.tag == 0xAE00u + delay && first_out < abort_cycle)
          check(r.c.status == ST_OK, "%s job aborted %u cycles in: output address issued at cycle %llu, before the"
                " abort write at %llu, yet status %s", decode ? "decode" : "encode", delay,
                (unsigned long long)first_out, (unsigned long long)abort_cycle, status_name(r.c.status).c_str());
      env.wait_idle();
    }
  }
  test_state().context.clear();
}

namespace {

// N = 32768 with u_i frozen for every odd i: every pair is an IF leaf, so the profile has N - 1
// records and takes all four slots
Code four_slot_code(uint16_t profile_id) {
  Code c;
  unsigned n = 1u << 15;
  c.frozen.assign(n, 0);
  for (unsigned i = 1; i < n; i += 2) c.frozen[i] = 1;
  c.mask = pack_bits(c.frozen);
  c.desc.n_log2 = 15;
  c.desc.list_size = 1;
  c.desc.k = uint16_t(n / 2);
  c.desc.e = uint16_t(n);
  c.desc.crc_len = 16;
  c.desc.crc_poly = 0x1021;
  c.desc.profile_id = profile_id;
  return c;
}

}  // namespace

// a four-slot job fails or is aborted in each stage; jobs of other profiles behind it complete
PCP_TEST(four_slot_job_errors) {
  if (PCP_N_MAX_LOG2 < 15) {
    check(true, "");
    return;
  }
  Env env(AxiMemConfig::stress(), 8000000);
  env.power_on();
  env.start(3, 3, 4);
  const char* stages[] = {"mask read error", "LLR read error", "abort in load", "abort in decode",
                          "result write error"};
  for (unsigned stage = 0; stage < 5; stage++) {
    test_state().context = stages[stage];
    Code big = four_slot_code(uint16_t(200 + stage));
    check(compile_profile(big.frozen).size() > 3 * 8192, "the code needs four slots");
    Env::JobOpts o;
    o.doorbell = false;
    uint16_t index = env.put_job(true, big, 0x45000 + stage, o);
    Expect& e = env.dec_expect.back();
    uint64_t entry = env.entry_addr(env.dec, index, kDescBytes);
    int err = -1;
    if (stage == 0) err = env.mem.add_error(env.mem.rd64(entry + 0x18) + 100, 16, RESP_SLVERR, true, false);
    if (stage == 1) err = env.mem.add_error(env.mem.rd64(entry + 0x20) + 20000, 16, RESP_DECERR, true, false);
    if (stage == 4) err = env.mem.add_error(env.mem.rd64(entry + 0x28) + 1000, 16, RESP_SLVERR, false, true);
    if (stage == 2) env.mem.hold_reads(1u << 2);
    if (stage < 4) {
      e.record.list_used = e.record.attempts = 0;
      e.record.cycles = 0;
    }
    e.record.status = stage == 0 || stage == 1 || stage == 4 ? ST_DMA_ERROR : ST_ABORTED;
    e.record.flags = 0;
    e.check_output = false;
    if (stage == 3) {
      // the abort may land after the decode has ended
      e.record.status = ST_OK;
      e.status_either_ok_or_aborted = true;
    }

    // two jobs of other profiles, which need slots of their own
    for (unsigned j = 0; j < 2; j++) env.put_job(true, code_of(kCodes[8 + j], uint16_t(300 + 2 * stage + j)), 0x46000 + 2 * stage + j, o);
    env.doorbell(true);

    if (stage == 2) {
      env.tb.wait_until([&] { return env.mem.rd_outstanding(2) > 0; }, 400000, "LLR read");
      env.tb.step(50);
      env.wr(PCP_DEC_ABORT, index);
      env.mem.hold_reads(0);
    }
    if (stage == 3) {
      env.tb.wait_until([&] { return env.mem.rd_outstanding(2) > 0; }, 400000, "LLR read");
      env.tb.wait_until([&] { return env.mem.rd_outstanding(2) == 0; }, 400000, "end of the LLR read");
      env.tb.step(2000);
      env.wr(PCP_DEC_ABORT, index);
    }
    env.collect(3, 1000000);
    if (err >= 0) env.mem.remove_error(err);
  }
  test_state().context.clear();

  // and a last four-slot job runs to the end
  env.put_job(true, four_slot_code(250), 0x47000);
  env.collect(1, 1000000);
  env.wait_idle();
}

// a fetched job that has not started can be aborted; the jobs around it complete
PCP_TEST(abort_queued_job) {
  for (bool decode : {true, false}) {
    Env env(AxiMemConfig::stress());
    env.power_on();
    env.start(3, 3, 4);
    Code c = code_of(kCodes[8], 64);
    env.mem.hold_reads(1u << (decode ? 1 : 4));
    Env::JobOpts o;
    o.doorbell = false;
    env.put_job(decode, c, 0xAA00, o);
    uint16_t index = env.put_job(decode, c, 0xAA01, o);
    env.put_job(decode, c, 0xAA02, o);
    env.doorbell(decode);
    Ring& r = decode ? env.dec : env.enc;
    uint64_t end = env.tb.cycle() + 5000;
    while (env.rd(r.regs + PCP_RING_CONS) < 2 && env.tb.cycle() < end) env.tb.step(10);

    // the abort has no effect on a job not yet fetched
    if (env.rd(r.regs + PCP_RING_CONS) >= 2) {
      Expect& e = (decode ? env.dec_expect : env.enc_expect)[1];
      e.record = Completion();
      e.record.status = ST_ABORTED;
      e.record.tag = 0xAA01;
      e.record.type = decode ? 0 : 1;
      e.check_output = false;
    } else {
      note("%s: the second descriptor was not fetched while the first job waited", decode ? "decode" : "encode");
    }
    env.wr(decode ? PCP_DEC_ABORT : PCP_ENC_ABORT, index);
    env.mem.hold_reads(0);
    env.collect(3);
    env.wait_idle();
  }
}
