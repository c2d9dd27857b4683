#include "data_env.h"

using namespace pcp;

namespace {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr uint8_t kGuard = 0xA5;
constexpr unsigned kCombReadId = 3;
constexpr unsigned kCombWriteId = 1;
constexpr unsigned kLlrReadId = 2;

// a combining buffer as software sees it: its pieces, its list and the sums it must hold
struct CombBuffer {
  uint64_t address = 0;
  bool sg = false;
  Pieces pieces;
  Pieces beyond;
  std::vector<SgEntry> entries;
  std::vector<uint8_t> expected;
};

void guard(DataEnv& env, uint64_t address, size_t length) {
  env.mem.fill(address - 16, length + 32, kGuard);
}

uint64_t odd_address(DataEnv& env, size_t length) {
  return (env.alloc(length + 48) + 16) | 1;
}

// one piece, or pieces of odd lengths at odd addresses behind a scatter list; the last entry
// runs past the buffer, and those bytes must never be touched
CombBuffer place_buffer(DataEnv& env, const std::vector<uint8_t>& initial, bool sg, unsigned count = 5,
                        bool straddle = false) {
  CombBuffer buffer;
  buffer.sg = sg;
  buffer.expected = initial;
  const size_t length = initial.size();
  if (!sg) {
    const uint64_t address = odd_address(env, length);
    guard(env, address, length);
    env.mem.write(address, initial.data(), length);
    buffer.address = address;
    buffer.pieces.push_back({address, length});
    return buffer;
  }
  size_t done = 0;
  for (unsigned i = 0; i < count && done < length; ++i) {
    size_t size = length - done;
    if (i + 1 < count) {
      size = i == 1 ? 1 : (1 + env.rng() % std::max<size_t>(1, (length - done) / 2)) | 1;
      size = std::min(size, length - done);
    }
    env.straddle = straddle && i == 2;
    const uint64_t address = odd_address(env, size + 48);
    env.straddle = false;
    guard(env, address, size + 48);
    env.mem.write(address, initial.data() + done, size);
    buffer.pieces.push_back({address, size});
    done += size;
    const bool last = done == length;
    uint32_t entry_length = uint32_t(size);
    if (last) {
      const uint32_t extra = 1 + uint32_t(env.rng() % 40);
      buffer.beyond.push_back({address + size, extra});
      entry_length += extra;
    }
    buffer.entries.push_back({address, entry_length, last, uint32_t(env.rng()) & ~1u});
  }
  const std::vector<uint8_t> image = sg_image(buffer.entries);
  buffer.address = env.alloc(image.size() + 16, 16);
  env.mem.write(buffer.address, image.data(), image.size());
  return buffer;
}

// a list over the first pieces only, whose last entry ends before the buffer does
uint64_t short_list(DataEnv& env, const CombBuffer& buffer) {
  std::vector<SgEntry> entries(buffer.entries.begin(), buffer.entries.begin() + (buffer.entries.size() + 1) / 2);
  entries.back().len = uint32_t(buffer.pieces[entries.size() - 1].second);
  entries.back().last = true;
  const std::vector<uint8_t> image = sg_image(entries);
  const uint64_t address = env.alloc(image.size() + 16, 16);
  env.mem.write(address, image.data(), image.size());
  return address;
}

std::vector<uint8_t> contents(DataEnv& env, const CombBuffer& buffer) {
  std::vector<uint8_t> bytes;
  for (auto& piece : buffer.pieces) {
    const std::vector<uint8_t> part = env.mem.bytes(piece.first, piece.second);
    bytes.insert(bytes.end(), part.begin(), part.end());
  }
  return bytes;
}

// software rewrites the whole buffer
void rewrite(DataEnv& env, CombBuffer& buffer, const std::vector<uint8_t>& bytes) {
  size_t at = 0;
  for (auto& piece : buffer.pieces) {
    env.mem.write(piece.first, bytes.data() + at, piece.second);
    at += piece.second;
  }
  buffer.expected = bytes;
}

bool check_buffer(DataEnv& env, const CombBuffer& buffer, const std::string& what) {
  const std::vector<uint8_t> seen = contents(env, buffer);
  for (size_t i = 0; i < seen.size(); ++i)
    if (seen[i] != buffer.expected[i])
      return check(false, "%s: combining buffer byte %zu is %d, expected %d", what.c_str(), i, int(int8_t(seen[i])),
                   int(int8_t(buffer.expected[i])));
  bool guards = true;
  for (auto& piece : buffer.pieces)
    for (unsigned i = 0; i < 16; ++i)
      guards = guards && env.mem.rd8(piece.first - 16 + i) == kGuard &&
               env.mem.rd8(piece.first + piece.second + i) == kGuard;
  for (auto& piece : buffer.beyond)
    for (size_t i = 0; i < piece.second; ++i) guards = guards && env.mem.rd8(piece.first + i) == kGuard;
  return check(guards, "%s: bytes next to the combining buffer were written", what.c_str());
}

std::vector<uint8_t> bytes_of(const std::vector<int8_t>& values) {
  return std::vector<uint8_t>(values.begin(), values.end());
}

// handshakes the checks of the combining order need, in the edges of the memory's log
struct Monitor {
  std::vector<std::pair<uint64_t, unsigned>> read_ends;
  std::vector<uint64_t> comb_write_responses;
  unsigned early_reads = 0;

