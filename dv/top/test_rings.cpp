#include "top_env.h"

using namespace pcp;

namespace {

// descriptor entries covered by the descriptor reads so far
unsigned entries_read(Env& env) {
  unsigned bytes = 0;
  for (auto& a : env.mem.log())
    if (!a.write && a.id == 0) bytes += a.beats * 16;
  return bytes / kDescBytes;
}

unsigned count_accesses(Env& env, bool write, unsigned id, size_t from = 0) {
  unsigned n = 0;
  auto& log = env.mem.log();
  for (size_t i = from; i < log.size(); i++)
    if (log[i].write == write && log[i].id == id) n++;
  return n;
}

// descriptor reads and record writes cover the entries of index mod size, in index order
void check_entry_order(Env& env, const char* what, uint16_t dec_first, uint16_t cpl_first) {
  uint16_t index[2] = {dec_first, cpl_first};
  uint64_t offset[2] = {0, 0};
  for (auto& a : env.mem.log()) {
    if (a.id != 0) continue;
    Ring& r = a.write ? env.cpl : env.dec;
    unsigned bytes = a.write ? kCplBytes : kDescBytes;
    if (!a.write && !(a.addr >= r.base && a.addr < r.base + r.size() * bytes)) continue;
    uint64_t start = a.addr & ~uint64_t(15);
    uint64_t end = start + a.beats * 16;
    for (uint64_t at = start; at < end;) {
      uint16_t& i = index[a.write];
      uint64_t& done = offset[a.write];
      uint64_t expect = env.entry_addr(r, i, bytes) + done;
      if (at != expect) {
        fail("%s: %s at %llx, expected the entry of index %u at %llx", what,
             a.write ? "record write" : "descriptor read", (unsigned long long)at, i, (unsigned long long)expect);
        return;
      }
      uint64_t chunk = std::min<uint64_t>(end - at, bytes - done);
      at += chunk;
      done += chunk;
      if (done == bytes) {
        done = 0;
        i++;
      }
    }
  }
  check(true, "");
}

}  // namespace

// an enabled ring whose producer equals its consumer is never read
PCP_TEST(ring_empty) {
  Env env;
  env.power_on();
  env.start(3, 3, 3);
  env.tb.step(2000);
  check(env.mem.log().empty(), "%zu bursts with every ring empty", env.mem.log().size());
  PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS with empty rings");
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD with empty rings");
}

// jobs that fail validation pass through both engines in order
PCP_TEST(ring_basic) {
  Env env;
  env.power_on();
  env.start(3, 3, 4);
  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL);
  for (unsigned i = 0; i < 5; i++) env.put_invalid(true, 0xD000 + i);
  for (unsigned i = 0; i < 3; i++) env.put_invalid(false, 0xE000 + i);
  env.doorbell(true);
  env.doorbell(false);
  env.collect(8);
  PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 5, "DEC_CONS");
  PCP_CHECK_EQ(env.rd(PCP_ENC_RING + PCP_RING_CONS), 3, "ENC_CONS");
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 8, "CPL_PROD");
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & PCP_IRQ_CPL, PCP_IRQ_CPL, "IRQ_STATUS.CPL");
  check(env.top()->irq_o, "irq_o low with CPL set and enabled");
  env.wait_idle();
  env.check_ring_accesses_only("jobs that fail validation");
  check_entry_order(env, "ring_basic", 0, 0);
}

