#include <set>

#include "top_env.h"

using namespace pcp;

namespace {

// the seen value is taken once, so a register read is not repeated for the message
bool expect_eq(uint64_t seen, uint64_t expected, const char* what) { return PCP_CHECK_EQ(seen, expected, what); }

struct Response {
  uint64_t edge;
  unsigned id;
  unsigned resp;
};

// handshakes of the memory port in rising edges, and a gate that lets record write responses
// through one at a time
struct Watch {
  Env& env;
  std::vector<Response> r_last, r_error, b_resp;
  std::vector<uint64_t> irq_rise;
  bool irq_before = false;
  bool one_response = false;
  bool clear_read_error = false;
  std::vector<int> read_errors;

  explicit Watch(Env& bench) : env(bench) {
    env.tb.on_before_edge([this] { sample(); });
  }

  void release_one() {
    one_response = true;
    env.mem.hold_writes(0);
  }

  unsigned records_okay() const {
    unsigned count = 0;
    for (const Response& r : b_resp) count += r.id == 0 && r.resp == RESP_OKAY;
    return count;
  }

 private:
  void sample() {
    Top* t = env.top();
    const uint64_t edge = env.tb.cycle() + 1;
    if (t->m_axi_rvalid_i && t->m_axi_rready_o) {
      const unsigned id = t->m_axi_rid_i & 15, resp = t->m_axi_rresp_i;
      if (t->m_axi_rlast_i) r_last.push_back({edge, id, resp});
      if (resp != RESP_OKAY) {
        r_error.push_back({edge, id, resp});
        // the failure is a one-off: every later read of the same bytes answers OKAY
        if (clear_read_error)
          for (int handle : read_errors) env.mem.remove_error(handle);
      }
    }
    if (t->m_axi_bvalid_i && t->m_axi_bready_o) {
      b_resp.push_back({edge, unsigned(t->m_axi_bid_i & 15), unsigned(t->m_axi_bresp_i)});
      if (one_response && (t->m_axi_bid_i & 15) == 0) {
        env.mem.hold_writes(1u << 0);
        one_response = false;
      }
    }
    if (t->irq_o && !irq_before) irq_rise.push_back(edge);
    irq_before = t->irq_o;
  }
};

template <class Body>
void run_case(const std::string& what, Body body) {
  test_state().context = what;
  try {
    body();
  } catch (TestAbort&) {
  }
}

Code short_code(uint16_t profile_id) { return make_code(5, 16, 32, 6, profile_id); }

// advances a ring to a given index with jobs that fail validation
void advance(Env& env, bool decode, unsigned count, uint32_t tag) {
  for (unsigned i = 0; i < count; i++) env.put_invalid(decode, tag + i);
  env.doorbell(decode);
  env.collect(count);
}

std::vector<AxiAccess> accesses(Env& env, bool write, unsigned id, uint64_t after = 0) {
  std::vector<AxiAccess> found;
  for (const AxiAccess& a : env.mem.log())
    if (a.write == write && a.id == id && a.cycle > after) found.push_back(a);
  return found;
}

void wait_responses(Watch& watch, Env& env, size_t count, const char* what) {
  env.tb.wait_until([&] { return watch.b_resp.size() >= count; }, 20000, what);
  env.tb.step(40);
}

// DR-25: CPL_PROD = 10, records 10 to 13 in flight, responses OKAY, SLVERR, OKAY, OKAY
void records_after_failure(bool cpl_en_held) {
  AxiMemConfig config = AxiMemConfig::fast();
  Env env(config, 2000000);
  Watch watch(env);
  env.axil.random_delays = false;
  env.power_on();
  env.start(4, 4, 4);
  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL | PCP_IRQ_CPL_RING_ERR);
  advance(env, true, 10, 0x2500);
  expect_eq(env.rd_ring(env.cpl, PCP_RING_PROD), 10, "CPL_PROD before the records in flight");
  env.wr(PCP_IRQ_STATUS, 0xF);

  // one record write at a time, each held at its response
  const uint64_t failing = env.entry_addr(env.cpl, 11, kCplBytes);
  const int error = env.mem.add_error(failing, kCplBytes, RESP_SLVERR, false, true);
  env.mem.hold_writes(1u << 0);
  for (unsigned i = 0; i < 4; i++) {
    env.put_invalid(true, 0x2510 + i);
    env.doorbell(true);
    env.tb.wait_until([&] { return env.mem.wr_outstanding(0) == i + 1; }, 20000, "the record write in flight");
  }
  const std::vector<AxiAccess> writes = accesses(env, true, 0);
  for (unsigned i = 0; i < 4; i++) {
    const AxiAccess& a = writes[writes.size() - 4 + i];
    expect_eq(a.addr, env.entry_addr(env.cpl, uint16_t(10 + i), kCplBytes), "address of a record in flight");
  }
  if (!cpl_en_held) env.wr(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN);