  explicit Monitor(DataEnv& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      const uint64_t edge = env.tb.cycle() + 1;
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rlast_i)
        read_ends.push_back({edge, unsigned(top->m_axi_rid_i)});
      if (top->m_axi_bvalid_i && top->m_axi_bready_o && top->m_axi_bid_i == kCombWriteId)
        comb_write_responses.push_back(edge);

      // every outstanding write-back belongs to an earlier combining job, whose last response a read waits for
      if (top->m_axi_arvalid_o && top->m_axi_arready_i && top->m_axi_arid_o == kCombReadId &&
          env.mem.wr_outstanding(kCombWriteId) > 0 && ++early_reads <= 4)
        fail("edge %llu: combining read at %llx issued with %u combining write bursts outstanding",
             (unsigned long long)edge, (unsigned long long)top->m_axi_araddr_o, env.mem.wr_outstanding(kCombWriteId));
    });
  }

  uint64_t last_read_end(uint64_t since, std::initializer_list<unsigned> ids) const {
    uint64_t last = 0;
    for (auto& end : read_ends)
      for (unsigned id : ids)
        if (end.first > since && end.second == id) last = std::max(last, end.first);
    return last;
  }
};

struct JobOptions {
  bool doorbell = true;
  bool in_sg = false;
  bool out_sg = false;
  uint16_t flags = 0;
  uint64_t comb_address = 0;
  // the test makes the job fail, so the sums stay unwritten
  bool fails = false;
};

struct Submitted {
  uint16_t index = 0;
  uint32_t tag = 0;
  size_t log_start = 0;
  uint64_t cycle = 0;
  uint64_t in_address = 0;
  Pieces input;
  DecodeJob model;
};

Expect& expect_of(DataEnv& env, const Submitted& job) {
  for (Expect& e : env.dec_expect)
    if (e.index == job.index) return e;
  fatal("no outstanding job at ring index %u", job.index);
}

// a decode job that combines into buffer (none without one); the model gives its record, its
// result and the sums, which become what the buffer must hold
Submitted submit(DataEnv& env, const std::vector<uint8_t>& frozen, Descriptor d, const std::vector<uint8_t>& input,
                 CombBuffer* buffer, const JobOptions& options = JobOptions()) {
  env.make_room(true);
  Submitted job;
  job.log_start = env.mem.log().size();
  job.cycle = env.tb.cycle();
  d.tag = job.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  d.flags |= options.flags | (options.in_sg ? PCP_FLAG_IN_SG : 0) | (options.out_sg ? PCP_FLAG_OUT_SG : 0);
  if (buffer) {
    d.flags |= PCP_FLAG_COMBINE | (buffer->sg ? PCP_FLAG_COMB_SG : 0);
    d.comb_addr = options.comb_address ? options.comb_address : buffer->address;
  } else {
    d.comb_addr = env.rng();
  }
  const std::vector<uint8_t> mask = pack_bits(frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = job.in_address = env.place(input, input.size(), options.in_sg, 4, &job.input);
  job.model = decode_job(d, 0, mask, input, buffer ? buffer->expected : std::vector<uint8_t>(), build());
  if (!job.model.modelled) fatal("the model does not cover tag %08x", d.tag);
  Expect e;
  e.record = job.model.record;
  e.output = job.model.output;
  e.bound = job.model.bound;
  e.check_output = job.model.record.status == ST_OK;
  const size_t out_length = e.check_output ? e.output.size() : 16;
  d.out_addr = env.place({}, out_length, options.out_sg, 3, &e.out);
  // COMB_WRITTEN from the record rules, which the model's record does not carry: a combining job
  // that completes OK has written its sums back
  if (buffer && job.model.record.status == ST_OK && !options.fails) {
    buffer->expected = bytes_of(job.model.comb_after);
    e.record.flags |= PCP_CPL_FLAG_COMB_WRITTEN;
  }
  job.index = env.put(true, d, e);
  if (options.doorbell) env.doorbell(true);
  return job;
}

struct SentFrame {
  std::vector<uint8_t> frozen;
  Descriptor desc;
  std::vector<uint8_t> codeword;
};

SentFrame make_frame(DataEnv& env, int n, int k, int e, int crc_len, bool puncture, uint16_t flags = 0) {
  SentFrame f;
  f.frozen = rate_matched_mask(n, k, e, puncture, 2.0);
  f.desc = code_desc(n, k, e, crc_len, uint16_t(flags | (puncture ? PCP_FLAG_PUNCTURE : 0)));
  const std::vector<uint8_t> payload = random_bits(k - crc_len, env.rng);
  f.codeword = encode_codeword(attach_crc(payload, crc_len, f.desc.crc_poly, f.desc.crc_init), f.frozen);
  return f;
}

// one transmission of the frame, with its own noise
std::vector<uint8_t> transmission(DataEnv& env, const SentFrame& f, double ebn0_db) {
  const double rate = double(f.desc.k - f.desc.crc_len) / f.desc.e;
  const std::vector<int8_t> llrs = awgn(f.codeword, ebn0_db, rate, env.rng());
  return transmitted(llrs, f.desc.e, f.desc.flags & PCP_FLAG_PUNCTURE);
}

unsigned comb_writes_since(DataEnv& env, size_t since) {
  unsigned count = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i)
    if (env.mem.log()[i].write && env.mem.log()[i].id == kCombWriteId) ++count;
  return count;
}

