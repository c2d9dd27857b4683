#include "top_env.h"

using namespace pcp;

namespace {

struct PortWrite {
  uint64_t taken;
  uint64_t raised;
  uint32_t offset;
  uint32_t data;
  unsigned strb;
};

uint32_t with_strobes(uint32_t old, uint32_t data, unsigned strb) {
  uint32_t mask = 0;
  for (unsigned i = 0; i < 4; i++)
    if (strb >> i & 1) mask |= 0xFFu << (8 * i);
  return (old & ~mask) | (data & mask);
}

constexpr uint32_t kCplCons = PCP_CPL_RING + PCP_RING_CONS;
constexpr uint32_t kCplSizeLog2 = PCP_CPL_RING + PCP_RING_SIZE_LOG2;

// edges from the raising of a write's response to the first cause that uses the new value; the
// coalescing registers and CPL_CONS act in the cycle the response is raised, the ring size in the next
uint64_t effect_delay(uint32_t offset) { return offset == kCplSizeLog2 ? 2 : 1; }

// edges as in the race tests: irq_o changes and a write response is raised at edge e when first seen
// at cycle e, and a handshake sampled before edge e is taken at e
class IrqBench {
 public:
  Env env;
  std::vector<uint64_t> records;
  std::vector<uint64_t> irq_changes;
  std::vector<PortWrite> writes;
  unsigned lead_taken = 2;
  unsigned lead_raised = 3;
  uint64_t record_lag = 0;
  uint64_t clear_lag = 0;
  uint64_t from = 0;
  uint64_t release_at = 0;

  explicit IrqBench(const AxiMemConfig& config = AxiMemConfig::fast(), bool exact = true)
      : env(config, 40000000) {
    env.axil.random_delays = !exact;
    env.tb.on_before_edge([this] { sample(); });
  }

  uint64_t now() const { return env.tb.cycle(); }

  void run_to(uint64_t edge) {
    if (edge < now()) fatal("bench at edge %llu, already past %llu", (unsigned long long)now(), (unsigned long long)edge);
    env.tb.step(unsigned(edge - now()));
  }

  // handshake at the target edge, or as soon after as the port allows
  uint64_t land(uint32_t offset, uint32_t value, uint64_t target, unsigned strb = 0xF) {
    if (target < now() + lead_taken) target = now() + lead_taken;
    run_to(target - lead_taken);
    env.axil.start_write(offset, value, strb);
    env.tb.wait_until([&] { return env.axil.write_done(); }, 200, "scheduled write");
    return writes.back().taken;
  }

  // a register write whose new value is first used for the cause set at the target edge
  uint64_t land_effect(uint32_t offset, uint32_t value, uint64_t target) {
    const uint64_t delay = effect_delay(offset);
    land(offset, value, target - delay - (lead_raised - lead_taken));
    return writes.back().raised + delay;
  }

  // a W1C of CPL that clears the cause at the target edge
  uint64_t land_clear(uint64_t target) { return land(PCP_IRQ_STATUS, PCP_IRQ_CPL, target - clear_lag) + clear_lag; }

  void invalid_records(unsigned count) {
    for (unsigned i = 0; i < count; i++) env.put_invalid(true, 0x1000 + env.dec.prod);
    env.doorbell(true);
  }

  void wait_records(size_t total, uint64_t limit = 20000) {
    env.tb.wait_until([&] { return records.size() >= total; }, limit, "record write responses");
  }

  // one record held in its write response until the given edge
  void held_record(uint64_t release) {
    if (now() + 100 > release) fatal("scenario reaches edge %llu, too late to hold a record until %llu",
                                     (unsigned long long)now(), (unsigned long long)release);
    env.mem.hold_writes(1u << 0);
    release_at = release;
    invalid_records(1);
  }

  // a register write whose response, raised at edge r, must move irq_o at edge r + lag; returns the
  // edge the response was raised
  uint64_t expect_irq_edge(uint32_t offset, uint32_t value, uint64_t lag, const char* what) {
    const size_t before = irq_changes.size();
    land(offset, value, now() + 10);
    const uint64_t raised = writes.back().raised;
    run_to(raised + lag + 20);
    const bool moved = irq_changes.size() > before;
    check(irq_changes.size() == before + 1 && irq_changes[before] == raised + lag,
          "%s: irq_o changes %zu times, first at edge %s, response raised at edge %llu gives %llu", what,
          irq_changes.size() - before, moved ? std::to_string(irq_changes[before]).c_str() : "none",
          (unsigned long long)raised, (unsigned long long)(raised + lag));
    return raised;
  }