  // expected counts from the model, one response at a time
  const std::vector<uint8_t> responses = {RESP_OKAY, RESP_SLVERR, RESP_OKAY, RESP_OKAY};
  const uint32_t halt = cpl_en_held ? PCP_STATUS_CPL_HALT : 0;
  for (unsigned i = 0; i < 4; i++) {
    const size_t before = watch.b_resp.size();
    watch.release_one();
    wait_responses(watch, env, before + 1, "one record response");
    expect_eq(watch.b_resp.back().resp, responses[i], "record response let through");
    const CplResponses model =
        count_responses(10, std::vector<uint8_t>(responses.begin(), responses.begin() + i + 1), cpl_en_held);
    char what[96];
    std::snprintf(what, sizeof what, "after response %u of the records 10 to 13", i + 1);
    test_state().context = what;
    expect_eq(env.rd_ring(env.cpl, PCP_RING_PROD), model.prod, "CPL_PROD");
    const uint32_t irq = env.rd(PCP_IRQ_STATUS);
    const uint32_t cpl_expected = i == 0 ? PCP_IRQ_CPL : 0;
    const uint32_t err_expected = i == 1 ? PCP_IRQ_CPL_RING_ERR : 0;
    expect_eq(irq, cpl_expected | err_expected, "IRQ_STATUS raised by this response alone");
    expect_eq(env.rd(PCP_STATUS) & PCP_STATUS_CPL_HALT, model.halt ? halt : 0, "CPL_HALT");
    env.wr(PCP_IRQ_STATUS, 0xF);
  }
  test_state().context.clear();
  env.mem.remove_error(error);

  // the failed record and those behind it are written again at the same indices
  if (cpl_en_held) {
    env.wr(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN);
    expect_eq(env.rd(PCP_STATUS) & PCP_STATUS_CPL_HALT, 0, "CPL_HALT with CPL_EN clear");
  }
  const uint64_t restart = env.tb.cycle();
  env.mem.hold_writes(0);
  env.wr(PCP_CTRL, 7);
  env.collect(4);
  env.wait_idle();
  expect_eq(env.rd_ring(env.cpl, PCP_RING_PROD), 14, "CPL_PROD after CPL_EN is set again");
  check(!env.pending(), "jobs without records");
  const std::vector<AxiAccess> again = accesses(env, true, 0, restart);
  uint16_t index = 11;
  for (const AxiAccess& a : again) {
    check(a.addr == env.entry_addr(env.cpl, index, kCplBytes), "record written again at %llx, expected index %u",
          (unsigned long long)a.addr, index);
    index = uint16_t(index + a.beats * 16 / kCplBytes);
  }
  expect_eq(index, 14, "records written again up to index");
  for (uint16_t i = 10; i < 14; i++) {
    uint8_t image[kCplBytes];
    env.mem.read(env.entry_addr(env.cpl, i, kCplBytes), image, kCplBytes);
    const CplRecord r = record_from_image(image);
    check(r.c.ring_index == i && r.c.tag == 0x2510u + (i - 10) && r.c.status == ST_INVALID,
          "ring slot %u holds tag %08x index %u status %u", i, r.c.tag, r.c.ring_index, r.c.status);
  }
}

}  // namespace

// DR-25: CPL_EN cleared while four records are in flight and the second fails
PCP_TEST(review_dr25_cpl_en_cleared) { records_after_failure(false); }

// DR-25 with CPL_EN set throughout, so the failure halts the ring
PCP_TEST(review_dr25_cpl_en_set) { records_after_failure(true); }

// DR-26: STOP during a read of decode indices 8 to 11 whose first beat of index 8 fails; IDLE is
// read back to back and must stay clear until the re-read and its job have completed. A STATUS read
// samples one cycle in several, so the case runs once for each phase of the reads against the
// failure, and every cycle of the window is sampled by one of them.
static constexpr unsigned kStatusPhases = 8;

