#include "data_env.h"

using namespace pcp;

namespace {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr uint8_t kGuard = 0xA5;
constexpr unsigned kCombWriteId = 1;
constexpr unsigned kLlrReadId = 2;
constexpr unsigned kCombReadId = 3;

// a combining buffer in one piece at an odd address, with guard bytes on both sides
struct Buffer {
  uint64_t address = 0;
  std::vector<uint8_t> expected;
};

Buffer place_buffer(DataEnv& env, size_t length) {
  Buffer buffer;
  buffer.expected.resize(length);
  for (auto& byte : buffer.expected) byte = uint8_t(int(env.rng() % 63) - 31);
  buffer.address = (env.alloc(length + 48) + 16) | 1;
  env.mem.fill(buffer.address - 16, length + 32, kGuard);
  env.mem.write(buffer.address, buffer.expected.data(), length);
  return buffer;
}

bool check_buffer(DataEnv& env, const Buffer& buffer, const std::string& what) {
  const size_t length = buffer.expected.size();
  const std::vector<uint8_t> seen = env.mem.bytes(buffer.address, length);
  for (size_t i = 0; i < length; ++i)
    if (seen[i] != buffer.expected[i])
      return check(false, "%s: combining buffer byte %zu is %d, expected %d", what.c_str(), i, int(int8_t(seen[i])),
                   int(int8_t(buffer.expected[i])));
  bool guards = true;
  for (unsigned i = 0; i < 16; ++i)
    guards = guards && env.mem.rd8(buffer.address - 16 + i) == kGuard &&
             env.mem.rd8(buffer.address + length + i) == kGuard;
  return check(guards, "%s: bytes next to the combining buffer were written", what.c_str());
}

struct SentFrame {
  std::vector<uint8_t> frozen;
  Descriptor desc;
  std::vector<uint8_t> codeword;
};

SentFrame make_frame(DataEnv& env, int n, int k, int crc_len, uint16_t flags = 0) {
  SentFrame f;
  f.frozen = rate_matched_mask(n, k, 1 << n, false, 2.0);
  f.desc = code_desc(n, k, 1 << n, crc_len, flags);
  const std::vector<uint8_t> payload = random_bits(k - crc_len, env.rng);
  f.codeword = encode_codeword(attach_crc(payload, crc_len, f.desc.crc_poly, f.desc.crc_init), f.frozen);
  return f;
}

std::vector<uint8_t> transmission(DataEnv& env, const SentFrame& f, double ebn0_db) {
  const double rate = double(f.desc.k - f.desc.crc_len) / f.desc.e;
  return transmitted(awgn(f.codeword, ebn0_db, rate, env.rng()), f.desc.e, false);
}

struct Job {
  uint16_t index = 0;
  uint32_t tag = 0;
  Pieces input;
  DecodeJob model;
};

// a decode job, combining into buffer when one is given; the model gives its record, its result
// and the sums, which become what the buffer must hold
Job submit(DataEnv& env, const SentFrame& f, const std::vector<uint8_t>& input, Buffer* buffer, bool ring = true) {
  env.make_room(true);
  Job job;
  Descriptor d = f.desc;
  d.tag = job.tag = env.next_tag++;
  d.profile_id = env.profile_for(f.frozen);
  if (buffer) {
    d.flags |= PCP_FLAG_COMBINE;
    d.comb_addr = buffer->address;
  } else {
    d.comb_addr = env.rng();
  }
  const std::vector<uint8_t> mask = pack_bits(f.frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = env.place(input, input.size(), false, 1, &job.input);
  job.model = decode_job(d, 0, mask, input, buffer ? buffer->expected : std::vector<uint8_t>(), build());
  if (!job.model.modelled) fatal("the model does not cover tag %08x", d.tag);
  Expect e;
  e.record = job.model.record;
  e.output = job.model.output;
  e.bound = job.model.bound;
  e.check_output = job.model.record.status == ST_OK;
  d.out_addr = env.place({}, e.check_output ? e.output.size() : 16, false, 1, &e.out);

  // the model's record carries no combining flag; an OK combining job has written its sums back
  if (buffer && job.model.record.status == ST_OK) {
    buffer->expected.assign(job.model.comb_after.begin(), job.model.comb_after.end());
    e.record.flags |= PCP_CPL_FLAG_COMB_WRITTEN;
  }
  job.index = env.put(true, d, e);
  if (ring) env.doorbell(true);
  return job;
}

Expect& expect_of(DataEnv& env, const Job& job) {
  for (Expect& e : env.dec_expect)
    if (e.index == job.index) return e;
  fatal("no outstanding job at ring index %u", job.index);
}

void expect_aborted(DataEnv& env, const Job& job) {
  Expect& e = expect_of(env, job);
  e.record.status = ST_ABORTED;
  e.record.flags = 0;
  e.record.list_used = e.record.attempts = 0;
  e.check_output = false;
}

const Completion& record_of(DataEnv& env, const Job& job) {
  for (auto it = env.records.rbegin(); it != env.records.rend(); ++it)
    if (it->c.tag == job.tag) return it->c;
  fatal("no record of tag %08x", job.tag);
}

bool check_comb_flags(const Completion& record, bool written, const std::string& what) {
  const bool seen_written = record.flags & PCP_CPL_FLAG_COMB_WRITTEN;
  const bool seen_undefined = record.flags & PCP_CPL_FLAG_COMB_UNDEFINED;
  return check(seen_written == written && !seen_undefined,
               "%s: record %s with COMB_WRITTEN %d and COMB_UNDEFINED %d, expected %d and 0", what.c_str(),
               status_name(record.status).c_str(), int(seen_written), int(seen_undefined), int(written));
}

unsigned reads_into(DataEnv& env, unsigned id, const Pieces& pieces, size_t since) {
  unsigned count = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    const uint64_t lo = a.addr & ~uint64_t(15), hi = lo + 16ull * a.beats;
    if (a.write || a.id != id) continue;
    for (auto& piece : pieces)
      if (lo < piece.first + piece.second && piece.first < hi) {
        ++count;
        break;
      }
  }
  return count;
}

unsigned comb_reads_after(DataEnv& env, size_t since, uint64_t after) {
  unsigned count = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    count += !a.write && a.id == kCombReadId && a.cycle > after;
  }
  return count;
}