uint64_t first_comb_write(DataEnv& env, size_t since) {
  for (size_t i = since; i < env.mem.log().size(); ++i)
    if (env.mem.log()[i].write && env.mem.log()[i].id == kCombWriteId) return env.mem.log()[i].cycle;
  return UINT64_MAX;
}

// beats of combining reads since a point in the log
unsigned comb_read_beats(DataEnv& env, size_t since, uint64_t after = 0) {
  unsigned beats = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    if (!a.write && a.id == kCombReadId && a.cycle > after) beats += a.beats;
  }
  return beats;
}

// read bursts of one client into a job's pieces, accepted after a given cycle
unsigned reads_into(DataEnv& env, unsigned id, const Pieces& pieces, size_t since, uint64_t after = 0) {
  unsigned count = 0;
  for (size_t i = since; i < env.mem.log().size(); ++i) {
    const AxiAccess& a = env.mem.log()[i];
    const uint64_t lo = a.addr & ~uint64_t(15), hi = lo + 16ull * a.beats;
    if (a.write || a.id != id || a.cycle <= after) continue;
    for (auto& piece : pieces)
      if (lo < piece.first + piece.second && piece.first < hi) {
        ++count;
        break;
      }
  }
  return count;
}

unsigned beats_of(const Pieces& pieces) {
  unsigned beats = 0;
  for (auto& piece : pieces) beats += unsigned(((piece.first + piece.second + 15) & ~uint64_t(15)) / 16 - piece.first / 16);
  return beats;
}

// the two combining flags of a record against what the test knows the buffer holds
bool check_comb_flags(const Completion& record, bool written, bool undefined, const std::string& what) {
  const bool seen_written = record.flags & PCP_CPL_FLAG_COMB_WRITTEN;
  const bool seen_undefined = record.flags & PCP_CPL_FLAG_COMB_UNDEFINED;
  return check(seen_written == written && seen_undefined == undefined,
               "%s: record %s with COMB_WRITTEN %d and COMB_UNDEFINED %d, expected %d and %d", what.c_str(),
               status_name(record.status).c_str(), int(seen_written), int(seen_undefined), int(written),
               int(undefined));
}

// a lone job's record: the buffer holds its sums, written back only after its last read, and
// no other job touched it
void finish_one(DataEnv& env, const Monitor& monitor, const Submitted& job, const CombBuffer& buffer,
                const std::string& what) {
  env.collect(1, 2000000);
  check_buffer(env, buffer, what);
  const bool wrote = job.model.record.status == ST_OK && build().combine_en;
  check_comb_flags(env.records.back().c, wrote, false, what);
  const unsigned writes = comb_writes_since(env, job.log_start);
  if (!wrote) {
    check(writes == 0, "%s: %u combining write bursts on a job that ends %s", what.c_str(), writes,
          status_name(job.model.record.status).c_str());
    return;
  }
  check(writes > 0, "%s: no combining write-back", what.c_str());
  check(env.mem.wr_outstanding(kCombWriteId) == 0, "%s: record written before the combining write-back's responses",
        what.c_str());
  const uint64_t last_read = monitor.last_read_end(job.cycle, {kLlrReadId, kCombReadId});
  const uint64_t first_write = first_comb_write(env, job.log_start);
  check(first_write > last_read, "%s: combining write-back at edge %llu, before the last read ended at edge %llu",
        what.c_str(), (unsigned long long)first_write, (unsigned long long)last_read);
}

std::string label(const char* prefix, const Descriptor& d, unsigned count) {
  return name(prefix, d) + " transmission " + std::to_string(count);
}

}  // namespace