static void stop_reread_idle(unsigned phase) {
  Env env(AxiMemConfig::fast(), 2000000);
  Watch watch(env);
  env.axil.random_delays = false;
  env.power_on();
  env.start(4, 4, 5);
  advance(env, true, 8, 0x2600);

  Env::JobOpts options;
  options.doorbell = false;
  for (unsigned i = 0; i < 4; i++) env.put_job(true, short_code(60), 0x2608 + i, options);
  watch.read_errors.push_back(
      env.mem.add_error(env.entry_addr(env.dec, 8, kDescBytes), 16, RESP_SLVERR, true, false));
  watch.clear_read_error = true;
  env.mem.hold_reads(1u << 0);
  const size_t log_start = env.mem.log().size();
  env.doorbell(true);
  env.tb.wait_until([&] { return env.mem.rd_outstanding(0) > 0; }, 5000, "the descriptor read");
  env.tb.step(20);
  unsigned entries = 0;
  for (size_t i = log_start; i < env.mem.log().size(); i++)
    if (!env.mem.log()[i].write && env.mem.log()[i].id == 0) entries += env.mem.log()[i].beats * 16 / kDescBytes;
  expect_eq(entries, 4, "descriptors in the read in progress");
  env.wr(PCP_CTRL, 7 | PCP_CTRL_STOP);

  // the address channel is slowed after the failure, so the re-read is owed for a while
  env.mem.hold_reads(0);
  struct Sample {
    uint64_t edge;
    bool idle;
  };
  std::vector<Sample> samples;
  bool slowed = false;
  for (unsigned i = 0; i < phase; i++) {
    if (!slowed && !watch.r_error.empty()) {
      env.mem.config().ar_ready_pct = 2;
      slowed = true;
    }
    env.tb.step(1);
  }
  const uint64_t end = env.tb.cycle() + 60000;
  while (env.tb.cycle() < end) {
    if (!slowed && !watch.r_error.empty()) {
      env.mem.config().ar_ready_pct = 2;
      slowed = true;
    }
    if (slowed && env.tb.cycle() > watch.r_error.front().edge + 300) env.mem.config().ar_ready_pct = 100;
    const uint32_t status = env.rd(PCP_STATUS);
    samples.push_back({env.tb.cycle(), (status & PCP_STATUS_IDLE) != 0});
    if (samples.back().idle && watch.records_okay() >= 9 && samples.size() > 1 && samples[samples.size() - 2].idle)
      break;
  }
  check(!watch.r_error.empty(), "no error response on the descriptor read");
  if (watch.r_error.empty()) return;
  const uint64_t failed_at = watch.r_error.front().edge;

  // the re-read of index 8, alone
  const std::vector<AxiAccess> reads = accesses(env, false, 0, failed_at);
  check(!reads.empty(), "no re-read after the failed read");
  uint64_t reread_end = 0;
  if (!reads.empty()) {
    expect_eq(reads[0].addr, env.entry_addr(env.dec, 8, kDescBytes), "address of the re-read");
    expect_eq(reads[0].beats, kDescBytes / 16, "beats of the re-read");
    expect_eq(reads.size(), 1, "descriptor reads after the failed read");
    for (const Response& r : watch.r_last)
      if (r.id == 0 && r.edge > reads[0].cycle && !reread_end) reread_end = r.edge;
  }

  // job 8's record, the last thing that IDLE waits for
  uint64_t record_at = 0;
  for (const Response& r : watch.b_resp)
    if (r.id == 0 && r.edge > failed_at && !record_at) record_at = r.edge;
  check(record_at != 0, "no record written for job 8");

  uint64_t first_idle = 0;
  unsigned owed_samples = 0;
  for (const Sample& s : samples) {
    if (s.edge <= record_at) {
      if (!check(!s.idle, "IDLE set at edge %llu: failure at %llu, re-read issued at %llu and ended at %llu, job 8's"
                          " record response at %llu", (unsigned long long)s.edge, (unsigned long long)failed_at,
                 (unsigned long long)(reads.empty() ? 0 : reads[0].cycle), (unsigned long long)reread_end,
                 (unsigned long long)record_at))
        break;
      if (s.edge > failed_at && (reads.empty() || s.edge <= reads[0].cycle)) owed_samples++;
    }
    if (s.idle && !first_idle) first_idle = s.edge;
  }
  note("%u IDLE samples while the re-read was owed", owed_samples);
  check(owed_samples > 0, "no IDLE sample while the re-read was owed");
  check(first_idle != 0, "IDLE never set after job 8's record");
  for (const AxiAccess& a : env.mem.log())
    if (!a.write && first_idle && a.cycle > first_idle)
      fail("read at %llx id %u issued at edge %llu, after IDLE was seen set at edge %llu", (unsigned long long)a.addr,
           a.id, (unsigned long long)a.cycle, (unsigned long long)first_idle);

  // job 8 ran once; 9 to 11 wait for STOP to clear
  env.collect(1);
  expect_eq(env.rd_ring(env.dec, PCP_RING_CONS), 9, "DEC_CONS with STOP set");
  expect_eq(env.rd(PCP_STATUS) & PCP_STATUS_DEC_HALT, 0, "DEC_HALT after a failed read of several descriptors");
  env.wr(PCP_CTRL, 7);
  env.collect(3);
  env.wait_idle();
  expect_eq(env.rd_ring(env.dec, PCP_RING_CONS), 12, "DEC_CONS after STOP is cleared");
  check(!env.pending(), "jobs without records");
}