uint64_t first_comb_write(DataEnv& env, size_t since) {
  for (size_t i = since; i < env.mem.log().size(); ++i)
    if (env.mem.log()[i].write && env.mem.log()[i].id == kCombWriteId) return env.mem.log()[i].cycle;
  return UINT64_MAX;
}

void wait_fetched(DataEnv& env) {
  env.tb.wait_until([&] { return uint16_t(env.rd_ring(env.dec, PCP_RING_CONS)) == env.dec.prod; }, 100000,
                    "every descriptor fetched");
}

// stalls of the write channels, with each W beat owed to its write burst in AW order
struct WriteStalls {
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned beats;
  };
  std::vector<Burst> bursts;
  uint64_t beats_done = 0;
  size_t owner = 0;
  uint64_t owner_start = 0;
  unsigned aw_stalls[16] = {};
  unsigned w_stalls[16] = {};
  uint64_t ring_lo = 0, ring_hi = 0;
  unsigned ring_w_stalls = 0;
  unsigned ring_bursts = 0;

  explicit WriteStalls(DataEnv& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      if (top->m_axi_awvalid_o && !top->m_axi_awready_i) ++aw_stalls[top->m_axi_awid_o & 15];
      if (top->m_axi_awvalid_o && top->m_axi_awready_i) {
        bursts.push_back({unsigned(top->m_axi_awid_o), top->m_axi_awaddr_o, unsigned(top->m_axi_awlen_o) + 1});
        ring_bursts += top->m_axi_awaddr_o >= ring_lo && top->m_axi_awaddr_o < ring_hi;
      }
      while (owner < bursts.size() && beats_done >= owner_start + bursts[owner].beats)
        owner_start += bursts[owner++].beats;
      if (!top->m_axi_wvalid_o) return;
      if (!top->m_axi_wready_i && owner < bursts.size()) {
        ++w_stalls[bursts[owner].id & 15];
        ring_w_stalls += bursts[owner].addr >= ring_lo && bursts[owner].addr < ring_hi;
      }
      beats_done += top->m_axi_wready_i;
    });
  }
};

// write-channel readiness that changes in stretches: both channels free, W or AW held low, or both;
// with held_on set, a write address of that ID that meets a free AW channel starts a stretch with both held
struct WriteThrottle {
  uint64_t until = 0;
  unsigned shortest = 1;
  unsigned longest = 1;
  int held_on = -1;
  bool aw_held = false;