// ring sizes from one entry up, several times round each
PCP_TEST(ring_sizes_wrap) {
  Env env(AxiMemConfig::stress(), 2000000);
  env.power_on();
  unsigned sizes[][2] = {{0, 0}, {1, 0}, {0, 1}, {2, 1}, {1, 3}, {3, 2}, {5, 5}, {4, 0}};
  for (auto& s : sizes) {
    env.wr(PCP_CTRL, 0);
    env.tb.reset_all();
    env.mem.clear_log();
    env.dec_expect.clear();
    env.enc_expect.clear();
    env.start(s[0], s[0], s[1]);
    unsigned dsize = 1u << s[0], csize = 1u << s[1];
    unsigned total = 3 * std::max(dsize, csize) + 1;
    unsigned done = 0;
    while (done < total) {
      // keep each ring at or below its size, and the records at or below the completion ring's
      unsigned batch = std::min({dsize, csize, total - done});
      for (unsigned i = 0; i < batch; i++) env.put_invalid(true, 0xA0000 + done + i);
      env.doorbell(true);
      env.collect(batch);
      done += batch;
    }
    char what[64];
    snprintf(what, sizeof what, "decode ring 2^%u, completion ring 2^%u", s[0], s[1]);
    check_entry_order(env, what, 0, 0);
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), total, "DEC_CONS after wrapping");
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), total, "CPL_PROD after wrapping");
  }
}

// the 16-bit indices wrap at 65,536 while the entries wrap at the ring size
PCP_TEST(index_wrap) {
  Env env(AxiMemConfig::fast(), 6000000);
  env.power_on();
  env.start(4, 3, 4);
  unsigned total = 65536 + 40;
  unsigned done = 0;
  size_t failures = test_state().failures.size();
  while (done < total) {
    unsigned batch = std::min(16u, total - done);
    for (unsigned i = 0; i < batch; i++) env.put_invalid(true, done + i);
    env.doorbell(true);
    env.collect(batch, 20000);
    done += batch;
    if (test_state().failures.size() > failures) break;
    if (done % 4096 == 0) env.mem.clear_log();
  }
  PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), total & 0xFFFF, "DEC_CONS after wrapping at 65,536");
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), total & 0xFFFF, "CPL_PROD after wrapping at 65,536");
  check(env.records.back().c.ring_index == uint16_t(total - 1), "last RING_INDEX %u", env.records.back().c.ring_index);

  // the consumer starts at zero, so the encode ring needs the same count
  done = 0;
  while (done < total) {
    unsigned batch = std::min(8u, total - done);
    for (unsigned i = 0; i < batch; i++) env.put_invalid(false, done + i);
    env.doorbell(false);
    env.collect(batch, 20000);
    done += batch;
    if (test_state().failures.size() > failures) break;
    if (done % 4096 == 0) env.mem.clear_log();
  }
  PCP_CHECK_EQ(env.rd(PCP_ENC_RING + PCP_RING_CONS), total & 0xFFFF, "ENC_CONS after wrapping at 65,536");
}

// a producer write while the descriptor is being read takes effect for the next fetch
PCP_TEST(prod_write_during_fetch) {
  for (unsigned delay = 0; delay < 12; delay++) {
    test_state().context = "release " + std::to_string(delay) + " cycles into the DEC_PROD write";
    Env env(AxiMemConfig::fast());
    env.power_on();
    env.start(3, 3, 4);
    env.mem.hold_reads(1u << 0);
    for (unsigned i = 0; i < 3; i++) env.put_invalid(true, 0xB000 + i);
    env.wr(PCP_DEC_RING + PCP_RING_PROD, 1);
    env.tb.wait_until([&] { return env.mem.rd_outstanding(0) > 0; }, 1000, "descriptor read");
    // release the read data so that it lands around the register write
    env.axil.random_delays = false;
    env.axil.start_write(PCP_DEC_RING + PCP_RING_PROD, 3);
    env.tb.step(delay / 2);
    env.mem.hold_reads(0);
    env.tb.wait_until([&] { return env.axil.write_done(); }, 100, "DEC_PROD write");
    env.axil.random_delays = true;
    env.collect(3);
    env.wait_idle();
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 3, "DEC_CONS");
    check(!env.pending(), "jobs without records");
  }
}