PCP_TEST(review_dr26_stop_reread_idle) {
  for (unsigned phase = 0; phase < kStatusPhases; phase++)
    run_case("STATUS reads delayed by " + std::to_string(phase) + " cycles", [&] { stop_reread_idle(phase); });
}

// DR-27: a ring of 4, DEC_CONS = 4, DEC_PROD = 8, index 6's first beat fails; software reuses
// each slot as soon as DEC_CONS passes it, and every job must run once with its own descriptor
PCP_TEST(review_dr27_slot_reuse) {
  for (unsigned variant = 0; variant < 2; variant++) {
    run_case(variant ? "memory with random latency" : "memory without delays", [&] {
      AxiMemConfig config = AxiMemConfig::fast();
      if (variant) {
        config.rd_lat_min = 1;
        config.rd_lat_max = 12;
        config.r_valid_pct = 80;
      }
      Env env(config, 2000000);
      Watch watch(env);
      env.axil.random_delays = false;
      env.power_on();
      env.start(2, 2, 5);
      advance(env, true, 4, 0x2700);

      const unsigned total = 16;
      Env::JobOpts options;
      options.doorbell = false;
      for (unsigned i = 0; i < 4; i++) env.put_job(true, short_code(61), 0x2704 + i, options);
      watch.read_errors.push_back(
          env.mem.add_error(env.entry_addr(env.dec, 6, kDescBytes), 16, RESP_SLVERR, true, false));
      watch.clear_read_error = true;
      const size_t log_start = env.mem.log().size();
      env.doorbell(true);

      // software polls DEC_CONS back to back and fills each freed slot at once
      uint16_t cons = 4;
      unsigned placed = 8;
      unsigned polls = 0;
      std::vector<std::pair<uint64_t, uint16_t>> cons_seen;
      const uint64_t end = env.tb.cycle() + 400000;
      while (env.tb.cycle() < end) {
        const uint16_t now = uint16_t(env.rd_ring(env.dec, PCP_RING_CONS));
        cons_seen.push_back({env.tb.cycle(), now});
        if (uint16_t(now - cons) > 4 || uint16_t(env.dec.prod - now) > 4) {
          fail("DEC_CONS %u after %u with DEC_PROD %u", now, cons, env.dec.prod);
          break;
        }
        bool added = false;
        while (cons != now) {
          cons++;
          if (placed < 4 + total) {
            env.put_job(true, short_code(61), 0x2700 + placed, options);
            placed++;
            added = true;
          }
        }
        if (added) env.doorbell(true);
        if (++polls % 4 == 0) env.drain();
        if (!env.pending() && placed == 4 + total) break;
      }
      check(!env.pending(), "%zu decode jobs without records, DEC_CONS %u", env.dec_expect.size(), cons);

      // the tags seen are distinct and each ran once
      std::set<uint32_t> tags;
      for (size_t i = 4; i < env.records.size(); i++) {
        const Completion& c = env.records[i].c;
        check(tags.insert(c.tag).second, "tag %08x completed twice", c.tag);
      }
      expect_eq(tags.size(), total, "distinct tags completed");

      // the case took place: a read of 4 to 7 failed, then one descriptor was read alone
      check(!watch.r_error.empty(), "no error response on the descriptor read");
      unsigned first_read = 0;
      uint64_t reread = 0, reread_cycle = 0;
      for (size_t i = log_start; i < env.mem.log().size(); i++) {
        const AxiAccess& a = env.mem.log()[i];
        if (a.write || a.id != 0) continue;
        if (!watch.r_error.empty() && a.cycle < watch.r_error.front().edge) first_read += a.beats * 16 / kDescBytes;
        if (!watch.r_error.empty() && a.cycle > watch.r_error.front().edge && !reread) {
          reread = a.addr;
          reread_cycle = a.cycle;
          expect_eq(a.beats, kDescBytes / 16, "beats of the first read after the failure");
        }
      }
      expect_eq(first_read, 4, "descriptors in the read that failed");
      const uint16_t reread_index = uint16_t(4 + (reread - env.dec.base) / kDescBytes);
      note("re-read of index %u", reread_index);

      // the descriptor read again is not accepted before its re-read has ended
      uint64_t reread_end = 0;
      for (const Response& r : watch.r_last)
        if (r.id == 0 && reread_cycle && r.edge > reread_cycle && !reread_end) reread_end = r.edge;
      for (const auto& seen : cons_seen)
        if (seen.first < reread_end && uint16_t(seen.second - 4) > uint16_t(reread_index - 4)) {
          fail("DEC_CONS %u read at edge %llu, before the re-read of index %u ended at edge %llu", seen.second,
               (unsigned long long)seen.first, reread_index, (unsigned long long)reread_end);
          break;
        }
      env.wait_idle();
      expect_eq(env.rd_ring(env.dec, PCP_RING_CONS), 4 + total, "DEC_CONS at the end");
    });
  }
  test_state().context.clear();
}