  WriteThrottle(DataEnv& env, unsigned shortest_stretch, unsigned longest_stretch, unsigned hold_pct)
      : shortest(shortest_stretch), longest(longest_stretch) {
    env.tb.on_before_edge([this, &env, hold_pct] {
      Top* top = env.top();
      const bool caught = held_on >= 0 && !aw_held && top->m_axi_awvalid_o && int(top->m_axi_awid_o) == held_on;
      if (env.tb.cycle() < until && !caught) return;
      until = env.tb.cycle() + shortest + env.rng() % (longest - shortest + 1);
      const bool held = caught || unsigned(env.rng() % 100) < hold_pct;
      const unsigned which = caught ? 2 : unsigned(env.rng() % 3);
      aw_held = held && which != 0;
      env.mem.config().w_ready_pct = held && which != 1 ? 0 : 60;
      env.mem.config().aw_ready_pct = aw_held ? 0 : 60;
    });
  }
};

void require_combining() {
  if (!build().combine_en) fatal("the build has no combining, so the combining holes cannot be reached");
}

// R beats that end a read of the LLR input or the combining buffer, by edge
struct ReadEnds {
  std::vector<uint64_t> edges;

  explicit ReadEnds(DataEnv& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      const unsigned id = top->m_axi_rid_i;
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rlast_i && (id == kLlrReadId || id == kCombReadId))
        edges.push_back(env.tb.cycle() + 1);
    });
  }

  uint64_t last_after(uint64_t since) const {
    uint64_t last = 0;
    for (uint64_t edge : edges)
      if (edge > since) last = std::max(last, edge);
    return last;
  }
};

}  // namespace

// a combining job aborted while it waits for an earlier write-back on its buffer, and a third one
// aborted while it waits for a channel buffer
PCP_TEST(cover_hole_comb_wait_abort) {
  require_combining();
  const unsigned waits[] = {0, 1, 2, 3, 5, 8, 13, 40, 150, 600};
  for (unsigned run = 0; run < 10; ++run) {
    const unsigned wait = waits[run];
    const bool third = run % 2 == 1;
    char context[80];
    std::snprintf(context, sizeof context, "abort %u cycles into the wait%s", wait, third ? ", third job queued" : "");
    test_state().context = context;
    DataEnv env(AxiMemConfig::stress(), 200000);
    env.power_on();
    env.start(3, 3, 4);
    const SentFrame f = make_frame(env, 8, 120, 8);
    Buffer buffer = place_buffer(env, 256);
    const size_t log_start = env.mem.log().size();

    // A's write responses held, B2 and C behind it on the same buffer
    env.mem.hold_writes(1u << kCombWriteId);
    const Job a = submit(env, f, transmission(env, f, 1.0), &buffer, false);
    const std::vector<uint8_t> a_sums = buffer.expected;
    const std::vector<uint8_t> input_b2 = transmission(env, f, 1.0);
    const std::vector<uint8_t> input_c = transmission(env, f, 1.0);
    const Job b2 = submit(env, f, input_b2, &buffer, false);
    Job c;
    if (third) c = submit(env, f, input_c, &buffer, false);
    buffer.expected = a_sums;
    expect_aborted(env, b2);
    if (third) expect_aborted(env, c);
    PCP_CHECK_EQ(a.model.record.status, ST_OK, "model status of job A");
    env.doorbell(true);

    env.tb.wait_until([&] { return env.mem.wr_outstanding(kCombWriteId) > 0; }, 100000, "job A's write-back");
    wait_fetched(env);
    const uint64_t held_from = env.tb.cycle();
    env.tb.step(wait);
    env.wr(PCP_DEC_ABORT, b2.index);
    if (third) env.wr(PCP_DEC_ABORT, c.index);
    env.tb.step(400);
    PCP_CHECK_EQ(env.rd_ring(env.cpl, PCP_RING_PROD), 0, "CPL_PROD while job A's write responses are held");
    PCP_CHECK_EQ(reads_into(env, kLlrReadId, b2.input, log_start), 0, "LLR reads of the waiting job B2");
    if (third) PCP_CHECK_EQ(reads_into(env, kLlrReadId, c.input, log_start), 0, "LLR reads of the waiting job C");
    PCP_CHECK_EQ(comb_reads_after(env, log_start, first_comb_write(env, log_start)), 0,
                 "combining reads behind job A's held write-back");
    check(env.mem.wr_outstanding(kCombWriteId) > 0, "job A's write-back is no longer held after %llu cycles",
          (unsigned long long)(env.tb.cycle() - held_from));
    env.mem.hold_writes(0);

    env.collect(third ? 3 : 2, 100000);
    check_comb_flags(record_of(env, a), true, "job A");
    check_comb_flags(record_of(env, b2), false, "aborted job B2");
    if (third) check_comb_flags(record_of(env, c), false, "aborted job C");
    check_buffer(env, buffer, "buffer after job A and the aborted jobs");

    // each resubmission adds its transmission once
    const Job again = submit(env, f, input_b2, &buffer);
    if (third) submit(env, f, input_c, &buffer);
    env.collect(third ? 2 : 1, 100000);
    check(buffer.expected != a_sums, "the resubmission changes no sum, so the check shows nothing");
    check_comb_flags(record_of(env, again), true, "resubmitted job B2");
    check_buffer(env, buffer, "buffer after the resubmission");
  }
  test_state().context.clear();
}