  // reset, the port's leads, then one record to learn the edge from response to cause, and the
  // IRQ_ENABLE and W1C edges checked on its cause
  void power_on() {
    env.power_on();
    uint64_t start = now();
    env.axil.start_write(PCP_IRQ_ENABLE, PCP_IRQ_CPL);
    env.tb.wait_until([&] { return env.axil.write_done(); }, 100, "first write");
    lead_taken = unsigned(writes.back().taken - start);
    lead_raised = unsigned(writes.back().raised - start);
    env.start(4, 3, 4);

    invalid_records(1);
    wait_records(1);
    env.tb.wait_until([&] { return !irq_changes.empty(); }, 1000, "the CPL cause of the first record");
    record_lag = irq_changes[0] - records[0];
    run_to(now() + 20);

    // mask and unmask
    expect_irq_edge(PCP_IRQ_ENABLE, 0, 1, "IRQ_ENABLE cleared with CPL set");
    expect_irq_edge(PCP_IRQ_ENABLE, PCP_IRQ_CPL, 1, "IRQ_ENABLE set with CPL set");

    // W1C, held for the replay as edges from the handshake
    const uint64_t raised = expect_irq_edge(PCP_IRQ_STATUS, PCP_IRQ_CPL, 1, "W1C of CPL");
    clear_lag = raised + 1 - writes.back().taken;
    env.collect(1);
    run_to(now() + 20);
    from = now();
    note("cause %llu edges after the record response, clear %llu edges after the W1C, port leads %u and %u",
         (unsigned long long)record_lag, (unsigned long long)clear_lag, lead_taken, lead_raised);
  }

  // replays the run from the calibration on through the coalescing rules of the interface
  // specification and compares every change of irq_o
  void check_irq(const char* what) {
    // CPL_PROD counts OKAY responses only while no earlier response has failed
    if (failed_records) {
      fail("%s: %zu record write responses other than OKAY, which the replay does not model", what, failed_records);
      return;
    }

    // register values in write order, each scheduled for the edge of its first use
    struct Change {
      uint64_t edge;
      uint32_t offset;
      uint32_t value;
    };
    std::vector<Change> changes;
    uint32_t count = 0, timeout = 0, ctrl = 0, cons = 0, size_log2 = 0;
    for (auto& w : writes) {
      if (w.offset == PCP_IRQ_STATUS) {
        if ((w.strb & 1) && (w.data & PCP_IRQ_CPL)) changes.push_back({w.taken + clear_lag, PCP_IRQ_STATUS, 0});
        continue;
      }
      if (!w.raised) continue;
      uint32_t value;
      if (w.offset == PCP_COALESCE_COUNT) {
        value = count = with_strobes(count, w.data, w.strb) & PCP_COALESCE_COUNT_MASK;
      } else if (w.offset == PCP_COALESCE_TIMEOUT) {
        value = timeout = with_strobes(timeout, w.data, w.strb);
      } else if (w.offset == kCplCons) {
        value = cons = with_strobes(cons, w.data, w.strb) & 0xFFFF;
      } else if (w.offset == kCplSizeLog2 && !(ctrl & PCP_CTRL_CPL_EN)) {
        value = size_log2 = std::min(with_strobes(size_log2, w.data, w.strb), PCP_RING_SIZE_LOG2_MAX);
      } else {
        if (w.offset == PCP_CTRL) ctrl = with_strobes(ctrl, w.data, w.strb);
        continue;
      }
      changes.push_back({w.raised + effect_delay(w.offset), w.offset, value});
    }
    std::stable_sort(changes.begin(), changes.end(), [](const Change& a, const Change& b) { return a.edge < b.edge; });

    // values in force at the start of the replay
    count = timeout = cons = size_log2 = 0;
    auto apply = [&](const Change& c) {
      if (c.offset == PCP_COALESCE_COUNT) count = c.value;
      if (c.offset == PCP_COALESCE_TIMEOUT) timeout = c.value;
      if (c.offset == kCplCons) cons = c.value;
      if (c.offset == kCplSizeLog2) size_log2 = c.value;
    };
    size_t next_change = 0, next_record = 0;
    for (; next_change < changes.size() && changes[next_change].edge <= from; next_change++) apply(changes[next_change]);
    while (next_record < records.size() && records[next_record] + record_lag <= from) next_record++;
    uint16_t prod = uint16_t(next_record);

    std::vector<uint64_t> expected;
    std::vector<const char*> reasons;
    bool status = false;
    uint64_t pending = 0, oldest = 0;
    const uint64_t end = now();
    for (uint64_t edge = from + 1; edge <= end; edge++) {
      bool clear = false;
      for (; next_change < changes.size() && changes[next_change].edge == edge; next_change++) {
        if (changes[next_change].offset == PCP_IRQ_STATUS)
          clear = true;
        else
          apply(changes[next_change]);
      }
      for (; next_record < records.size() && records[next_record] + record_lag == edge; next_record++) {
        prod++;
        if (pending++ == 0) oldest = edge;
      }
      const bool by_count = pending >= std::max<uint64_t>(1, count);
      const bool by_time = timeout != 0 && pending >= 1 && edge - oldest >= timeout;
      const bool by_full = pending >= 1 && uint16_t(prod - cons) == 1u << size_log2;
      const bool set = by_count || by_time || by_full;
      if (set) pending = 0;
      bool next = set ? true : clear ? false : status;
      if (next != status) {
        expected.push_back(edge);
        reasons.push_back(!next ? "W1C" : by_count ? "count" : by_time ? "timeout" : "full ring");
      }
      status = next;
    }

    std::map<std::string, unsigned> tally;
    for (const char* reason : reasons) tally[reason]++;
    note("%s: irq_o rises %u times by the count, %u by the timeout and %u by a full ring, and falls %u times", what,
         tally["count"], tally["timeout"], tally["full ring"], tally["W1C"]);

    std::vector<uint64_t> seen;
    for (uint64_t edge : irq_changes)
      if (edge > from && edge <= end) seen.push_back(edge);
    size_t i = 0;
    while (i < seen.size() && i < expected.size() && seen[i] == expected[i]) i++;
    if (i == seen.size() && i == expected.size()) {
      check(true, "");
      return;
    }
    std::string context;
    for (size_t r = 0; r < records.size(); r++)
      if (records[r] + record_lag > from && context.size() < 400)
        context += " " + std::to_string(records[r] + record_lag);
    fail("%s: irq_o change %zu of %zu is at edge %s, the coalescing rules give %s (%s, %zu changes); records would"
         " raise the cause alone at edges%s", what, i + 1, seen.size(),
         i < seen.size() ? std::to_string(seen[i]).c_str() : "none",
         i < expected.size() ? std::to_string(expected[i]).c_str() : "none", i < reasons.size() ? reasons[i] : "none",
         expected.size(), context.c_str());
  }