// transmissions 1 to 4 of one frame into one buffer, exact after each
PCP_TEST(comb_transmissions) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  struct Case {
    int n, k, crc;
    uint16_t flags;
    bool in_sg;
    double ebn0_db;
  };
  const Case cases[] = {{10, 512, 16, 0, false, 0.0}, {8, 160, 8, PCP_FLAG_OUT_CODEWORD, true, 1.0},
                        {12, 2048, 24, 0, false, -1.0}, {5, 16, 6, 0, false, 2.0}};
  for (const Case& c : cases) {
    const SentFrame f = make_frame(env, c.n, c.k, 1 << c.n, c.crc, false, c.flags);
    CombBuffer buffer = place_buffer(env, std::vector<uint8_t>(size_t(1) << c.n, 0), false);
    unsigned passes = 0;
    for (unsigned count = 1; count <= 4; ++count) {
      JobOptions options;
      options.in_sg = c.in_sg;
      const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, c.ebn0_db), &buffer, options);
      finish_one(env, monitor, job, buffer, label("combined", f.desc, count));
      passes += job.model.record.flags & 1;
    }
    note("%s: %u of 4 combined decodes pass the CRC", name("combined", f.desc).c_str(), passes);
  }
}

// sums at both ends of the channel range, with stored bytes over the whole signed byte range
PCP_TEST(comb_saturation) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const int n = 10, length = 1 << n;
  const SentFrame f = make_frame(env, n, 400, length, 11, false);
  std::vector<uint8_t> stored(length);
  for (int i = 0; i < length; ++i) stored[i] = uint8_t(i * 37);
  static const int8_t extremes[] = {127, -128, -127, 32, -32, 31, -31, 30, -30, 1, -1, 0, 64, -64, 16, -16, 17};
  std::vector<uint8_t> input(length);
  for (int i = 0; i < length; ++i) input[i] = uint8_t(extremes[(i + i / 17) % 17]);
  CombBuffer buffer = place_buffer(env, stored, false);

  // stimulus reach: both ends clamp, and stored bytes beyond the channel range take part
  unsigned high = 0, low = 0, wide = 0;
  for (int i = 0; i < length; ++i) {
    const int sum = sat_channel(int8_t(input[i])) + int8_t(stored[i]);
    high += sum > 31;
    low += sum < -31;
    wide += std::abs(int(int8_t(stored[i]))) > 31 && std::abs(sum) <= 31;
  }
  check(high > 0 && low > 0 && wide > 0, "saturation stimulus: %u high, %u low, %u wide", high, low, wide);

  for (unsigned count = 1; count <= 3; ++count) {
    const Submitted job = submit(env, f.frozen, f.desc, input, &buffer);
    finish_one(env, monitor, job, buffer, label("saturated", f.desc, count));
    if (count == 1 && job.model.record.status == ST_OK)
      for (int i = 0; i < length; ++i)
        if (int8_t(buffer.expected[i]) > 31 || int8_t(buffer.expected[i]) < -31)
          fail("model sum %d at position %d outside the channel range", int(int8_t(buffer.expected[i])), i);
    for (auto& byte : input) byte = uint8_t(-int8_t(byte));
  }
}

// shortened and punctured positions add +31 and 0 to their stored bytes
PCP_TEST(comb_rate_matching) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  struct Case {
    int n, k, e, crc;
    bool puncture;
  };
  const Case cases[] = {{9, 200, 333, 8, false}, {9, 200, 300, 8, true}, {11, 700, 1501, 16, false},
                        {6, 20, 37, 0, true}};
  for (const Case& c : cases) {
    const int length = 1 << c.n;
    const SentFrame f = make_frame(env, c.n, c.k, c.e, c.crc, c.puncture);
    std::vector<uint8_t> stored(length);
    for (auto& byte : stored) byte = uint8_t(int(env.rng() % 41) - 20);
    CombBuffer buffer = place_buffer(env, stored, false);
    for (unsigned count = 1; count <= 3; ++count) {
      const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer);
      finish_one(env, monitor, job, buffer, label("rate matched", f.desc, count));
    }
    if (!build().combine_en) continue;

    // removed positions after three transmissions
    bool removed = true;
    for (int i = 0; i < length - c.e; ++i) {
      const int position = c.puncture ? i : length - 1 - i;
      const int want = c.puncture ? int8_t(stored[position]) : std::min(31, int8_t(stored[position]) + 3 * 31);
      removed = removed && int8_t(buffer.expected[position]) == want;
    }
    check(removed, "%s: the model's sums at removed positions are not the stored bytes plus %s",
          name("rate matched", f.desc).c_str(), c.puncture ? "0" : "31");
  }
}

