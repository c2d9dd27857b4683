#include "top_env.h"

using namespace pcp;

namespace {

// a mix of real jobs of two small codes and jobs that fail validation, left for the doorbells
void mixed_jobs(Env& env, unsigned count, uint32_t tag) {
  static const unsigned codes[][4] = {{7, 64, 128, 11}, {9, 256, 480, 16}, {10, 512, 1024, 16}};
  for (unsigned i = 0; i < count; i++) {
    bool decode = env.rng() % 2;
    unsigned which = unsigned(env.rng() % 4);
    if (which == 3) {
      env.put_invalid(decode, tag + i);
      continue;
    }
    const unsigned* c = codes[which];
    Env::JobOpts o;
    o.doorbell = false;
    o.in_sg = env.rng() % 4 == 0;
    o.out_sg = env.rng() % 4 == 0;
    env.put_job(decode, make_code(c[0], c[1], c[2], c[3], uint16_t(10 + which)), tag + i, o);
  }
}

}  // namespace

// enable, W1C and the level of irq_o
PCP_TEST(irq_enable_w1c) {
  Env env;
  env.power_on();
  env.start(3, 3, 4);
  env.put_invalid(true, 0x1);
  env.doorbell(true);
  env.collect(1);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), PCP_IRQ_CPL, "IRQ_STATUS after one record");
  env.tb.step(4);
  check(!env.top()->irq_o, "irq_o high with IRQ_ENABLE clear");

  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_DEC_RING_ERR | PCP_IRQ_ENC_RING_ERR | PCP_IRQ_CPL_RING_ERR);
  env.tb.step(4);
  check(!env.top()->irq_o, "irq_o high with only other causes enabled");
  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL);
  env.tb.step(4);
  check(env.top()->irq_o, "irq_o low with CPL set and enabled");
  env.wr(PCP_IRQ_ENABLE, 0);
  env.tb.step(4);
  check(!env.top()->irq_o, "irq_o high after IRQ_ENABLE cleared");
  env.wr(PCP_IRQ_ENABLE, 0xF);

  // writes of zero, or of ones to clear bits, leave the cause alone
  env.wr(PCP_IRQ_STATUS, 0);
  env.wr(PCP_IRQ_STATUS, 0xFFFFFFFE);
  env.tb.step(2000);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), PCP_IRQ_CPL, "IRQ_STATUS after writes that clear nothing");
  check(env.top()->irq_o, "irq_o dropped without a clear");

  env.wr(PCP_IRQ_STATUS, PCP_IRQ_CPL, 0x1);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after W1C");
  env.tb.step(4);
  check(!env.top()->irq_o, "irq_o high after W1C");

  // a write with the strobe of another byte does not clear
  env.put_invalid(false, 0x2);
  env.doorbell(false);
  env.collect(1);
  env.wr(PCP_IRQ_STATUS, 0xFFFFFFFF, 0xE);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), PCP_IRQ_CPL, "IRQ_STATUS after a W1C without the strobe of byte 0");
  env.wr(PCP_IRQ_STATUS, 0xFFFFFFFF);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after W1C of every bit");
}

// a W1C of CPL in the cycle in which CPL is set leaves it set
PCP_TEST(irq_set_vs_clear) {
  for (unsigned delay = 0; delay < 14; delay++) {
    test_state().context = "record response released " + std::to_string(delay) + " cycles into the W1C";
    Env env(AxiMemConfig::fast());
    env.power_on();
    env.start(3, 3, 4);
    env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL);
    env.mem.hold_writes(1u << 0);
    env.put_invalid(true, 0x40 + delay);
    env.doorbell(true);
    env.tb.wait_until([&] { return env.mem.wr_outstanding(0) > 0; }, 5000, "record write");
    env.tb.step(20);

    bool b_taken = false, irq_after = false;
    env.tb.on_before_edge([&] {
      if (b_taken && env.top()->irq_o) irq_after = true;
      if (env.mem.wr_outstanding(0) == 0) b_taken = true;
    });
    env.axil.random_delays = false;
    env.axil.start_write(PCP_IRQ_STATUS, PCP_IRQ_CPL);
    env.tb.step(delay);
    env.mem.hold_writes(0);
    env.tb.wait_until([&] { return env.axil.write_done(); }, 100, "IRQ_STATUS write");
    env.tb.step(40);
    env.axil.random_delays = true;
    uint32_t status = env.rd(PCP_IRQ_STATUS);
    check(b_taken, "record write response not taken");
    check(irq_after, "release %u cycles into the W1C: the CPL cause set by the record never reached irq_o, so the"
          " clear won (IRQ_STATUS now 0x%x)", delay, status);
    env.collect(1);
  }
}