  size_t rises_after(uint64_t edge) const {
    size_t n = 0;
    for (size_t i = 0; i < irq_changes.size(); i++)
      if (irq_changes[i] > edge && i % 2 == 0) n++;
    return n;
  }

 private:
  size_t failed_records = 0;
  bool irq_ = false, aw_seen_ = false, w_seen_ = false, bvalid_ = false;
  uint32_t aw_addr_ = 0, w_data_ = 0;
  unsigned w_strb_ = 0;

  void sample() {
    Top* t = env.top();
    uint64_t edge = now() + 1;
    if (release_at && now() >= release_at) {
      env.mem.hold_writes(0);
      release_at = 0;
    }
    if (!env.tb.rst_ni()) {
      records.clear();
      writes.clear();
      irq_changes.clear();
      failed_records = 0;
      irq_ = aw_seen_ = w_seen_ = bvalid_ = false;
      return;
    }
    if (bool(t->irq_o) != irq_) {
      irq_ = t->irq_o;
      irq_changes.push_back(now());
    }
    if (t->s_axil_bvalid_o && !bvalid_ && !writes.empty() && !writes.back().raised) writes.back().raised = now();
    bvalid_ = t->s_axil_bvalid_o;
    if (t->m_axi_bvalid_i && t->m_axi_bready_o && t->m_axi_bid_i == 0) {
      if (t->m_axi_bresp_i == RESP_OKAY)
        records.push_back(edge);
      else
        failed_records++;
    }
    if (t->s_axil_awvalid_i && t->s_axil_awready_o) {
      aw_seen_ = true;
      aw_addr_ = t->s_axil_awaddr_i;
    }
    if (t->s_axil_wvalid_i && t->s_axil_wready_o) {
      w_seen_ = true;
      w_data_ = t->s_axil_wdata_i;
      w_strb_ = t->s_axil_wstrb_i;
    }
    if (aw_seen_ && w_seen_) {
      writes.push_back({edge, 0, aw_addr_, w_data_, w_strb_});
      aw_seen_ = w_seen_ = false;
    }
  }
};

}  // namespace