// a combining buffer in pieces at odd addresses and of odd lengths, one across a 4 KB boundary
PCP_TEST(comb_scatter_odd) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const int n = 11, length = 1 << n;
  const SentFrame f = make_frame(env, n, 1024, length, 16, false);
  std::vector<uint8_t> stored(length);
  for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);
  for (unsigned count : {2u, 5u, 9u}) {
    CombBuffer buffer = place_buffer(env, stored, true, count, true);
    for (unsigned t = 1; t <= 3; ++t) {
      JobOptions options;
      options.in_sg = t == 2;
      options.out_sg = t == 3;
      const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, 0.5), &buffer, options);
      finish_one(env, monitor, job, buffer,
                 label(("list of " + std::to_string(buffer.pieces.size()) + " pieces").c_str(), f.desc, t));
    }
  }

  // a buffer in one piece at an odd address that crosses a 4 KB boundary
  env.straddle = true;
  CombBuffer buffer = place_buffer(env, stored, false);
  env.straddle = false;
  const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, 0.5), &buffer);
  finish_one(env, monitor, job, buffer, name("buffer across 4 KB", f.desc));
}

// DR-6: a combining job that fails part way leaves its buffer untouched, and the resubmitted
// transmission is added once
PCP_TEST(comb_failures) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const bool combining = build().combine_en;
  const int n = 10, length = 1 << n;
  const SentFrame f = make_frame(env, n, 600, length, 16, false);
  CombBuffer buffer = place_buffer(env, std::vector<uint8_t>(length, 0), true, 4);
  const Submitted first = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer);
  finish_one(env, monitor, first, buffer, "first transmission");

  enum Fault { comb_list_short, input_list_short, input_slverr, comb_slverr, abort_comb_held, abort_input_held };
  const char* names[] = {"combining list ends early", "input list ends early", "SLVERR on the LLR input",
                         "SLVERR on the combining read", "abort with the combining read held",
                         "abort with the LLR read held"};
  for (Fault fault : {comb_list_short, input_list_short, input_slverr, comb_slverr, abort_comb_held,
                      abort_input_held}) {
    const std::string what = names[fault];
    test_state().context = what;
    const std::vector<uint8_t> input = transmission(env, f, 1.0);
    const std::vector<uint8_t> before = buffer.expected;
    JobOptions options;
    options.doorbell = false;
    options.fails = true;
    options.in_sg = fault == input_list_short;
    if (fault == comb_list_short) options.comb_address = short_list(env, buffer);
    const Submitted job = submit(env, f.frozen, f.desc, input, &buffer, options);
    Expect& e = expect_of(env, job);
    const bool fails = job.model.record.status == ST_OK;
    uint8_t status = fault == comb_list_short || fault == input_list_short ? ST_SG_ERROR
                     : fault == input_slverr || fault == comb_slverr      ? ST_DMA_ERROR
                                                                          : ST_ABORTED;
    int error = -1;
    if (fails) {
      e.record.status = status;
      e.record.flags = 0;
      e.record.list_used = e.record.attempts = 0;
      e.check_output = false;
      if (fault == input_list_short) {
        const uint64_t list = job.in_address;
        unsigned entries = 0;
        while (!(env.mem.rd32(list + 16 * entries + 12) & 1)) ++entries;
        if (entries == 0) fatal("input list of one entry");
        env.mem.wr32(list + 16 * (entries / 2) + 12, 1);
      }
      if (fault == input_slverr) error = env.mem.add_error(job.in_address + length / 2 + 3, 16, RESP_SLVERR, true, false);
      if (fault == comb_slverr)
        error = env.mem.add_error(buffer.pieces.back().first + buffer.pieces.back().second / 2, 16, RESP_SLVERR, true,
                                  false);
      if (fault == abort_comb_held) env.mem.hold_reads(1u << kCombReadId);
      if (fault == abort_input_held) env.mem.hold_reads(1u << kLlrReadId);
    }
    env.doorbell(true);
    if (fails && (fault == abort_comb_held || fault == abort_input_held)) {
      const unsigned held = fault == abort_comb_held ? kCombReadId : kLlrReadId;
      env.tb.wait_until([&] { return env.mem.rd_outstanding(int(held)) > 0; }, 200000, "the held read");
      env.tb.step(100);
      env.wr(PCP_DEC_ABORT, job.index);
      env.tb.step(50);
      env.mem.hold_reads(0);
    }
    env.collect(1, 2000000);
    if (error >= 0) env.mem.remove_error(error);
    check_comb_flags(env.records.back().c, false, false, what);
    check_buffer(env, buffer, what + ", after the failed job");
    PCP_CHECK_EQ(comb_writes_since(env, job.log_start), 0, "combining write bursts of the failed job");
    check(buffer.expected == before, "the failed job changed the expected sums");

    // the same transmission again, added once
    const Submitted again = submit(env, f.frozen, f.desc, input, &buffer);
    finish_one(env, monitor, again, buffer, what + ", resubmitted");
    if (combining && fails)
      check(buffer.expected != before, "the resubmitted transmission changes no sum, so the check shows nothing");
  }
  test_state().context.clear();
}