// STOP, IDLE, then a reset of the block alone; the rings come back disabled at index zero
PCP_TEST(stop_idle_reset_block) {
  Env env;
  env.power_on();
  env.start(3, 3, 4);
  for (unsigned round = 0; round < 3; round++) {
    mixed_jobs(env, 6, 0x3000 + 16 * round);
    env.doorbell(true);
    env.doorbell(false);
    env.tb.step(env.rng() % 200);
    env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);
    env.wait_idle();
    env.drain();
    uint16_t dcons = uint16_t(env.rd(PCP_DEC_RING + PCP_RING_CONS));
    uint16_t econs = uint16_t(env.rd(PCP_ENC_RING + PCP_RING_CONS));
    env.tb.step(1000);
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), dcons, "DEC_CONS moved while stopped");
    PCP_CHECK_EQ(env.rd(PCP_ENC_RING + PCP_RING_CONS), econs, "ENC_CONS moved while stopped");
    check(env.mem.idle(), "bursts outstanding with IDLE set");

    // clearing STOP resumes
    env.wr(PCP_CTRL, 7);
    env.collect(unsigned(env.dec_expect.size() + env.enc_expect.size()));
    env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);
    env.wait_idle();

    env.tb.reset_block();
    check(!env.top()->irq_o, "irq_o after reset");
    PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 0, "DEC_CONS after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_ENC_RING + PCP_RING_CONS), 0, "ENC_CONS after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after a reset of the block alone");
    env.mem.clear_log();
    env.start(3, 3, 4);
  }
  mixed_jobs(env, 6, 0x3F00);
  env.doorbell(true);
  env.doorbell(false);
  env.collect(6);
}

// reset of block and memory together at a random point of the traffic
PCP_TEST(reset_all_mid_traffic) {
  Env env(AxiMemConfig::stress(), 2000000);
  env.power_on();
  for (unsigned round = 0; round < 12; round++) {
    env.start(3 + round % 2, 3, 3 + round % 2);
    env.wr(PCP_IRQ_ENABLE, 0xF);
    unsigned jobs = 4 + unsigned(env.rng() % 4);
    mixed_jobs(env, jobs, 0x5000 + 32 * round);
    env.doorbell(true);
    env.doorbell(false);
    env.tb.step(unsigned(env.rng() % 1500));

    env.tb.assert_reset();
    env.mem.reset();
    env.tb.step(1 + unsigned(env.rng() % 3));
    env.tb.release_reset();
    env.tb.step(2);
    env.mem.clear_log();
    env.dec_expect.clear();
    env.enc_expect.clear();

    check(!env.top()->irq_o, "irq_o after reset in mid-traffic");
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after reset in mid-traffic");
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after reset in mid-traffic");
    env.tb.step(500);
    check(env.mem.log().empty(), "round %u: %zu bursts after reset with the rings disabled", round,
          env.mem.log().size());
  }

  // traffic still runs correctly afterwards
  env.start(3, 3, 4);
  mixed_jobs(env, 8, 0x5F00);
  env.doorbell(true);
  env.doorbell(false);
  env.collect(8);
  env.wait_idle();
}

