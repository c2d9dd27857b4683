#include <cstdlib>
#include <fstream>

#include "data_env.h"

using namespace pcp;

namespace {

// the seen value is taken once, so a register read is not repeated for the message
bool expect_eq(uint64_t seen, uint64_t expected, const char* what) { return PCP_CHECK_EQ(seen, expected, what); }

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr uint8_t kGuard = 0xA5;
constexpr unsigned kListReadId = 7;
constexpr unsigned kCombWriteId = 1;
constexpr unsigned kResultWriteId = 2;
constexpr unsigned kEncodeOutId = 3;
constexpr unsigned kPayloadReadId = 5;
constexpr unsigned kLlrReadId = 2;

// a buffer in one piece, or in pieces of min_piece to max_piece bytes behind a scatter list;
// every piece sits between guard bytes
struct Buffer {
  uint64_t address = 0;
  uint64_t list = 0;
  bool sg = false;
  Pieces pieces;
};

Buffer place(DataEnv& env, const std::vector<uint8_t>& bytes, size_t length, bool sg, size_t min_piece = 16,
             size_t max_piece = 64) {
  Buffer buffer;
  buffer.sg = sg;
  if (!sg) {
    const uint64_t address = env.alloc(length + 48) + 16;
    env.mem.fill(address - 16, length + 32, kGuard);
    if (!bytes.empty()) env.mem.write(address, bytes.data(), length);
    buffer.address = address;
    buffer.pieces.push_back({address, length});
    return buffer;
  }
  std::vector<SgEntry> entries;
  size_t done = 0;
  while (done < length) {
    size_t size = min_piece + env.rng() % (max_piece - min_piece + 1);
    size = std::min(size, length - done);
    const uint64_t address = env.alloc(size + 48) + 16;
    env.mem.fill(address - 16, size + 32, kGuard);
    if (!bytes.empty()) env.mem.write(address, bytes.data() + done, size);
    buffer.pieces.push_back({address, size});
    done += size;
    entries.push_back({address, uint32_t(size), done == length, uint32_t(env.rng()) & ~1u});
  }
  const std::vector<uint8_t> image = sg_image(entries);
  buffer.list = buffer.address = env.alloc(image.size() + 16, 16);
  env.mem.write(buffer.address, image.data(), image.size());
  return buffer;
}

std::vector<uint8_t> contents(DataEnv& env, const Buffer& buffer) {
  std::vector<uint8_t> bytes;
  for (auto& piece : buffer.pieces) {
    const std::vector<uint8_t> part = env.mem.bytes(piece.first, piece.second);
    bytes.insert(bytes.end(), part.begin(), part.end());
  }
  return bytes;
}

bool guards_intact(DataEnv& env, const Buffer& buffer) {
  bool intact = true;
  for (auto& piece : buffer.pieces)
    for (unsigned i = 0; i < 16; ++i)
      intact = intact && env.mem.rd8(piece.first - 16 + i) == kGuard &&
               env.mem.rd8(piece.first + piece.second + i) == kGuard;
  return intact;
}

unsigned writes_into(DataEnv& env, unsigned id, const Buffer& buffer, size_t since = 0) {
  unsigned count = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    if (!a.write || a.id != id) continue;
    const uint64_t lo = a.addr & ~uint64_t(15), hi = lo + 16ull * a.beats;
    for (auto& piece : buffer.pieces)
      if (lo < piece.first + piece.second && piece.first < hi) {
        ++count;
        break;
      }
  }
  return count;
}

// read bursts of one client into a buffer's pieces, accepted after a given edge
unsigned reads_into(DataEnv& env, unsigned id, const Buffer& buffer, uint64_t after) {
  unsigned count = 0;
  for (const AxiAccess& a : env.mem.log()) {
    if (a.write || a.id != id || a.cycle <= after) continue;
    const uint64_t lo = a.addr & ~uint64_t(15), hi = lo + 16ull * a.beats;
    for (auto& piece : buffer.pieces)
      if (lo < piece.first + piece.second && piece.first < hi) {
        ++count;
        break;
      }
  }
  return count;
}