// a full completion ring stalls the engine until software advances CPL_CONS
PCP_TEST(cpl_ring_full) {
  for (unsigned log2 : {0u, 1u, 2u}) {
    Env env;
    env.power_on();
    env.start(4, 4, log2);
    unsigned size = 1u << log2;
    unsigned jobs = 3 * size + 2;
    for (unsigned i = 0; i < jobs; i++) env.put_invalid(i % 3 != 0, 0xC000 + i);
    env.doorbell(true);
    env.doorbell(false);
    unsigned seen = 0;
    while (seen < jobs) {
      env.tb.step(1500);
      uint16_t prod = uint16_t(env.rd(PCP_CPL_RING + PCP_RING_PROD));
      unsigned expect = std::min(jobs, seen + size);
      check(prod == expect, "completion ring of %u: CPL_PROD %u with CPL_CONS %u, expected %u", size, prod, seen, expect);
      size_t writes_before = count_accesses(env, true, 0);
      env.tb.step(500);
      check(count_accesses(env, true, 0) == writes_before, "record written into a full completion ring of %u", size);
      unsigned got = env.drain(false);
      // advance the consumer one record at a time
      for (unsigned i = 0; i < got; i++) {
        env.wr(PCP_CPL_RING + PCP_RING_CONS, uint16_t(seen + i + 1));
        env.tb.step(300);
      }
      seen += got;
      if (got == 0) fatal("no progress with the completion ring full at %u", seen);
      // one more record per slot freed, while the oldest unread ones are still ahead
      (void)expect;
    }
    check(!env.pending(), "jobs without records");
  }
}

// a cleared CPL_EN stalls the engines; setting it resumes them
PCP_TEST(cpl_enable_stall) {
  Env env;
  env.power_on();
  env.start(3, 3, 4, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN);
  for (unsigned i = 0; i < 4; i++) env.put_invalid(true, 0xF000 + i);
  for (unsigned i = 0; i < 2; i++) env.put_invalid(false, 0xF100 + i);
  env.doorbell(true);
  env.doorbell(false);
  env.tb.step(3000);
  check(count_accesses(env, true, 0) == 0, "record written while CPL_EN is clear");
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD with CPL_EN clear");
  check(!(env.rd(PCP_STATUS) & PCP_STATUS_IDLE), "IDLE set with records waiting");
  env.wr(PCP_CTRL, 7);
  env.collect(6);
  env.wait_idle();
}