// the abort of a combining job swept one cycle at a time over the end of its reads, after it
// waited for the write-back of the job ahead; the memory answers at once, so every run repeats the
// calibration run's timing up to the abort
PCP_TEST(cover_hole_comb_read_end_abort) {
  require_combining();
  struct Outcome {
    uint64_t read_end = 0;
    uint8_t status = ST_OK;
  };
  auto run = [](int offset, bool abort) {
    Outcome outcome;
    DataEnv env(AxiMemConfig::fast(), 100000);
    ReadEnds reads(env);
    env.power_on();
    env.start(3, 3, 4);
    const SentFrame f = make_frame(env, 8, 120, 8);
    Buffer buffer = place_buffer(env, 256);
    env.mem.hold_writes(1u << kCombWriteId);
    const Job a = submit(env, f, transmission(env, f, 1.0), &buffer, false);
    const std::vector<uint8_t> a_sums = buffer.expected;
    const std::vector<uint8_t> input = transmission(env, f, 1.0);
    const Job b2 = submit(env, f, input, &buffer, false);
    const std::vector<uint8_t> b2_sums = buffer.expected;
    if (abort) expect_of(env, b2).status_either_ok_or_aborted = true;
    env.doorbell(true);
    env.tb.wait_until([&] { return env.mem.wr_outstanding(kCombWriteId) > 0; }, 50000, "job A's write-back");
    wait_fetched(env);
    env.tb.step(200);
    const uint64_t released = env.tb.cycle();
    env.mem.hold_writes(0);
    if (abort) {
      const uint64_t at = uint64_t(int64_t(released) + offset);
      if (env.tb.cycle() < at) env.tb.step(unsigned(at - env.tb.cycle()));
      env.axil.random_delays = false;
      env.wr(PCP_DEC_ABORT, b2.index);
      env.axil.random_delays = true;
    }
    env.collect(2, 50000);
    outcome.read_end = reads.last_after(released) - released;
    const Completion& record = record_of(env, b2);
    outcome.status = record.status;
    check_comb_flags(record_of(env, a), true, "job A");
    check_comb_flags(record, record.status == ST_OK, std::string(status_name(record.status)) + " job B2");
    if (record.status == ST_ABORTED) {
      buffer.expected = a_sums;
      check_buffer(env, buffer, "buffer after an ABORTED job B2");
      submit(env, f, input, &buffer);
      env.collect(1, 50000);
      check(buffer.expected == b2_sums, "the resubmission's sums differ from the first submission's");
      check_buffer(env, buffer, "buffer after the resubmission");
    } else {
      check_buffer(env, buffer, std::string(status_name(record.status)) + " job B2");
    }
    return outcome;
  };

  test_state().context = "calibration";
  const Outcome calibration = run(0, false);
  PCP_CHECK_EQ(calibration.status, ST_OK, "job B2 without an abort");
  note("job B2's reads end %llu cycles after the release", (unsigned long long)calibration.read_end);
  unsigned aborted = 0, completed = 0;
  const int end = int(calibration.read_end);
  for (int offset = std::max(0, end - 30); offset <= end + 10; ++offset) {
    char context[64];
    std::snprintf(context, sizeof context, "abort written %d cycles after the release", offset);
    test_state().context = context;
    const Outcome outcome = run(offset, true);
    aborted += outcome.status == ST_ABORTED;
    completed += outcome.status == ST_OK;
  }
  test_state().context.clear();
  note("%u aborted, %u completed", aborted, completed);
  check(aborted > 0 && completed > 0, "%u runs aborted and %u completed, so the sweep misses the end of the reads",
        aborted, completed);
}