unsigned beats_of(const Pieces& pieces) {
  unsigned beats = 0;
  for (auto& piece : pieces)
    beats += unsigned(((piece.first + piece.second + 15) & ~uint64_t(15)) / 16 - piece.first / 16);
  return beats;
}

// what the combining buffer must hold after the job
enum class Holds { before, sums, either };

void check_comb(DataEnv& env, const Buffer& buffer, const std::vector<uint8_t>& before,
                const std::vector<uint8_t>& sums, Holds holds, const std::string& what) {
  const std::vector<uint8_t> seen = contents(env, buffer);
  size_t wrong = 0, first = 0;
  for (size_t i = 0; i < seen.size(); ++i) {
    const bool ok = holds == Holds::before ? seen[i] == before[i]
                    : holds == Holds::sums  ? seen[i] == sums[i]
                                            : seen[i] == before[i] || seen[i] == sums[i];
    if (!ok && wrong++ == 0) first = i;
  }
  const char* want = holds == Holds::before ? "untouched" : holds == Holds::sums ? "the new sums" : "old or new bytes";
  check(wrong == 0, "%s: %zu combining buffer bytes not %s, the first at %zu (%d, before %d, sum %d)", what.c_str(),
        wrong, want, first, wrong ? int(int8_t(seen[first])) : 0, wrong ? int(int8_t(before[first])) : 0,
        wrong ? int(int8_t(sums[first])) : 0);
  check(guards_intact(env, buffer), "%s: bytes next to the combining buffer were written", what.c_str());
}

// a combining decode job with its buffer; the model gives the record, the result and the sums
struct CombJob {
  Descriptor desc;
  Buffer comb, input, output;
  std::vector<uint8_t> before;
  DecodeJob model;
  uint16_t index = 0;
  size_t log_start = 0;
};

CombJob comb_job(DataEnv& env, int n, int k, int crc_len, bool comb_sg, bool in_sg = false, bool out_sg = false,
                 size_t min_piece = 16, size_t max_piece = 64) {
  CombJob job;
  job.log_start = env.mem.log().size();
  const int length = 1 << n;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
  const uint16_t flags = uint16_t(PCP_FLAG_COMBINE | (comb_sg ? PCP_FLAG_COMB_SG : 0) | (in_sg ? PCP_FLAG_IN_SG : 0) |
                                  (out_sg ? PCP_FLAG_OUT_SG : 0));
  Descriptor d = code_desc(n, k, length, crc_len, flags);
  d.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  const std::vector<uint8_t> payload = random_bits(k - crc_len, env.rng);
  const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, crc_len, d.crc_poly, d.crc_init), frozen);
  const std::vector<int8_t> llrs = awgn(codeword, 1.0, double(k - crc_len) / length, env.rng());
  const std::vector<uint8_t> input(llrs.begin(), llrs.end());
  job.before.resize(length);
  for (auto& byte : job.before) byte = uint8_t(int(env.rng() % 63) - 31);
  const std::vector<uint8_t> mask = pack_bits(frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  job.input = place(env, input, input.size(), in_sg, min_piece, max_piece);
  job.comb = place(env, job.before, job.before.size(), comb_sg, min_piece, max_piece);
  d.in_addr = job.input.address;
  d.comb_addr = job.comb.address;
  job.model = decode_job(d, 0, mask, input, job.before, build());
  if (job.model.record.status != ST_OK || !job.model.writes_comb) fatal("the model does not combine this job");
  job.output = place(env, {}, job.model.output.size(), out_sg, min_piece, max_piece);
  d.out_addr = job.output.address;
  job.desc = d;
  return job;
}

// queues the job with the record that the fault gives
Expect& queue(DataEnv& env, CombJob& job, const Completion& record, bool check_output, bool ring = true) {
  Expect e;
  e.record = record;
  e.output = job.model.output;
  e.out = job.output.pieces;
  e.check_output = check_output;
  job.index = env.put(true, job.desc, e);
  if (ring) env.doorbell(true);
  return env.dec_expect.back();
}