// DR-6 again: an abort written at every point of a combining job's life ends it ABORTED with the
// buffer untouched, or lets it complete OK with the sums written
PCP_TEST(comb_abort_sweep) {
  unsigned aborted = 0, completed = 0;
  for (unsigned delay = 0; delay < 700; delay += 11) {
    char context[64];
    std::snprintf(context, sizeof context, "abort %u cycles after the doorbell", delay);
    test_state().context = context;
    DataEnv env(AxiMemConfig::fast(), 2000000);
    Monitor monitor(env);
    env.power_on();
    env.start(3, 3, 4);
    const SentFrame f = make_frame(env, 8, 120, 256, 8, false);
    std::vector<uint8_t> stored(256);
    for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);
    CombBuffer buffer = place_buffer(env, stored, delay % 2 == 1, 3);
    const std::vector<uint8_t> input = transmission(env, f, 1.0);
    const std::vector<uint8_t> before = buffer.expected;
    JobOptions options;
    options.doorbell = false;
    const Submitted job = submit(env, f.frozen, f.desc, input, &buffer, options);
    const std::vector<uint8_t> after = buffer.expected;
    if (job.model.record.status == ST_OK) expect_of(env, job).status_either_ok_or_aborted = true;
    env.doorbell(true);
    env.tb.step(delay);
    env.axil.random_delays = false;
    env.wr(PCP_DEC_ABORT, job.index);
    env.axil.random_delays = true;
    env.collect(1, 200000);
    const Completion& record = env.records.back().c;
    check_comb_flags(record, build().combine_en && record.status == ST_OK, false,
                     std::string(status_name(record.status)) + " combining job");
    if (record.status == ST_ABORTED) {
      ++aborted;
      buffer.expected = before;
      check_buffer(env, buffer, "ABORTED combining job");
      const Submitted again = submit(env, f.frozen, f.desc, input, &buffer);
      finish_one(env, monitor, again, buffer, "resubmitted after the abort");
      check(buffer.expected == after, "the resubmission's sums differ from the first submission's");
    } else {
      completed += record.status == ST_OK;
      check_buffer(env, buffer, std::string(status_name(record.status)) + " combining job");
    }
  }
  test_state().context.clear();
  note("%u aborted, %u completed", aborted, completed);
  if (build().combine_en) check(aborted > 0 && completed > 0, "%u runs aborted and %u completed", aborted, completed);
}

// DR-7: job 10 combines into B with its write responses held, job 11 does not combine, and job 12
// combines into B and must read the sums of job 10
PCP_TEST(comb_order_dr7) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(4, 3, 5);
  const bool combining = build().combine_en;
  const SentFrame small = make_frame(env, 5, 12, 32, 0, false);
  for (unsigned i = 0; i < 10; ++i) submit(env, small.frozen, small.desc, transmission(env, small, 3.0), nullptr);
  env.collect(10);

  const int n = 9, length = 1 << n;
  const SentFrame f = make_frame(env, n, 256, length, 11, false);
  const SentFrame other = make_frame(env, 8, 100, 256, 8, false);
  std::vector<uint8_t> stored(length);
  for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);
  CombBuffer buffer = place_buffer(env, stored, false);
  if (combining) env.mem.hold_writes(1u << kCombWriteId);
  JobOptions options;
  options.doorbell = false;
  const Submitted job10 = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
  const Submitted job11 = submit(env, other.frozen, other.desc, transmission(env, other, 1.0), nullptr, options);
  const Submitted job12 = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
  PCP_CHECK_EQ(job10.index, 10, "ring index of job 10");
  PCP_CHECK_EQ(job12.index, 12, "ring index of job 12");
  env.doorbell(true);
  if (combining) {
    env.tb.wait_until([&] { return env.mem.wr_outstanding(kCombWriteId) > 0; }, 400000, "job 10's write-back");
    const uint64_t held_from = env.tb.cycle();
    env.tb.step(3000);
    const unsigned job10_beats = beats_of(buffer.pieces);
    PCP_CHECK_EQ(comb_read_beats(env, job10.log_start), job10_beats,
                 "combining read beats while job 10's write responses are held");
    check(comb_read_beats(env, job10.log_start, held_from) == 0, "job 12 read B while job 10's responses were held");
    PCP_CHECK_EQ(reads_into(env, kLlrReadId, job12.input, job10.log_start), 0,
                 "LLR reads of job 12 while job 10's responses were held");
    check(reads_into(env, kLlrReadId, job11.input, job10.log_start) > 0,
          "job 11, which does not combine, did not read its LLRs while job 10's responses were held");
    env.mem.hold_writes(0);
  }
  env.collect(3, 2000000);
  check_buffer(env, buffer, "B after job 12");
  if (combining) {
    const uint64_t released = monitor.comb_write_responses.empty() ? 0 : monitor.comb_write_responses.front();
    check(comb_read_beats(env, job10.log_start, released) > 0, "job 12 read B before job 10's first write response");
  }
}