// reset values, read-back, unused bits and strobes of the two registers
PCP_TEST(irq_coalesce_registers) {
  Env env;
  env.power_on();
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_COUNT), 0, "COALESCE_COUNT after reset");
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_TIMEOUT), 0, "COALESCE_TIMEOUT after reset");
  env.wr(PCP_COALESCE_COUNT, 0xFFFFFFFF);
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_COUNT), 0xFFFF, "COALESCE_COUNT after writing all ones");
  env.wr(PCP_COALESCE_TIMEOUT, 0xFFFFFFFF);
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_TIMEOUT), 0xFFFFFFFF, "COALESCE_TIMEOUT after writing all ones");
  env.wr(PCP_COALESCE_COUNT, 0x12345678, 0x1);
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_COUNT), 0xFF78, "COALESCE_COUNT after a write of byte 0");
  env.wr(PCP_COALESCE_TIMEOUT, 0x12345678, 0xA);
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_TIMEOUT), 0x12FF56FF, "COALESCE_TIMEOUT after a write of bytes 1 and 3");
  env.tb.reset_all();
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_COUNT), 0, "COALESCE_COUNT after a second reset");
  PCP_CHECK_EQ(env.rd(PCP_COALESCE_TIMEOUT), 0, "COALESCE_TIMEOUT after a second reset");
}

// a cause for every COALESCE_COUNT records, for several counts, records alone and in bursts
PCP_TEST(irq_count_only) {
  IrqBench b;
  b.power_on();
  Env& env = b.env;
  for (uint32_t count : {2u, 3u, 5u, 0u, 1u, 16u}) {
    b.land(PCP_COALESCE_COUNT, count, b.now() + 4);
    for (unsigned burst : {1u, 1u, 2u, 1u, 4u, 3u, 1u, 7u, 1u}) {
      size_t before = b.records.size();
      b.invalid_records(burst);
      b.wait_records(before + burst);
      b.run_to(b.now() + 30);
      if (env.top()->irq_o) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
      b.run_to(b.now() + 30 + env.rng() % 60);
      env.drain();
    }
    // the records left over, signalled by a count of one
    b.land(PCP_COALESCE_COUNT, 1, b.now() + 4);
    b.run_to(b.now() + 20);
    if (env.top()->irq_o) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
    b.run_to(b.now() + 20);
  }
  b.check_irq("counts 2, 3, 5, 0, 1 and 16");
  check(b.rises_after(b.from) >= 20, "only %zu causes raised", b.rises_after(b.from));
}

// a cause COALESCE_TIMEOUT cycles after the oldest record not yet signalled
PCP_TEST(irq_timeout_only) {
  IrqBench b;
  b.power_on();
  Env& env = b.env;
  b.land(PCP_COALESCE_COUNT, 0xFFFF, b.now() + 4);
  for (uint32_t timeout : {1u, 2u, 3u, 37u, 500u, 4000u}) {
    b.land(PCP_COALESCE_TIMEOUT, timeout, b.now() + 4);
    for (unsigned round = 0; round < 4; round++) {
      // records that arrive inside the window do not restart it
      unsigned spacing = unsigned(timeout / 3 + env.rng() % 10);
      for (unsigned i = 0; i <= round; i++) {
        size_t before = b.records.size();
        b.invalid_records(1 + unsigned(env.rng() % 2));
        b.wait_records(before + 1);
        b.run_to(b.now() + spacing);
      }
      b.run_to(b.now() + timeout + 80);
      if (env.top()->irq_o) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
      b.run_to(b.now() + 30);
      env.drain();
      b.run_to(b.now() + timeout + 80);
    }
  }

  // the timeout has no effect with a count of 0 or 1
  for (uint32_t count : {0u, 1u}) {
    b.land(PCP_COALESCE_COUNT, count, b.now() + 4);
    size_t before = b.records.size();
    b.invalid_records(3);
    b.wait_records(before + 3);
    b.run_to(b.now() + 40);
    if (env.top()->irq_o) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
    b.run_to(b.now() + 40);
    env.drain();
  }
  b.check_irq("timeouts 1, 2, 3, 37, 500 and 4000");
  check(b.rises_after(b.from) >= 24, "only %zu causes raised", b.rises_after(b.from));
}