std::vector<uint8_t> sums_of(const CombJob& job) {
  return std::vector<uint8_t>(job.model.comb_after.begin(), job.model.comb_after.end());
}

template <class Body>
void run_case(const std::string& what, Body body) {
  test_state().context = what;
  try {
    body();
  } catch (TestAbort&) {
  }
}

}  // namespace

// DR-23 (a): reads and the whole write-back return OKAY, then the result write fails
PCP_TEST(review_dr23_result_write_error) {
  for (bool comb_sg : {false, true}) {
    run_case(comb_sg ? "buffer behind a list" : "buffer in one piece", [&] {
      DataEnv env(AxiMemConfig::fast(), 4000000);
      env.power_on();
      env.start(3, 3, 4);
      CombJob job = comb_job(env, 10, 512, 16, comb_sg, false, false, 100, 300);
      const Completion record = failed_record(job.model.record, ST_DMA_ERROR, WriteBack::completed, true);
      const auto& piece = job.output.pieces.back();
      const int error = env.mem.add_error(piece.first, piece.second, RESP_SLVERR, false, true);

      // the result's responses wait until every write-back burst has answered
      env.mem.hold_writes(1u << kResultWriteId);
      queue(env, job, record, false);
      const unsigned comb_beats = beats_of(job.comb.pieces);
      env.tb.wait_until([&] {
        unsigned beats = 0;
        for (size_t i = job.log_start; i < env.mem.log().size(); ++i)
          if (env.mem.log()[i].write && env.mem.log()[i].id == kCombWriteId) beats += env.mem.log()[i].beats;
        return beats >= comb_beats && env.mem.wr_outstanding(kCombWriteId) == 0;
      }, 400000, "the whole write-back answered");
      env.mem.hold_writes(0);
      env.collect(1, 400000);
      env.mem.remove_error(error);
      check_comb(env, job.comb, job.before, sums_of(job), Holds::sums, "after the failed result write");
      check(writes_into(env, kResultWriteId, job.output, job.log_start) > 0, "no result write to fail");
    });
  }
  test_state().context.clear();
}

// DR-23 (b): the LLR input read fails, so the write-back never starts
PCP_TEST(review_dr23_input_read_error) {
  for (bool comb_sg : {false, true}) {
    run_case(comb_sg ? "buffer behind a list" : "buffer in one piece", [&] {
      DataEnv env(AxiMemConfig::stress(), 4000000);
      env.power_on();
      env.start(3, 3, 4);
      CombJob job = comb_job(env, 10, 512, 16, comb_sg);
      const Completion record = failed_record(job.model.record, ST_DMA_ERROR, WriteBack::not_started, false);
      const int error = env.mem.add_error(job.input.address + 600, 16, RESP_SLVERR, true, false);
      queue(env, job, record, false);
      env.collect(1, 400000);
      env.mem.remove_error(error);
      check_comb(env, job.comb, job.before, sums_of(job), Holds::before, "after the failed LLR read");
      expect_eq(writes_into(env, kCombWriteId, job.comb, job.log_start), 0, "write-back bursts");
    });
  }
  test_state().context.clear();
}