namespace {

struct Case {
  const char* what;
  bool decode;
  Descriptor d;
  uint8_t status;
};

Descriptor base_desc(bool decode) {
  Descriptor d;
  d.n_log2 = 10;
  d.list_size = 1;
  d.flags = 0;
  d.k = 512;
  d.e = 1024;
  d.crc_len = 16;
  d.profile_id = 7;
  d.crc_poly = 0x1021;
  d.mask_addr = 0x5000'0000ULL;
  d.in_addr = 0x5100'0000ULL;
  d.out_addr = 0x5200'0000ULL;
  d.comb_addr = decode ? 0x5300'0000ULL : 0;
  return d;
}

std::vector<Case> validation_cases() {
  std::vector<Case> cs;
  auto add = [&](const char* what, bool decode, auto edit, uint8_t status) {
    Descriptor d = base_desc(decode);
    edit(d);
    cs.push_back({what, decode, d, status});
  };
  for (bool dec : {true, false}) {
    add("N_LOG2 of 4", dec, [](Descriptor& d) { d.n_log2 = 4; d.k = 8; d.e = 16; d.crc_len = 0; }, ST_INVALID);
    add("N_LOG2 of 0", dec, [](Descriptor& d) { d.n_log2 = 0; d.k = 1; d.e = 1; d.crc_len = 0; }, ST_INVALID);
    add("N_LOG2 above log2 N_MAX", dec, [](Descriptor& d) { d.n_log2 = PCP_N_MAX_LOG2 + 1; d.e = 2048; }, ST_INVALID);
    add("N_LOG2 of 255", dec, [](Descriptor& d) { d.n_log2 = 255; }, ST_INVALID);
    add("K of 0", dec, [](Descriptor& d) { d.k = 0; d.crc_len = 0; }, ST_INVALID);
    add("K above N", dec, [](Descriptor& d) { d.k = 1025; d.e = 1024; }, ST_INVALID);
    add("E below K", dec, [](Descriptor& d) { d.e = 511; }, ST_INVALID);
    add("E above N", dec, [](Descriptor& d) { d.e = 1025; }, ST_INVALID);
    add("C of 25", dec, [](Descriptor& d) { d.crc_len = 25; }, ST_INVALID);
    add("C equal to K", dec, [](Descriptor& d) { d.k = 16; d.crc_len = 16; }, ST_INVALID);
    add("C above K", dec, [](Descriptor& d) { d.k = 8; d.crc_len = 16; }, ST_INVALID);
  }
  for (unsigned bit = 7; bit < 16; bit++)
    add("a Chase bit in an encode descriptor", false, [bit](Descriptor& d) { d.flags = uint16_t(1u << bit); },
        ST_INVALID);
  add("CHASE_T of 7", true, [](Descriptor& d) { d.flags = chase_flags(7, 1); }, ST_INVALID);
  add("CHASE_T of 7 with P of 64", true, [](Descriptor& d) { d.flags = chase_flags(7, 64); }, ST_INVALID);
  add("CHASE_T with C of 0", true, [](Descriptor& d) { d.crc_len = 0; d.flags = chase_flags(1, 1); }, ST_INVALID);
  add("P of 3 with CHASE_T of 1", true, [](Descriptor& d) { d.flags = chase_flags(1, 3); }, ST_INVALID);
  add("P of 64 with CHASE_T of 5", true, [](Descriptor& d) { d.flags = chase_flags(5, 64); }, ST_INVALID);
  add("CHASE_T of 6 above E of 5", true, [](Descriptor& d) {
    d.n_log2 = 5;
    d.k = 3;
    d.e = 5;
    d.crc_len = 1;
    d.flags = chase_flags(6, 1);
  }, ST_INVALID);
  add("LIST_SIZE of 0", true, [](Descriptor& d) { d.list_size = 0; }, ST_INVALID);
  add("LIST_SIZE of 3", true, [](Descriptor& d) { d.list_size = 3; }, ST_INVALID);
  add("LIST_SIZE of 64", true, [](Descriptor& d) { d.list_size = 64; }, ST_INVALID);
  add("LIST_SIZE of 24", true, [](Descriptor& d) { d.list_size = 24; }, ST_INVALID);
  add("LIST_SIZE of 33", true, [](Descriptor& d) { d.list_size = 33; }, ST_INVALID);
  if (16u * 4096 > (1u << PCP_N_MAX_LOG2))
    add("LIST_SIZE of 16 with N of 4096 above N_MAX", true, [](Descriptor& d) { d.n_log2 = 12; d.e = 4096; d.list_size = 16; }, ST_INVALID);
  if (32u * 2048 > (1u << PCP_N_MAX_LOG2))
    add("LIST_SIZE of 32 with N of 2048 above N_MAX", true, [](Descriptor& d) { d.n_log2 = 11; d.e = 2048; d.list_size = 32; }, ST_INVALID);
  add("LIST_SIZE of 32 with N of 8192", true, [](Descriptor& d) { d.n_log2 = 13; d.e = 8192; d.list_size = 32; }, ST_INVALID);
  add("ADAPTIVE with Lmax of 32 and C of 0", true, [](Descriptor& d) { d.n_log2 = 9; d.e = 512; d.k = 256; d.list_size = 32; d.crc_len = 0; d.flags = PCP_FLAG_ADAPTIVE; }, ST_INVALID);
  add("LIST_SIZE of 2 with N of 8192", true, [](Descriptor& d) { d.n_log2 = 13; d.e = 8192; d.list_size = 2; }, ST_INVALID);
  if (8u * 4096 > (1u << PCP_N_MAX_LOG2))
    add("LIST_SIZE of 8 with N of 4096 above N_MAX", true, [](Descriptor& d) { d.n_log2 = 12; d.e = 4096; d.list_size = 8; }, ST_INVALID);
  add("ADAPTIVE with C of 0", true, [](Descriptor& d) { d.list_size = 4; d.crc_len = 0; d.flags = PCP_FLAG_ADAPTIVE; }, ST_INVALID);
  add("ADAPTIVE with LIST_SIZE of 1", true, [](Descriptor& d) { d.flags = PCP_FLAG_ADAPTIVE; }, ST_INVALID);
  add("K of 0 and LIST_SIZE of 2", true, [](Descriptor& d) { d.k = 0; d.crc_len = 0; d.list_size = 2; }, ST_INVALID);
  add("COMBINE and CHASE_T of 7", true, [](Descriptor& d) { d.flags = PCP_FLAG_COMBINE | chase_flags(7, 1); },
      ST_INVALID);
  add("ADAPTIVE in an encode descriptor", false, [](Descriptor& d) { d.flags = PCP_FLAG_ADAPTIVE; }, ST_INVALID);
  add("OUT_CODEWORD in an encode descriptor", false, [](Descriptor& d) { d.flags = PCP_FLAG_OUT_CODEWORD; }, ST_INVALID);
  add("COMBINE in an encode descriptor", false, [](Descriptor& d) { d.flags = PCP_FLAG_COMBINE; }, ST_INVALID);
  add("COMB_SG in an encode descriptor", false, [](Descriptor& d) { d.flags = PCP_FLAG_COMB_SG; }, ST_INVALID);

  // features this build does not accept complete UNSUPPORTED; the accepted ones run in the data suite
  Build accepted = build_accepted();
  auto feature = [&](const char* what, auto edit) {
    Descriptor d = base_desc(true);
    edit(d);
    const uint8_t status = validate(d, true, accepted);
    if (status != ST_OK) cs.push_back({what, true, d, status});
  };
  feature("LIST_SIZE of 2", [](Descriptor& d) { d.list_size = 2; });
  if (8u * 4096 <= (1u << PCP_N_MAX_LOG2))
    feature("LIST_SIZE of 8 with N of 4096", [](Descriptor& d) { d.n_log2 = 12; d.e = 4096; d.list_size = 8; });
  feature("ADAPTIVE with LIST_SIZE of 4", [](Descriptor& d) { d.list_size = 4; d.flags = PCP_FLAG_ADAPTIVE; });
  feature("LIST_SIZE of 16", [](Descriptor& d) { d.list_size = 16; });
  feature("LIST_SIZE of 32", [](Descriptor& d) { d.list_size = 32; });
  feature("LIST_SIZE of 32 with N of 128", [](Descriptor& d) { d.n_log2 = 7; d.e = 128; d.k = 64; d.list_size = 32; });
  feature("ADAPTIVE with LIST_SIZE of 32", [](Descriptor& d) { d.list_size = 32; d.flags = PCP_FLAG_ADAPTIVE; });
  feature("Chase at LIST_SIZE of 16", [](Descriptor& d) { d.list_size = 16; d.flags = chase_flags(3, 8); });
  feature("COMBINE", [](Descriptor& d) { d.flags = PCP_FLAG_COMBINE; });
  feature("COMBINE with COMB_SG", [](Descriptor& d) { d.flags = PCP_FLAG_COMBINE | PCP_FLAG_COMB_SG; });
  return cs;
}

}  // namespace