// count and timeout together, whichever comes first
PCP_TEST(irq_count_and_timeout) {
  IrqBench b;
  b.power_on();
  Env& env = b.env;
  b.land(PCP_COALESCE_COUNT, 4, b.now() + 4);
  b.land(PCP_COALESCE_TIMEOUT, 300, b.now() + 4);
  for (unsigned round = 0; round < 40; round++) {
    size_t before = b.records.size();
    unsigned burst = 1 + unsigned(env.rng() % 3);
    b.invalid_records(burst);
    b.wait_records(before + burst);
    b.run_to(b.now() + 20 + env.rng() % 400);
    if (env.top()->irq_o && env.rng() % 3) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
    if (round % 6 == 5) env.drain();
  }
  b.run_to(b.now() + 400);
  env.drain();
  b.check_irq("count 4 and timeout 300");
}

// register writes and W1C while records are waiting to be signalled
PCP_TEST(irq_change_while_pending) {
  IrqBench b;
  b.power_on();
  Env& env = b.env;
  auto records = [&](unsigned count) {
    size_t before = b.records.size();
    b.invalid_records(count);
    b.wait_records(before + count);
    b.run_to(b.now() + 40);
  };

  // a count lowered to the number waiting, then below it
  b.land(PCP_COALESCE_COUNT, 8, b.now() + 4);
  records(3);
  check(!env.top()->irq_o, "cause raised with 3 of 8 records");
  b.land(PCP_COALESCE_COUNT, 3, b.now() + 4);
  b.run_to(b.now() + 20);
  check(env.top()->irq_o, "no cause after the count was lowered to the 3 records waiting");
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.land(PCP_COALESCE_COUNT, 6, b.now() + 4);
  records(4);
  b.land(PCP_COALESCE_COUNT, 2, b.now() + 4);
  b.run_to(b.now() + 20);
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);

  // a count raised while records wait keeps them; the ring is emptied first so that it does not fill
  env.drain();
  b.land(PCP_COALESCE_COUNT, 4, b.now() + 4);
  records(3);
  b.land(PCP_COALESCE_COUNT, 10, b.now() + 4);
  records(6);
  check(!env.top()->irq_o, "cause raised with 9 of 10 records");

  // W1C and CPL_EN leave the records waiting
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.land(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN, b.now() + 4);
  b.land(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN, b.now() + 4);
  env.drain();
  records(1);
  check(env.top()->irq_o, "no cause at the tenth record after a W1C and a CPL_EN toggle");
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);

  // a timeout set below the time already waited, then a timeout of zero while records wait
  b.land(PCP_COALESCE_COUNT, 50, b.now() + 4);
  records(2);
  b.run_to(b.now() + 300);
  check(!env.top()->irq_o, "cause raised with no timeout and 2 of 50 records");
  b.land(PCP_COALESCE_TIMEOUT, 100, b.now() + 4);
  b.run_to(b.now() + 20);
  check(env.top()->irq_o, "no cause after a timeout below the time waited");
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.land(PCP_COALESCE_TIMEOUT, 1000, b.now() + 4);
  records(2);
  b.run_to(b.now() + 300);
  b.land(PCP_COALESCE_TIMEOUT, 0, b.now() + 4);
  b.run_to(b.now() + 2000);
  check(!env.top()->irq_o, "cause raised with the timeout cleared and 2 of 50 records");
  b.land(PCP_COALESCE_TIMEOUT, 5000, b.now() + 4);
  b.run_to(b.now() + 200);
  check(!env.top()->irq_o, "cause raised before the new timeout");

  // strobes
  b.land(PCP_COALESCE_COUNT, 0, b.now() + 4, 0x2);
  b.run_to(b.now() + 20);
  check(!env.top()->irq_o, "cause raised by a write of count byte 1");
  b.land(PCP_COALESCE_COUNT, 0, b.now() + 4, 0x1);
  b.run_to(b.now() + 20);
  check(env.top()->irq_o, "no cause after the count was written to zero");
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.run_to(b.now() + 20);
  env.drain();

  // a full ring sets the cause with the count above the ring size and no timeout
  const unsigned size = env.cpl.size();
  b.land(PCP_COALESCE_COUNT, size + 4, b.now() + 4);
  b.land(PCP_COALESCE_TIMEOUT, 0, b.now() + 4);
  records(size - 1);
  check(!env.top()->irq_o, "cause raised with %u of %u records in a ring of %u", size - 1, size + 4, size);
  records(1);
  check(env.top()->irq_o, "no cause when record %u filled the ring of %u with a count of %u", size, size, size + 4);
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);

  // a ring left full with every record signalled raises nothing, and the records stalled behind it
  // count from zero once it is drained
  size_t before = b.records.size();
  b.invalid_records(4);
  b.run_to(b.now() + 300);
  check(b.records.size() == before, "%zu records written into a full ring", b.records.size() - before);
  check(!env.top()->irq_o, "cause raised by a full ring with no record waiting");
  env.drain();
  b.wait_records(before + 4);
  b.run_to(b.now() + 40);
  check(!env.top()->irq_o, "cause raised with 4 of %u records after the full ring was drained", size + 4);
  b.land(PCP_COALESCE_COUNT, 4, b.now() + 4);
  b.run_to(b.now() + 20);
  check(env.top()->irq_o, "no cause after the count was lowered to the 4 records waiting");
  b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.run_to(b.now() + 20);
  env.drain();
  b.check_irq("register changes while records wait");
}