// DR-23 (c): the second entry read of the COMB_SG write-back walk fails
PCP_TEST(review_dr23_writeback_list_error) {
  DataEnv env(AxiMemConfig::fast(), 4000000);
  env.power_on();
  env.start(3, 3, 4);
  CombJob job = comb_job(env, 10, 512, 16, true, false, false, 100, 300);
  if (job.comb.pieces.size() < 3) fatal("combining list of %zu entries", job.comb.pieces.size());
  Completion record = failed_record(job.model.record, ST_DMA_ERROR, WriteBack::failed, false);
  Expect& e = queue(env, job, record, false, false);
  e.any_attempts = true;

  // the first read of entry 1 belongs to the combining read, the second to the write-back walk;
  // the failing answer is held until the first piece's write-back is under way
  const uint64_t entry = job.comb.list + kSgBytes;
  unsigned entry_reads = 0;
  int error = -1;
  uint64_t held_at = 0;
  bool written_while_held = false;
  env.mem.on_access = [&](const AxiAccess& a) {
    const uint64_t lo = a.addr & ~uint64_t(15), hi = lo + 16ull * a.beats;
    if (a.write || a.id != kListReadId || !(lo <= entry && entry < hi)) return;
    if (++entry_reads == 2) {
      error = env.mem.add_error(entry, kSgBytes, RESP_SLVERR, true, false);
      env.mem.hold_reads(1u << kListReadId);
      held_at = env.tb.cycle();
    }
  };
  env.tb.on_before_edge([&] {
    if (!held_at) return;
    written_while_held = writes_into(env, kCombWriteId, job.comb, job.log_start) > 0;
    if (written_while_held || env.tb.cycle() > held_at + 2000) {
      env.mem.hold_reads(0);
      held_at = 0;
    }
  });
  env.doorbell(true);
  env.collect(1, 400000);
  env.mem.on_access = nullptr;
  if (error >= 0) env.mem.remove_error(error);
  expect_eq(entry_reads, 2, "reads of the second combining list entry");
  check(written_while_held, "no write-back burst of the first piece while the second entry read was outstanding");
  check_comb(env, job.comb, job.before, sums_of(job), Holds::either, "after the failed write-back walk");
}

// DR-23 (d): a write-back write answers SLVERR
PCP_TEST(review_dr23_writeback_write_error) {
  for (bool comb_sg : {false, true}) {
    run_case(comb_sg ? "buffer behind a list" : "buffer in one piece", [&] {
      DataEnv env(AxiMemConfig::stress(), 4000000);
      env.power_on();
      env.start(3, 3, 4);
      CombJob job = comb_job(env, 10, 512, 16, comb_sg, false, false, 100, 300);
      const Completion record = failed_record(job.model.record, ST_DMA_ERROR, WriteBack::failed, false);
      const auto& piece = job.comb.pieces[job.comb.pieces.size() / 2];
      const int error = env.mem.add_error(piece.first + piece.second / 2, 1, RESP_SLVERR, false, true);
      Expect& e = queue(env, job, record, false);
      e.any_attempts = true;
      env.collect(1, 400000);
      env.mem.remove_error(error);
      check_comb(env, job.comb, job.before, sums_of(job), Holds::either, "after the failed write-back");
    });
  }
  test_state().context.clear();
}

// DR-23 (e): an abort at every point of a combining job's life; ABORTED leaves both flags clear and
// the buffer untouched, and a job that completes holds the sums with COMB_WRITTEN
PCP_TEST(review_dr23_abort_sweep) {
  unsigned aborted = 0, completed = 0;
  // every cycle while the job reads, then every 9 cycles to well past its record
  for (unsigned delay = 0; delay < 1400; delay += delay < 300 ? 1 : 9) {
    char context[64];
    std::snprintf(context, sizeof context, "abort %u cycles after the doorbell", delay);
    test_state().context = context;
    try {
      DataEnv env(AxiMemConfig::fast(), 2000000);
      env.power_on();
      env.start(3, 3, 4);
      CombJob job = comb_job(env, 9, 256, 11, delay % 2 == 1, delay % 3 == 0, false, 40, 200);
      Expect& e = queue(env, job, job.model.record, true, false);
      e.status_either_ok_or_aborted = true;
      env.doorbell(true);
      env.tb.step(delay);
      env.axil.random_delays = false;
      env.wr(PCP_DEC_ABORT, job.index);
      env.axil.random_delays = true;
      env.collect(1, 400000);
      const Completion& c = env.records.back().c;
      if (c.status == ST_ABORTED) {
        ++aborted;
        const Completion model = failed_record(job.model.record, ST_ABORTED, WriteBack::not_started, false);
        expect_eq(c.flags, model.flags, "FLAGS of the ABORTED combining job");
        check_comb(env, job.comb, job.before, sums_of(job), Holds::before, "ABORTED");
        expect_eq(writes_into(env, kCombWriteId, job.comb, job.log_start), 0,
                     "write-back bursts of the ABORTED job");
      } else {
        ++completed;
        expect_eq(c.flags, job.model.record.flags, "FLAGS of the completed combining job");
        check_comb(env, job.comb, job.before, sums_of(job), Holds::sums, "completed");
      }
    } catch (TestAbort&) {
    }
  }
  test_state().context.clear();
  note("%u aborted, %u completed", aborted, completed);
  check(aborted > 0 && completed > 0, "%u runs aborted and %u completed", aborted, completed);
}