// combining write-backs whose write requests meet long stretches of AW and W backpressure, among
// long decode results and encoder outputs on the same write channel
PCP_TEST(cover_hole_comb_wb_backpressure) {
  require_combining();
  DataEnv env(AxiMemConfig::stress(), 200000);
  WriteStalls stalls(env);
  WriteThrottle throttle(env, 40, 600, 60);
  throttle.held_on = kCombWriteId;
  env.power_on();
  env.start(4, 4, 5);
  const SentFrame comb = make_frame(env, 10, 500, 16);
  const SentFrame wide = make_frame(env, 12, 2048, 24, PCP_FLAG_OUT_CODEWORD);
  const std::vector<uint8_t> enc_frozen = rate_matched_mask(12, 3000, 4096, false, 2.0);
  const Descriptor enc_desc = code_desc(12, 3000, 4096, 16);
  Buffer first = place_buffer(env, 1024);
  Buffer second = place_buffer(env, 1024);
  unsigned combining = 0;
  for (unsigned round = 0; round < 4; ++round) {
    submit(env, wide, transmission(env, wide, 1.0), nullptr, false);
    submit(env, comb, transmission(env, comb, 1.0), &first, false);
    env.encode(enc_frozen, enc_desc, random_bits(enc_desc.k - enc_desc.crc_len, env.rng), false, "encode");
    submit(env, comb, transmission(env, comb, 1.0), round % 2 ? &second : &first, false);
    env.encode(enc_frozen, enc_desc, random_bits(enc_desc.k - enc_desc.crc_len, env.rng), false, "encode");
    combining += 2;
    env.doorbell(true);
    env.doorbell(false);
    env.finish(150000);
    check_buffer(env, first, "first buffer after round " + std::to_string(round));
    check_buffer(env, second, "second buffer after round " + std::to_string(round));
  }
  unsigned written = 0;
  for (const CplRecord& r : env.records) written += r.c.type == 0 && (r.c.flags & PCP_CPL_FLAG_COMB_WRITTEN);
  PCP_CHECK_EQ(written, combining, "records with COMB_WRITTEN");
  note("combining write stalls: %u AW cycles, %u W cycles", stalls.aw_stalls[kCombWriteId],
       stalls.w_stalls[kCombWriteId]);
  check(stalls.aw_stalls[kCombWriteId] >= 100 && stalls.w_stalls[kCombWriteId] >= 100,
        "the combining write-back met %u cycles of AW and %u of W backpressure, fewer than 100 each",
        stalls.aw_stalls[kCombWriteId], stalls.w_stalls[kCombWriteId]);
}

// many short jobs whose completion records meet W backpressure at random, several records in
// flight at once
PCP_TEST(cover_hole_cpl_backpressure) {
  DataEnv env(AxiMemConfig::stress(), 200000);
  WriteStalls stalls(env);
  WriteThrottle throttle(env, 1, 64, 50);
  env.power_on();
  env.start(4, 4, 5);
  stalls.ring_lo = env.cpl.base;
  stalls.ring_hi = env.cpl.base + uint64_t(env.cpl.size()) * kCplBytes;
  const std::vector<uint8_t> frozen = rate_matched_mask(5, 16, 32, false, 2.0);
  const Descriptor dec_desc = code_desc(5, 16, 32, 6);
  const Descriptor enc_desc = code_desc(5, 20, 32, 8);
  unsigned jobs = 0;
  const std::vector<uint8_t> long_frozen = rate_matched_mask(12, 3000, 4096, false, 2.0);
  const Descriptor long_desc = code_desc(12, 3000, 4096, 16);
  for (unsigned batch = 0; batch < 12; ++batch) {
    throttle.shortest = batch % 2 ? 100 : 1;
    throttle.longest = batch % 2 ? 1500 : 64;
    for (unsigned i = 0; i < 12; ++i, ++jobs) {
      if (i == 1)
        env.encode(long_frozen, long_desc, random_bits(long_desc.k - long_desc.crc_len, env.rng), false, "long encode");
      else if (i % 3 == 2)
        env.encode(frozen, enc_desc, random_bits(enc_desc.k - enc_desc.crc_len, env.rng), false, "short encode");
      else
        decode_frame(env, frozen, dec_desc, 3.0, "short decode", false);
    }
    env.doorbell(true);
    env.doorbell(false);
    env.finish(100000);
  }
  PCP_CHECK_EQ(env.records.size(), jobs, "completion records");
  PCP_CHECK_EQ(env.rd_ring(env.cpl, PCP_RING_PROD), jobs & 0xFFFF, "CPL_PROD after every job");
  PCP_CHECK_EQ(env.cpl.cons, uint16_t(jobs), "records read from the ring");
  note("%u record bursts, %u W cycles held on a record beat", stalls.ring_bursts, stalls.ring_w_stalls);
  check(stalls.ring_w_stalls >= 200, "record beats were held back for %u cycles, fewer than 200", stalls.ring_w_stalls);
}