namespace {

constexpr uint64_t kRelease = 1500;

uint64_t last_lone_edge(const IrqBench& b) { return b.records.back() + b.record_lag; }

// a record signalled under a count of one, the cause cleared or left set, then under the count the
// records waiting and one more held until kRelease
void count_scenario(IrqBench& b, uint32_t count, unsigned waiting, bool clear) {
  b.power_on();
  b.land(PCP_COALESCE_COUNT, 1, b.now() + 4);
  b.invalid_records(1);
  b.wait_records(b.records.size() + 1);
  b.run_to(b.now() + 20);
  if (clear) b.land(PCP_IRQ_STATUS, PCP_IRQ_CPL, b.now() + 4);
  b.land(PCP_COALESCE_COUNT, count, b.now() + 4);
  if (waiting) {
    size_t before = b.records.size();
    b.invalid_records(waiting);
    b.wait_records(before + waiting);
  }
  b.held_record(kRelease);
}

// a ring holding one record less than its size, none signalled and all read by software but
// CPL_CONS not yet written, under a count above the ring size; the record that fills the ring is held
// until kRelease
void full_ring_scenario(IrqBench& b) {
  b.power_on();
  const unsigned size = b.env.cpl.size();
  b.land(PCP_COALESCE_COUNT, size + 4, b.now() + 4);
  const size_t before = b.records.size();
  b.invalid_records(size - 1);
  b.wait_records(before + size - 1);
  b.run_to(b.now() + 40);
  b.env.drain(false);
  b.held_record(kRelease);
}

// one record held until kRelease under a timeout and a count it never reaches
void timeout_scenario(IrqBench& b, uint32_t timeout) {
  b.power_on();
  b.land(PCP_COALESCE_COUNT, 0xFFFF, b.now() + 4);
  b.land(PCP_COALESCE_TIMEOUT, timeout, b.now() + 4);
  b.held_record(kRelease);
}

}  // namespace

// a W1C meeting a record, around the edge at which the record sets the cause or, below the count,
// only counts
PCP_TEST(irq_w1c_meets_record) {
  for (bool reaches : {true, false}) {
    test_state().context = reaches ? "record reaching the count" : "record below the count";
    const uint32_t count = reaches ? 2 : 3;
    uint64_t event;
    {
      IrqBench b;
      count_scenario(b, count, 1, false);
      b.wait_records(b.records.size() + 1, 5000);
      event = last_lone_edge(b);
    }
    bool same = false;
    for (int offset = -3; offset <= 3; offset++) {
      IrqBench b;
      count_scenario(b, count, 1, false);
      const size_t total = b.records.size() + 1;
      const uint64_t clears = b.land_clear(event + offset);
      b.wait_records(total, 5000);
      if (!check(last_lone_edge(b) == event, "runs differ: the held record counts at edge %llu, first run %llu",
                 (unsigned long long)last_lone_edge(b), (unsigned long long)event))
        continue;
      same = same || clears == event;
      b.run_to(std::max(clears, event) + 30);
      const bool high = b.env.top()->irq_o;
      if (reaches)
        check(high == (clears <= event), "W1C clearing at edge %llu, record raising the cause at %llu: irq_o %u",
              (unsigned long long)clears, (unsigned long long)event, unsigned(high));
      else
        check(!high, "W1C clearing at edge %llu, record below the count at %llu: irq_o still high",
              (unsigned long long)clears, (unsigned long long)event);

      // the record below the count is still waiting, so one more reaches it
      if (!reaches) {
        b.invalid_records(1);
        b.wait_records(b.records.size() + 1);
        b.run_to(b.now() + 30);
        check(b.env.top()->irq_o, "W1C clearing at edge %llu dropped the record counted at %llu",
              (unsigned long long)clears, (unsigned long long)event);
      }
      b.check_irq("W1C around a record");
    }
    check(same, "no run had the W1C clear in the edge of the record");
  }
  test_state().context.clear();
}