// DR-13: the second combining job on one buffer waits for a write-back of the first that has
// not begun, here because the first job's LLR reads are held
PCP_TEST(comb_back_to_back_dr13) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const bool combining = build().combine_en;
  const int n = 10, length = 1 << n;
  const SentFrame f = make_frame(env, n, 500, length, 16, false);
  std::vector<uint8_t> stored(length);
  for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);
  CombBuffer buffer = place_buffer(env, stored, false);

  JobOptions options;
  options.doorbell = false;
  if (combining) env.mem.hold_reads(1u << kLlrReadId);
  const Submitted first = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
  const Submitted second_job = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
  env.doorbell(true);
  if (combining) {
    env.tb.wait_until([&] { return uint16_t(env.rd_ring(env.dec, PCP_RING_CONS)) == env.dec.prod; }, 200000,
                      "both descriptors fetched");
    env.tb.step(4000);
    PCP_CHECK_EQ(comb_writes_since(env, first.log_start), 0, "combining writes while the first job's LLRs are held");
    const unsigned beats = comb_read_beats(env, first.log_start);
    check(beats <= beats_of(buffer.pieces), "%u combining read beats before the first job's write-back, of %u in one"
          " pass over the buffer", beats, beats_of(buffer.pieces));
    PCP_CHECK_EQ(reads_into(env, kLlrReadId, second_job.input, first.log_start), 0,
                 "LLR reads of the second job before the first job's write-back");
    env.mem.hold_reads(0);
  }
  env.collect(2, 2000000);
  check_buffer(env, buffer, "buffer after two back-to-back jobs");

  // four queued jobs on one buffer and one on another, with a job that does not combine among them,
  // the write channel slow
  env.mem.config().w_ready_pct = 20;
  env.mem.config().aw_ready_pct = 30;
  CombBuffer second = place_buffer(env, stored, true, 3);
  const SentFrame g = make_frame(env, 8, 128, 256, 8, false);
  for (unsigned i = 0; i < 6; ++i) {
    if (i == 2)
      submit(env, g.frozen, g.desc, transmission(env, g, 1.0), nullptr, options);
    else if (i == 4)
      submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &second, options);
    else
      submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
  }
  env.doorbell(true);
  env.collect(6, 4000000);
  check_buffer(env, buffer, "buffer after four queued jobs");
  check_buffer(env, second, "second buffer");
}

// a write error on the write-back flags the sums undefined; the block goes on with other buffers
PCP_TEST(comb_write_error) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const int n = 9, length = 1 << n;
  const SentFrame f = make_frame(env, n, 300, length, 11, false);
  std::vector<uint8_t> stored(length);
  for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);
  for (bool sg : {false, true}) {
    test_state().context = sg ? "buffer in pieces" : "buffer in one piece";
    CombBuffer buffer = place_buffer(env, stored, sg, 3);
    JobOptions options;
    options.doorbell = false;
    options.fails = true;
    const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
    int error = -1;
    if (job.model.record.status == ST_OK) {
      Expect& e = expect_of(env, job);
      e.record.status = ST_DMA_ERROR;
      e.record.flags = PCP_CPL_FLAG_COMB_UNDEFINED;
      e.any_attempts = true;
      e.check_output = false;
      const auto& piece = buffer.pieces.back();
      error = env.mem.add_error(piece.first + piece.second / 2, 1, RESP_SLVERR, false, true);
    }
    env.doorbell(true);
    env.collect(1, 2000000);
    if (error >= 0) {
      env.mem.remove_error(error);
      check_comb_flags(env.records.back().c, false, true, "write-back with a write error");
      check(comb_writes_since(env, job.log_start) > 0, "no combining write-back to fail");
    } else {
      check_buffer(env, buffer, "buffer of a job that never ran");
    }

    // software starts the buffer again
    rewrite(env, buffer, stored);
    const Submitted again = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer);
    finish_one(env, monitor, again, buffer, "after the write error");
  }
  test_state().context.clear();
}