// every row of the validation table, with no access to the job's buffers
PCP_TEST(validation) {
  Env env(AxiMemConfig::stress(), 1000000);
  env.power_on();
  env.start(4, 4, 5);
  auto cases = validation_cases();
  unsigned tag = 0x100;
  for (size_t i = 0; i < cases.size(); i += 8) {
    unsigned batch = 0;
    for (size_t j = i; j < cases.size() && j < i + 8; j++, batch++) {
      Case& c = cases[j];
      c.d.tag = tag++;
      Expect e;
      e.record.status = c.status;
      env.put(c.decode, c.d, e);
      note("tag %x: %s %s", c.d.tag, c.decode ? "decode" : "encode", c.what);
    }
    env.doorbell(true);
    env.doorbell(false);
    env.collect(batch);
  }
  env.wait_idle();
  env.check_ring_accesses_only("descriptors that fail validation");
}

// the typed table and the reference model's validate() give the same statuses
PCP_TEST(validation_model_agrees) {
  for (auto& c : validation_cases()) {
    uint8_t m = validate(c.d, c.decode, build_accepted());
    check(m == c.status, "%s %s: model gives %s, the table %s", c.decode ? "decode" : "encode", c.what,
          status_name(m).c_str(), status_name(c.status).c_str());
  }
}