// a COALESCE_COUNT write meeting the record that reaches the old or the new count
PCP_TEST(irq_count_write_meets_record) {
  struct Case {
    uint32_t old_count, new_count;
    unsigned waiting;
  };
  for (const Case& c : {Case{3, 5, 2}, Case{5, 3, 2}, Case{3, 2, 2}, Case{4, 0, 1}}) {
    char context[64];
    std::snprintf(context, sizeof context, "count %u written as %u", c.old_count, c.new_count);
    test_state().context = context;
    uint64_t event;
    {
      IrqBench b;
      count_scenario(b, c.old_count, c.waiting, true);
      b.wait_records(b.records.size() + 1, 5000);
      event = last_lone_edge(b);
    }
    bool same = false;
    for (int offset = -3; offset <= 3; offset++) {
      IrqBench b;
      count_scenario(b, c.old_count, c.waiting, true);
      const size_t total = b.records.size() + 1;
      const uint64_t effect = b.land_effect(PCP_COALESCE_COUNT, c.new_count, event + offset);
      b.wait_records(total, 5000);
      if (!check(last_lone_edge(b) == event, "runs differ: the held record counts at edge %llu, first run %llu",
                 (unsigned long long)last_lone_edge(b), (unsigned long long)event))
        continue;
      same = same || effect == event;
      b.run_to(std::max(effect, event) + 30);
      b.check_irq("count write around a record");
    }
    check(same, "no run had the write take effect in the edge of the record");
  }
  test_state().context.clear();
}

// a CPL_CONS write meeting the record that fills the ring, which alone sets the cause
PCP_TEST(irq_cons_write_meets_full_ring) {
  uint64_t event;
  {
    IrqBench b;
    full_ring_scenario(b);
    b.wait_records(b.records.size() + 1, 5000);
    event = last_lone_edge(b);
    b.run_to(event + 30);
    check(b.env.top()->irq_o, "no cause when the record at edge %llu filled the ring", (unsigned long long)event);
    b.check_irq("full ring with no CPL_CONS write");
  }
  bool same = false;
  for (int offset = -3; offset <= 3; offset++) {
    IrqBench b;
    full_ring_scenario(b);
    const size_t total = b.records.size() + 1;
    const uint16_t cons = b.env.cpl.cons;
    const uint64_t effect = b.land_effect(PCP_CPL_RING + PCP_RING_CONS, cons, event + offset);
    note("CPL_CONS write taken at edge %llu, response raised at %llu", (unsigned long long)b.writes.back().taken,
         (unsigned long long)b.writes.back().raised);
    b.wait_records(total, 5000);
    if (!check(last_lone_edge(b) == event, "runs differ: the held record counts at edge %llu, first run %llu",
               (unsigned long long)last_lone_edge(b), (unsigned long long)event))
      continue;
    same = same || effect == event;
    b.run_to(std::max(effect, event) + 30);
    const bool high = b.env.top()->irq_o;
    check(high == (effect > event), "CPL_CONS written as %u and in use from edge %llu, record filling the ring at %llu:"
          " irq_o %u", cons, (unsigned long long)effect, (unsigned long long)event, unsigned(high));
    b.check_irq("CPL_CONS write around the record that fills the ring");
  }
  check(same, "no run had the CPL_CONS write in use from the edge of the record");
}

// a COALESCE_TIMEOUT write meeting the end of the timeout
PCP_TEST(irq_timeout_write_meets_timeout) {
  struct Case {
    uint32_t old_timeout, new_timeout;
  };
  for (const Case& c : {Case{200, 400}, Case{400, 200}, Case{200, 0}, Case{200, 199}, Case{199, 200}}) {
    char context[64];
    std::snprintf(context, sizeof context, "timeout %u written as %u", c.old_timeout, c.new_timeout);
    test_state().context = context;
    uint64_t deadline;
    {
      IrqBench b;
      timeout_scenario(b, c.old_timeout);
      b.wait_records(b.records.size() + 1, 5000);
      deadline = last_lone_edge(b) + std::min(c.old_timeout, c.new_timeout ? c.new_timeout : c.old_timeout);
    }
    bool same = false;
    for (int offset = -3; offset <= 3; offset++) {
      IrqBench b;
      timeout_scenario(b, c.old_timeout);
      b.wait_records(b.records.size() + 1, 5000);
      const uint64_t effect = b.land_effect(PCP_COALESCE_TIMEOUT, c.new_timeout, deadline + offset);
      same = same || effect == deadline;
      b.run_to(std::max<uint64_t>(effect, last_lone_edge(b) + std::max(c.old_timeout, c.new_timeout)) + 30);
      b.check_irq("timeout write around the end of the timeout");
    }
    check(same, "no run had the write take effect in the edge the timeout ends");
  }
  test_state().context.clear();
}