// DR-23: the record tells what the combining buffer holds in every outcome, a failure after the
// write-back, one before it and failures of the write-back itself
PCP_TEST(comb_record_flags) {
  DataEnv env;
  Monitor monitor(env);
  env.power_on();
  env.start(3, 3, 4);
  const int n = 9, length = 1 << n;
  const SentFrame f = make_frame(env, n, 300, length, 11, false);
  std::vector<uint8_t> stored(length);
  for (auto& byte : stored) byte = uint8_t(int(env.rng() % 63) - 31);

  enum Outcome { result_slverr, input_slverr, write_slverr, second_entry_slverr, second_entry_zero };
  const char* names[] = {"SLVERR on the result write after the write-back",
                         "SLVERR on the LLR input",
                         "SLVERR on a write of the write-back",
                         "SLVERR on the second list entry read of the write-back",
                         "zero-length second list entry seen by the write-back"};
  for (Outcome outcome : {result_slverr, input_slverr, write_slverr, second_entry_slverr, second_entry_zero}) {
    const std::string what = names[outcome];
    test_state().context = what;
    const bool walks = outcome == second_entry_slverr || outcome == second_entry_zero;
    const bool started = outcome != input_slverr;
    const bool written = outcome == result_slverr;
    CombBuffer buffer = place_buffer(env, stored, walks || outcome == write_slverr, 3);
    if (walks && buffer.entries.size() < 2) fatal("combining list of one entry");
    JobOptions options;
    options.doorbell = false;
    options.fails = !written;
    const Submitted job = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer, options);
    const bool runs = job.model.record.status == ST_OK;
    const std::vector<uint8_t> sums = runs ? bytes_of(job.model.comb_after) : stored;

    // expected record from the record rules and the fault this test injects
    int error = -1;
    unsigned entry_reads = 0;
    if (runs) {
      Expect& e = expect_of(env, job);
      e.check_output = false;
      e.record.status = outcome == second_entry_zero ? ST_SG_ERROR : ST_DMA_ERROR;
      e.record.flags = written ? PCP_CPL_FLAG_COMB_WRITTEN : started ? PCP_CPL_FLAG_COMB_UNDEFINED : 0;
      if (outcome == input_slverr) e.record.list_used = e.record.attempts = 0;
      if (outcome != result_slverr && outcome != input_slverr) e.any_attempts = true;
      if (outcome == result_slverr) error = env.mem.add_error(e.out.front().first, 1, RESP_SLVERR, false, true);
      if (outcome == input_slverr) error = env.mem.add_error(job.in_address + length / 2, 16, RESP_SLVERR, true, false);
      if (outcome == write_slverr) {
        const auto& piece = buffer.pieces.back();
        error = env.mem.add_error(piece.first + piece.second / 2, 1, RESP_SLVERR, false, true);
      }

      // the combining read walks the list first, and the write-back's walk is the second read of
      // the first entry, so the second entry fails only for the write-back
      if (walks)
        env.mem.on_access = [&](const AxiAccess& a) {
          if (a.write || a.addr != buffer.address || ++entry_reads != 2) return;
          if (outcome == second_entry_slverr)
            error = env.mem.add_error(buffer.address + 16, 16, RESP_SLVERR, true, false);
          else
            env.mem.wr32(buffer.address + 16 + 8, 0);
        };
    }
    env.doorbell(true);
    env.collect(1, 2000000);
    env.mem.on_access = nullptr;
    if (error >= 0) env.mem.remove_error(error);
    const unsigned writes = comb_writes_since(env, job.log_start);
    if (runs) {
      check_comb_flags(env.records.back().c, written, started && !written, what);
      if (walks) PCP_CHECK_EQ(entry_reads, 2, "reads of the first list entry, by the combining read and the write-back");
      if (started)
        check(writes > 0 || walks, "no combining write-back to fail");
      else
        PCP_CHECK_EQ(writes, 0, "combining write bursts of a job whose input read failed");
    }

    // the buffer holds the sums, the stored bytes, or, after a failed write-back, bytes that only
    // the write-back's first piece may have changed
    if (!runs || !started) {
      check_buffer(env, buffer, what);
    } else if (written) {
      buffer.expected = sums;
      check_buffer(env, buffer, what);
    } else {
      buffer.expected = contents(env, buffer);
      check_buffer(env, buffer, what + ", outside the buffer");
      if (walks) {
        const size_t first = buffer.pieces.front().second;
        check(std::equal(buffer.expected.begin() + first, buffer.expected.end(), stored.begin() + first),
              "%s: the write-back changed pieces behind the failed list entry", what.c_str());
      }
    }

    // software starts the buffer again after a failure, and the next job adds its transmission once
    if (walks) env.mem.write(buffer.address, sg_image(buffer.entries).data(), 16 * buffer.entries.size());
    if (!written) rewrite(env, buffer, stored);
    const Submitted again = submit(env, f.frozen, f.desc, transmission(env, f, 1.0), &buffer);
    finish_one(env, monitor, again, buffer, what + ", resubmitted");
  }
  test_state().context.clear();
}