// the same traffic from a random initial state of every flop and memory
PCP_TEST(random_init) {
  int saved = options().rand_reset;
  options().rand_reset = 2;
  {
    Env env;
    options().rand_reset = saved;
    env.tb.step(3);
    env.power_on();
    PCP_CHECK_EQ(env.rd(PCP_ID), 0x50435031, "ID");
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS from a random initial state");
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS from a random initial state");
    for (uint32_t ring : {PCP_DEC_RING, PCP_ENC_RING, PCP_CPL_RING})
      for (uint32_t reg : {PCP_RING_BASE_LO, PCP_RING_BASE_HI, PCP_RING_SIZE_LOG2, PCP_RING_PROD, PCP_RING_CONS})
        PCP_CHECK_EQ(env.rd(ring + reg), 0, "ring register from a random initial state");
    env.start(3, 3, 4);
    mixed_jobs(env, 8, 0x2200);
    env.doorbell(true);
    env.doorbell(false);
    env.collect(8);
    env.wait_idle();
  }
  options().rand_reset = saved;
}

// responses whose ID matches no outstanding burst are taken and dropped
PCP_TEST(drop_unknown_id) {
  Env env(AxiMemConfig::stress());
  env.power_on();
  env.start(3, 3, 4);
  // the specification has the block drop these and an assertion report each one
  env.tb.expect_design_errors(true);
  env.mem.inject_read_response(6, 2);
  env.mem.inject_read_response(15, 1, RESP_SLVERR);
  env.mem.inject_write_response(9);
  env.tb.step(100);
  check(env.mem.fake_taken() == 4, "%llu of 4 stray beats and responses taken with nothing outstanding",
        (unsigned long long)env.mem.fake_taken());
  for (unsigned i = 0; i < 8; i++) env.put_invalid(i % 2, 0x4400 + i);
  env.doorbell(true);
  env.doorbell(false);
  env.tb.step(20);
  env.mem.inject_read_response(3, 3);
  env.mem.inject_read_response(6, 1, RESP_DECERR);
  env.mem.inject_write_response(1, RESP_SLVERR);
  env.mem.inject_write_response(12);
  env.collect(8);
  env.wait_idle();
  check(env.mem.fake_taken() == 10, "%llu of 10 stray beats and responses taken",
        (unsigned long long)env.mem.fake_taken());
  PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after stray responses");
  check(env.tb.design_errors() >= 1, "%llu assertion reports for the stray responses",
        (unsigned long long)env.tb.design_errors());
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & ~PCP_IRQ_CPL, 0, "error causes after stray responses");
}

namespace {

// an SPC root that is all list phase at L = 32: 31 candidate steps over 32 ranked positions, then the row copy
Code list32_code(uint16_t profile_id) {
  const unsigned n_log2 = std::min(10u, unsigned(PCP_N_MAX_LOG2) - 5);
  Code code = make_code(n_log2, (1u << n_log2) - 1, 1u << n_log2, 16, profile_id);
  code.desc.list_size = 32;
  return code;
}

// LLR beats taken since the hook was attached
struct LlrBeats {
  uint64_t count = 0;
  explicit LlrBeats(Env& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rid_i == 2) ++count;
    });
  }
};

// waits for the last LLR beat of the decode job at a ring index
void wait_input(Env& env, LlrBeats& beats, uint64_t from, uint16_t index, unsigned length) {
  const uint64_t in_addr = env.mem.rd64(env.entry_addr(env.dec, index, kDescBytes) + 0x20);
  const uint64_t need = (in_addr + length + 15) / 16 - in_addr / 16;
  env.tb.wait_until([&] { return beats.count >= from + need; }, 200000, "the LLR load of the L = 32 job");
}

}  // namespace