namespace {

void fetch_error(bool decode, unsigned resp) {
  Env env;
  env.power_on();
  env.start(3, 3, 4);
  env.wr(PCP_IRQ_ENABLE, 0xF);
  Ring& ring = decode ? env.dec : env.enc;
  uint32_t halt = decode ? PCP_STATUS_DEC_HALT : PCP_STATUS_ENC_HALT;
  uint32_t cause = decode ? PCP_IRQ_DEC_RING_ERR : PCP_IRQ_ENC_RING_ERR;
  uint32_t enable = decode ? PCP_CTRL_DEC_EN : PCP_CTRL_ENC_EN;
  const char* name = decode ? "decode" : "encode";

  for (unsigned i = 0; i < 6; i++) env.put_invalid(decode, 0x9000 + i);
  int err = env.mem.add_error(env.entry_addr(ring, 3, kDescBytes) + 16 * (env.rng() % 4), 16, resp, true, false);
  env.doorbell(decode);

  // jobs ahead of the failed entry complete, and nothing is written for it
  env.collect(3);
  env.tb.step(3000);
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 3, "CPL_PROD after a descriptor read error");
  PCP_CHECK_EQ(env.rd(ring.regs + PCP_RING_CONS), 3, "consumer index after a descriptor read error");
  uint32_t status = env.rd(PCP_STATUS);
  check((status & halt) != 0, "%s ring: STATUS 0x%x without its HALT bit", name, status);
  check((status & PCP_STATUS_IDLE) != 0, "%s ring halted: STATUS 0x%x not IDLE", name, status);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), cause | PCP_IRQ_CPL, "IRQ_STATUS after a descriptor read error");
  check(env.top()->irq_o, "irq_o low with the ring error cause set and enabled");

  // the other ring still runs
  env.put_invalid(!decode, 0x9100);
  env.doorbell(!decode);
  env.collect(1);

  // clearing the enable clears HALT, setting it resumes at the consumer index
  env.mem.remove_error(err);
  env.wr(PCP_CTRL, 7 & ~enable);
  status = env.rd(PCP_STATUS);
  check(!(status & halt), "%s ring: HALT still set with its enable clear", name);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & cause, cause, "ring error cause cleared without a write");
  env.wr(PCP_IRQ_STATUS, cause);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & cause, 0, "ring error cause after W1C");
  env.wr(PCP_CTRL, 7);
  env.collect(3);
  PCP_CHECK_EQ(env.rd(ring.regs + PCP_RING_CONS), 6, "consumer index after recovery");
  env.wait_idle();

  // a read that fails after the enable was cleared raises the cause without HALT
  env.mem.hold_reads(1u << 0);
  env.put_invalid(decode, 0x9200);
  err = env.mem.add_error(env.entry_addr(ring, 6, kDescBytes), kDescBytes, resp, true, false);
  env.doorbell(decode);
  env.tb.wait_until([&] { return env.mem.rd_outstanding(0) > 0; }, 2000, "descriptor read");
  env.wr(PCP_CTRL, 7 & ~enable);
  env.mem.hold_reads(0);
  env.tb.wait_until([&] { return env.mem.rd_outstanding(0) == 0; }, 2000, "end of the descriptor read");
  env.tb.step(20);
  status = env.rd(PCP_STATUS);
  check(!(status & halt), "%s ring: HALT set by a read that failed after the enable was cleared", name);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & cause, cause, "cause of a read that failed after the enable was cleared");
  PCP_CHECK_EQ(env.rd(ring.regs + PCP_RING_CONS), 6, "consumer index after a failed read with the enable clear");
  env.mem.remove_error(err);
  env.wr(PCP_CTRL, 7);
  env.collect(1);
  env.wait_idle();
}

}  // namespace