namespace {

enum class Cause { payload_error, abort, mask_count };

const char* cause_name(Cause cause) {
  return cause == Cause::payload_error ? "payload SLVERR" : cause == Cause::abort ? "ENC_ABORT mid-frame"
                                                                                  : "mask count other than K";
}

struct EncodeRun {
  Descriptor desc;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> payload;
  Buffer output;
  Buffer input;
};

// an encode job with a full-length output buffer holding the guard pattern, whatever its status
EncodeRun encode_job_at(DataEnv& env, int n, int k, int crc_len, double design_db, uint8_t status,
                        bool mask_short = false) {
  EncodeRun run;
  const int length = 1 << n;
  run.frozen = frozen_bhattacharyya(n, k, design_db);
  Descriptor d = code_desc(n, k, length, crc_len);
  d.tag = env.next_tag++;
  run.payload = random_bits(k - crc_len, env.rng);
  std::vector<uint8_t> frozen = run.frozen;
  if (mask_short)
    for (int i = length - 1; i >= 0; --i)
      if (!frozen[i]) {
        frozen[i] = 1;
        break;
      }
  const std::vector<uint8_t> mask = pack_bits(frozen);
  const std::vector<uint8_t> payload = pack_bits(run.payload);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  run.input = place(env, payload, payload.size(), false);
  d.in_addr = run.input.address;
  const EncodeJob model = encode_job(d, 0, mask, payload, build());
  run.output = place(env, {}, encode_out_bytes(d), false);
  d.out_addr = run.output.address;
  Expect e;
  e.record = model.record;
  e.output = model.output;
  e.out = run.output.pieces;
  e.check_output = model.record.status == ST_OK && status == ST_OK;
  if (status != ST_OK) {
    e.record.status = status;
    e.record.flags = 0;
  }
  check(model.record.status == (mask_short ? ST_INVALID : ST_OK), "model status %s for the encode job",
        status_name(model.record.status).c_str());
  env.put(false, d, e);
  run.desc = d;
  return run;
}

std::string bit_text(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text += char('0' + bit);
  return text.empty() ? "-" : text;
}

// A, B and C back to back; B's input ends early for the given cause
void early_end(int n, int k, Cause cause, std::ofstream& galois) {
  DataEnv env(AxiMemConfig::fast(), 8000000);
  env.power_on();
  env.start(3, 3, 4);
  const int crc_len = 24;
  const uint8_t status = cause == Cause::payload_error ? ST_DMA_ERROR : cause == Cause::abort ? ST_ABORTED : ST_INVALID;
  EncodeRun a = encode_job_at(env, n, k, crc_len, 2.0, ST_OK);
  EncodeRun b = encode_job_at(env, n, k - 7, crc_len, 4.0, status, cause == Cause::mask_count);
  EncodeRun c = encode_job_at(env, n, k, crc_len, 0.0, ST_OK);
  const uint16_t b_index = uint16_t(env.enc.prod - 2);
  const std::vector<uint8_t> b_output_before = contents(env, b.output);
  const size_t payload_bytes = b.input.pieces[0].second;
  int error = -1;
  if (cause == Cause::payload_error)
    error = env.mem.add_error(b.input.address + payload_bytes * 300 / 512, 1, RESP_SLVERR, true, false);

  // the abort lands once half of B's payload beats have arrived, with the rest held
  unsigned b_beats = 0;
  bool b_started = false, holding = false;
  const unsigned half = std::max(1u, beats_of(b.input.pieces) / 2);
  if (cause == Cause::abort) {
    env.mem.on_access = [&](const AxiAccess& access) {
      if (!access.write && access.id == kPayloadReadId && access.addr >= (b.input.address & ~uint64_t(15)) &&
          access.addr < b.input.address + payload_bytes)
        b_started = true;
    };
    env.tb.on_before_edge([&] {
      Top* top = env.top();
      if (!b_started || holding || !(top->m_axi_rvalid_i && top->m_axi_rready_o) || top->m_axi_rid_i != kPayloadReadId)
        return;
      if (++b_beats >= half) {
        env.mem.hold_reads(1u << kPayloadReadId);
        holding = true;
      }
    });
  }
  env.doorbell(false);
  if (cause == Cause::abort) {
    env.tb.wait_until([&] { return holding; }, 2000000, "half of B's payload");
    env.tb.step(50);
    env.wr(PCP_ENC_ABORT, b_index);
    env.tb.step(50);
    env.mem.hold_reads(0);
  }
  env.finish(4000000);
  env.mem.on_access = nullptr;
  if (error >= 0) env.mem.remove_error(error);
  expect_eq(writes_into(env, kEncodeOutId, b.output), 0, "output write bursts of B");
  check(contents(env, b.output) == b_output_before && guards_intact(env, b.output), "B's output buffer changed");
  if (cause == Cause::abort) expect_eq(b_beats >= half, 1, "half of B's payload arrived before the abort");

  for (const EncodeRun* run : {&a, &c}) {
    const Descriptor& d = run->desc;
    const std::vector<uint8_t> seen = unpack_bits(contents(env, run->output), d.e);
    galois << int(d.n_log2) << ' ' << d.e << " 0 " << int(d.crc_len) << ' ' << d.crc_poly << ' ' << d.crc_init << ' '
           << bit_text(run->frozen) << ' ' << bit_text(run->payload) << ' ' << bit_text(seen) << '\n';
  }
}

}  // namespace