// reset of block and memory together in the middle of an L = 32 list phase, an access in the first cycle
// after it, then L = 32 jobs that must decode exactly
PCP_TEST(reset_all_in_list_phase) {
  Env env(AxiMemConfig::stress(), 2000000);
  env.power_on();
  LlrBeats beats(env);
  const Code code = list32_code(40);
  const unsigned length = 1u << code.desc.n_log2;
  const uint64_t bound = bound_list(compile_profile(code.frozen), code.desc.n_log2, PCP_LANES, 32);
  check(validate(code.desc, true, build()) == (PCP_LIST_EN ? ST_OK : ST_UNSUPPORTED), "the L = 32 job is not valid");
  for (unsigned round = 0; round < 8 && PCP_LIST_EN; round++) {
    env.start(3, 3, 4);
    Env::JobOpts o;
    o.doorbell = false;
    const uint64_t from = beats.count;
    const uint16_t index = env.put_job(true, code, 0x6100 + 4 * round, o);
    env.put_job(true, list32_code(41), 0x6101 + 4 * round, o);
    env.doorbell(true);
    wait_input(env, beats, from, index, length);
    env.tb.step(unsigned(16 + round * (bound - 40) / 8));

    enter_release(env, true, 1 + round % 3);
    if (round % 2)
      first_access(env, true, PCP_DEC_RING + PCP_RING_BASE_LO, 0x80, "write after a reset in an L = 32 list phase");
    else
      first_access(env, false, PCP_STATUS, 0, "read after a reset in an L = 32 list phase");
    if (round % 2 == 0)
      PCP_CHECK_EQ(env.axil.read_data(), PCP_STATUS_IDLE, "STATUS in the first read after a reset in a list phase");
    env.mem.clear_log();
    env.dec_expect.clear();
    env.enc_expect.clear();
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD after a reset in a list phase");
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 0, "DEC_CONS after a reset in a list phase");
    check(!env.top()->irq_o, "irq_o after a reset in a list phase");
    env.tb.step(300);
    check(env.mem.log().empty(), "round %u: %zu bursts after reset with the rings disabled", round,
          env.mem.log().size());
  }

  // fresh jobs of the same profile and one at L = 1 behind them
  env.start(3, 3, 4);
  for (unsigned i = 0; i < 4; i++) env.put_job(true, list32_code(uint16_t(40 + i % 2)), 0x61F0 + i);
  env.put_job(true, make_code(10, 512, 1024, 16, 42), 0x61F8);
  env.collect(5, 1000000);
  env.wait_idle();
}

// STOP in the middle of an L = 32 list phase, IDLE, then a reset of the block alone with an access in the first
// cycle after it; the jobs fetched before STOP complete exactly, and so do the jobs after the reset
PCP_TEST(reset_block_after_list_phase) {
  Env env(AxiMemConfig::stress(), 2000000);
  env.power_on();
  LlrBeats beats(env);
  const Code code = list32_code(50);
  const unsigned length = 1u << code.desc.n_log2;
  for (unsigned round = 0; round < 3 && PCP_LIST_EN; round++) {
    env.start(3, 3, 4);
    Env::JobOpts o;
    o.doorbell = false;
    const uint64_t from = beats.count;
    const uint16_t index = env.put_job(true, code, 0x6200 + 8 * round, o);
    for (unsigned i = 1; i < 4; i++) env.put_job(true, list32_code(uint16_t(50 + i % 2)), 0x6200 + 8 * round + i, o);
    env.doorbell(true);
    wait_input(env, beats, from, index, length);
    env.tb.step(40 + 60 * round);
    env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);
    env.wait_idle(1000000);
    env.drain();
    const uint16_t fetched = uint16_t(env.rd(PCP_DEC_RING + PCP_RING_CONS));
    check(uint16_t(env.dec.prod - fetched) == env.dec_expect.size(),
          "round %u: %zu jobs without a record, %u not fetched", round, env.dec_expect.size(),
          unsigned(uint16_t(env.dec.prod - fetched)));
    env.dec_expect.clear();

    enter_release(env, false, 2);
    first_access(env, false, PCP_CTRL, 0, "read after a reset of the block alone after an L = 32 job");
    PCP_CHECK_EQ(env.axil.read_data(), 0, "CTRL in the first read after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 0, "DEC_CONS after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after a reset of the block alone");
    env.mem.clear_log();
  }
  env.start(3, 3, 4);
  for (unsigned i = 0; i < 3; i++) env.put_job(true, list32_code(uint16_t(50 + i % 2)), 0x62F0 + i);
  env.collect(3, 1000000);
  env.wait_idle();
}