// decode and encode traffic with coalescing changed on the fly and a handler that answers late;
// the handler reads records only after an interrupt, so every record must be signalled
PCP_TEST(irq_lagging_handler) {
  IrqBench b(AxiMemConfig::stress(), false);
  b.power_on();
  Env& env = b.env;
  static const unsigned codes[][4] = {{5, 16, 32, 0}, {7, 64, 128, 11}, {8, 100, 200, 8}, {9, 256, 480, 16}};
  const unsigned jobs = 300;
  unsigned submitted = 0, handled = 0, settings = 0;
  uint64_t service_at = 0;
  uint64_t next_setting = b.now();
  uint64_t progress = b.now();
  size_t read = env.records.size();
  while (submitted < jobs || env.pending()) {
    if (env.records.size() != read || !env.pending()) {
      read = env.records.size();
      progress = b.now();
    }
    if (b.now() > progress + 200000)
      fatal("no record read for 200000 cycles with %zu jobs outstanding: CPL_PROD %u, CPL_CONS %u, IRQ_STATUS 0x%x,"
            " irq_o %u, COALESCE_COUNT %u, COALESCE_TIMEOUT %u", env.dec_expect.size() + env.enc_expect.size(),
            env.rd_ring(env.cpl, PCP_RING_PROD), env.cpl.cons, env.rd(PCP_IRQ_STATUS), unsigned(env.top()->irq_o),
            env.rd(PCP_COALESCE_COUNT), env.rd(PCP_COALESCE_TIMEOUT));

    // the coalescing settings change every few thousand cycles; a count above one always has a timeout
    if (b.now() >= next_setting) {
      const bool coalesce = env.rng() % 5 != 0;
      env.wr(PCP_COALESCE_COUNT, coalesce ? 2 + uint32_t(env.rng() % 12) : uint32_t(env.rng() % 2));
      env.wr(PCP_COALESCE_TIMEOUT, coalesce ? 1 + uint32_t(env.rng() % 3000) : uint32_t(env.rng() % 2) * 500);
      next_setting = b.now() + 500 + env.rng() % 6000;
      settings++;
    }

    // traffic in groups
    if (submitted < jobs && env.rng() % 8 == 0 && env.dec_expect.size() < 6 && env.enc_expect.size() < 6) {
      const unsigned group = 1 + unsigned(env.rng() % 4);
      bool rang[2] = {false, false};
      for (unsigned i = 0; i < group && submitted < jobs; i++, submitted++) {
        const bool decode = env.rng() % 2;
        if ((decode ? env.dec_expect : env.enc_expect).size() >= 6) break;
        const unsigned which = unsigned(env.rng() % 5);
        if (which == 4) {
          env.put_invalid(decode, 0x7000 + submitted);
        } else {
          const unsigned* c = codes[which];
          Env::JobOpts options;
          options.doorbell = false;
          env.put_job(decode, make_code(c[0], c[1], c[2], c[3], uint16_t(30 + which)), 0x7000 + submitted, options);
        }
        rang[decode ? 0 : 1] = true;
      }
      if (rang[0]) env.doorbell(true);
      if (rang[1]) env.doorbell(false);
    }

    // the handler answers the interrupt late, clears the cause, then reads every record
    if (env.top()->irq_o && !service_at) service_at = b.now() + 1 + env.rng() % (env.rng() % 4 ? 300 : 6000);
    if (service_at && b.now() >= service_at) {
      env.wr(PCP_IRQ_STATUS, PCP_IRQ_CPL);
      env.drain();
      service_at = 0;
      handled++;
    }
    env.tb.step(1 + unsigned(env.rng() % 16));
  }
  b.run_to(b.now() + 200);
  b.check_irq("traffic with a lagging handler");
  check(handled >= 20 && settings >= 10, "%u interrupts handled and %u settings over the run", handled, settings);
  note("%u jobs, %u interrupts handled, %u settings, %llu cycles", jobs, handled, settings,
       (unsigned long long)(b.now() - b.from));
  env.wait_idle();
}