// DR-24: encode jobs A, B and C back to back, B's input ending early for each cause, at N = 32,768
// and at N = 1,024; A and C exact against the model and the galois reference
PCP_TEST(review_dr24_early_end) {
  const char* build_dir = std::getenv("PCP_DATA_BUILD");
  const std::string path = std::string(build_dir ? build_dir : "build/data") + "/gf2_review.txt";
  std::ofstream galois(path);
  for (int n : {15, 10}) {
    const int k = n == 15 ? 29492 : 600;
    for (Cause cause : {Cause::payload_error, Cause::abort, Cause::mask_count}) {
      run_case("N = " + std::to_string(1 << n) + ", " + cause_name(cause), [&] { early_end(n, k, cause, galois); });
    }
  }
  test_state().context.clear();
  galois.close();
  const char* python = std::getenv("PCP_PYTHON");
  const std::string command = std::string(python ? python : "python3") + " dv/model/gf2_reference.py check " + path;
  check(std::system(command.c_str()) == 0, "encoder outputs of A and C differ from the galois reference (%s)",
        command.c_str());
}

// scatter-list walks of different clients progress independently: the encoder's payload list
// beside the output list of the frame before, combining and input lists beside result lists,
// small pieces, slow entry reads and write backpressure
PCP_TEST(review_independent_walkers) {
  AxiMemConfig config = AxiMemConfig::stress();
  config.rd_lat_min = 20;
  config.rd_lat_max = 80;
  config.w_ready_pct = 25;
  config.aw_ready_pct = 40;
  config.b_valid_pct = 30;
  DataEnv env(config, 8000000);
  env.power_on();
  env.start(4, 4, 5);

  std::vector<CombJob> decodes;
  for (unsigned round = 0; round < 3; ++round) {
    // two encode frames with payload and output lists
    for (unsigned frame = 0; frame < 2; ++frame) {
      const int n = 11, k = 1024;
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
      Descriptor d = code_desc(n, k, 1 << n, 16, PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG);
      d.tag = env.next_tag++;
      const std::vector<uint8_t> payload = pack_bits(random_bits(k - 16, env.rng));
      const std::vector<uint8_t> mask = pack_bits(frozen);
      d.mask_addr = env.place(mask, mask.size(), false, 1);
      d.in_addr = place(env, payload, payload.size(), true).address;
      const EncodeJob model = encode_job(d, 0, mask, payload, build());
      Buffer output = place(env, {}, model.output.size(), true);
      d.out_addr = output.address;
      Expect e;
      e.record = model.record;
      e.output = model.output;
      e.out = output.pieces;
      e.check_output = true;
      env.put(false, d, e);
    }

    // combining jobs with every buffer in small pieces
    for (unsigned job = 0; job < 2; ++job) {
      decodes.push_back(comb_job(env, 10, 512, 16, true, true, true));
      queue(env, decodes.back(), decodes.back().model.record, true, false);
    }
    env.doorbell(true);
    env.doorbell(false);
  }
  env.finish(6000000);
  for (size_t i = 0; i < decodes.size(); ++i)
    check_comb(env, decodes[i].comb, decodes[i].before, sums_of(decodes[i]), Holds::sums,
               "combining job " + std::to_string(i));
}