// COALESCE_COUNT above the completion ring's size with no timeout: the full ring sets CPL, and
// the traffic finishes as software consumes on each interrupt
PCP_TEST(review_coalesce_full_ring) {
  Env env(AxiMemConfig::fast(), 4000000);
  Watch watch(env);
  env.axil.random_delays = false;
  env.power_on();
  env.start(5, 5, 3);
  env.wr(PCP_COALESCE_COUNT, 64);
  env.wr(PCP_COALESCE_TIMEOUT, 0);
  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL);
  const unsigned size = env.cpl.size();
  const unsigned batches = 3;
  Env::JobOpts options;
  options.doorbell = false;
  for (unsigned i = 0; i < batches * size; i++) {
    if (i % 3 == 0)
      env.put_job(i % 2 == 0, short_code(62), 0x2800 + i, options);
    else
      env.put_invalid(i % 2 == 0, 0x2800 + i);
  }
  env.doorbell(true);
  env.doorbell(false);

  // the record at which the model sets the cause, with software not consuming
  unsigned expected_at = 0;
  CoalesceState state;
  for (unsigned k = 1; k <= size && !expected_at; k++) {
    if (cpl_cause(state, 1, k, 64, 0, uint16_t(k - 1), 0, size)) expected_at = k;
    state.waiting++;
  }
  expect_eq(expected_at, size, "record that sets the cause in the model");

  for (unsigned batch = 0; batch < batches; batch++) {
    char what[64];
    std::snprintf(what, sizeof what, "batch %u", batch);
    test_state().context = what;
    const size_t rises = watch.irq_rise.size();
    const uint64_t limit = env.tb.cycle() + 100000;
    while (watch.irq_rise.size() == rises && env.tb.cycle() < limit) env.tb.step(1);
    if (watch.irq_rise.size() == rises) {
      // software that also polls frees the ring, so the rest of the traffic still runs
      fail("irq_o not raised with CPL_PROD %u and CPL_CONS %u", env.rd_ring(env.cpl, PCP_RING_PROD), env.cpl.cons);
      env.drain();
      continue;
    }
    const uint64_t rise = watch.irq_rise.back();
    unsigned counted = 0;
    for (const Response& r : watch.b_resp) counted += r.id == 0 && r.resp == RESP_OKAY && r.edge < rise;
    expect_eq(counted, (batch + 1) * size, "records counted when irq_o rose");
    expect_eq(env.rd_ring(env.cpl, PCP_RING_PROD), (batch + 1) * size, "CPL_PROD with the interrupt");
    expect_eq(env.rd(PCP_IRQ_STATUS), PCP_IRQ_CPL, "IRQ_STATUS");

    // the handler clears the cause, then frees the ring
    env.wr(PCP_IRQ_STATUS, PCP_IRQ_CPL);
    const unsigned read = env.drain();
    expect_eq(read, size, "records read by the handler");
  }
  test_state().context.clear();
  env.collect(unsigned(env.dec_expect.size() + env.enc_expect.size()));
  env.wait_idle();
  check(!env.pending(), "jobs without records");
  expect_eq(watch.irq_rise.size(), batches, "interrupts");
}