PCP_TEST(dec_fetch_error) { fetch_error(true, RESP_SLVERR); }
PCP_TEST(enc_fetch_error) { fetch_error(false, RESP_DECERR); }

// a record write error halts the completion ring; the same record is written again after recovery
PCP_TEST(cpl_write_error) {
  Env env;
  env.power_on();
  env.start(3, 3, 3);
  env.wr(PCP_IRQ_ENABLE, PCP_IRQ_CPL_RING_ERR);
  for (unsigned i = 0; i < 5; i++) env.put_invalid(i % 2 == 0, 0x8800 + i);
  int err = env.mem.add_error(env.entry_addr(env.cpl, 2, kCplBytes), kCplBytes, RESP_SLVERR, false, true);
  env.doorbell(true);
  env.doorbell(false);
  env.tb.step(3000);
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 2, "CPL_PROD after a record write error");
  uint32_t status = env.rd(PCP_STATUS);
  check((status & PCP_STATUS_CPL_HALT) != 0, "STATUS 0x%x without CPL_HALT", status);
  PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & PCP_IRQ_CPL_RING_ERR, PCP_IRQ_CPL_RING_ERR, "CPL_RING_ERR cause");
  check(env.top()->irq_o, "irq_o low with CPL_RING_ERR set and enabled");
  unsigned writes = count_accesses(env, true, 0);
  env.tb.step(2000);
  check(count_accesses(env, true, 0) == writes, "records written while the completion ring is halted");
  check(!(env.rd(PCP_STATUS) & PCP_STATUS_IDLE), "IDLE set with a record waiting");

  // the two records written before the error are intact
  env.drain();

  env.mem.remove_error(err);
  env.wr(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN);
  check(!(env.rd(PCP_STATUS) & PCP_STATUS_CPL_HALT), "CPL_HALT still set with CPL_EN clear");
  env.wr(PCP_CTRL, 7);
  env.collect(3);
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 5, "CPL_PROD after recovery");
  env.wait_idle();
}

// STOP or a cleared enable during a descriptor read: that read's job runs, no later one is fetched
PCP_TEST(stop_during_fetch) {
  for (int variant = 0; variant < 2; variant++) {
    Env env(AxiMemConfig::fast());
    env.power_on();
    env.start(3, 3, 4);
    env.mem.hold_reads(1u << 0);
    for (unsigned i = 0; i < 6; i++) env.put_invalid(true, 0x6600 + i);
    env.doorbell(true);
    env.tb.wait_until([&] { return env.mem.rd_outstanding(0) > 0; }, 1000, "descriptor read");
    env.wr(PCP_CTRL, variant == 0 ? 7 | PCP_CTRL_STOP : 7 & ~PCP_CTRL_DEC_EN);
    unsigned entries = entries_read(env);
    size_t reads_at_stop = count_accesses(env, false, 0);
    env.mem.hold_reads(0);
    env.tb.step(3000);
    check(count_accesses(env, false, 0) == reads_at_stop, "%s: descriptor read issued after the write took effect",
          variant ? "enable cleared" : "STOP");
    uint16_t cons = uint16_t(env.rd(PCP_DEC_RING + PCP_RING_CONS));
    check(cons == entries, "%s: DEC_CONS %u with %u entries read before it took effect", variant ? "enable cleared" : "STOP",
          cons, entries);
    env.collect(cons);
    env.wait_idle();
    env.tb.step(500);
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), cons, "records of the fetched jobs only");
    env.wr(PCP_CTRL, 7);
    env.collect(6 - cons);
    env.wait_idle();
  }
}