// the write channel is held, so the output lists of the first encode frame and the write-back
// of the first combining job wait; the payload list of the next frame and the input lists of
// the first combining job must still be walked
PCP_TEST(review_walkers_writes_held) {
  AxiMemConfig config = AxiMemConfig::fast();
  config.rd_lat_min = 20;
  config.rd_lat_max = 60;
  DataEnv env(config, 8000000);
  env.power_on();
  env.start(4, 4, 5);

  std::vector<Buffer> payloads;
  for (unsigned frame = 0; frame < 2; ++frame) {
    const int n = 11, k = 1024;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
    Descriptor d = code_desc(n, k, 1 << n, 16, PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG);
    d.tag = env.next_tag++;
    const std::vector<uint8_t> payload = pack_bits(random_bits(k - 16, env.rng));
    const std::vector<uint8_t> mask = pack_bits(frozen);
    d.mask_addr = env.place(mask, mask.size(), false, 1);
    payloads.push_back(place(env, payload, payload.size(), true));
    d.in_addr = payloads.back().address;
    const EncodeJob model = encode_job(d, 0, mask, payload, build());
    Buffer output = place(env, {}, model.output.size(), true);
    d.out_addr = output.address;
    Expect e;
    e.record = model.record;
    e.output = model.output;
    e.out = output.pieces;
    e.check_output = true;
    env.put(false, d, e);
  }
  CombJob first = comb_job(env, 10, 512, 16, true, true, true);
  queue(env, first, first.model.record, true, false);

  // the first output write burst is accepted and its beats are refused
  env.mem.config().w_ready_pct = 0;
  const uint64_t start = env.tb.cycle();
  env.doorbell(true);
  env.doorbell(false);
  env.tb.wait_until([&] { return env.mem.wr_outstanding(kEncodeOutId) > 0 || env.tb.cycle() > start + 20000; },
                    30000, "the first encode output burst");
  env.tb.step(6000);
  expect_eq(env.records.size(), 0, "records while the write channel is held");
  const unsigned next_payload = reads_into(env, kPayloadReadId, payloads[1], start);
  const unsigned first_input = reads_into(env, kLlrReadId, first.input, start);
  note("%u payload reads of the second frame and %u LLR reads of the combining job with writes held", next_payload,
       first_input);
  check(next_payload > 0, "no payload read of the second encode frame while the first frame's output waits");
  check(first_input >= first.input.pieces.size(), "%u LLR reads of the combining job over %zu pieces while writes are"
        " held", first_input, first.input.pieces.size());

  env.mem.config().w_ready_pct = 100;
  env.finish(2000000);
  check_comb(env, first.comb, first.before, sums_of(first), Holds::sums, "combining job");
}
