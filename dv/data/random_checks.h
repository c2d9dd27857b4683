#ifndef PCP_RANDOM_CHECKS_H
#define PCP_RANDOM_CHECKS_H

#include "random_stimulus.h"

namespace pcp {

constexpr unsigned kCombBuffers = 4;
constexpr uint8_t kGuard = 0xA5;

// AXI4 IDs of the clients
constexpr unsigned kDescRead = 0, kDecMaskRead = 1, kLlrRead = 2, kCombRead = 3, kEncMaskRead = 4, kPayloadRead = 5,
                   kListRead = 7;
constexpr unsigned kRecordWrite = 0, kCombWrite = 1, kResultWrite = 2, kEncodeWrite = 3;

// An abort written this many cycles before a read fault's error response reached the port is
// taken first. The failed beat reaches its client within 4 cycles of the last burst of the failed
// transfer ending at the master port, and the error is raised within 8 cycles of that beat, so an
// abort written more than kErrorBound cycles after the last burst finds the job's status set.
constexpr uint64_t kAbortReach = 4;
constexpr uint64_t kErrorBound = 4 + 8;

// A combining job cannot be aborted once its load has ended. The testbench allows this many cycles
// from the last read beat at the port to the start of the write-back inside the block, and the
// figure is not the specification's.
constexpr uint64_t kWritebackStart = 64;

using Pair = std::pair<uint8_t, uint8_t>;

// A job aimed at a list phase has the decoder to itself, and its first step is taken to issue this
// many cycles after its last LLR beat at the port. The figure is the testbench's, taken from
// aborted records, whose CYCLES came 14 to 16 short of their abort's distance from the last beat.
constexpr uint64_t kDecodeStart = 16;

// a forking leaf's list phase, in decode cycles from the attempt's first step
struct ListPhase {
  uint64_t start = 0;
  unsigned steps = 0, cand = 0, copy = 0;
  uint64_t step_at(unsigned t) const { return start + RES_LAT + uint64_t(t) * cand; }
  uint64_t copy_at() const { return step_at(steps); }
  uint64_t end() const { return copy_at() + copy; }
};

// The list charges of the decoder specification, walked over the model's compiled records so that
// each list phase gets its place in the attempt. The total must equal the model's bound.
class PhaseWalk {
 public:
  PhaseWalk(const std::vector<uint8_t>& records, int lanes, int list_size)
      : records_(records), lanes_(uint64_t(lanes)), list_size_(list_size) {}

  std::vector<ListPhase> phases;
  uint64_t cycles = 0;

  bool run(int n) {
    node(size_t(1) << n, -1);
    return next_ == records_.size();
  }

 private:
  const std::vector<uint8_t>& records_;
  uint64_t lanes_;
  int list_size_;
  size_t next_ = 0;
  uint64_t active_ = 1;

  void node(size_t length, int forced) {
    if (forced < 0 && next_ >= records_.size()) return;
    const uint8_t kind = forced >= 0 ? uint8_t(forced) : records_[next_++];
    const uint64_t wide = (length + 2 * lanes_ - 1) / (2 * lanes_);
    const uint64_t half = (length / 2 + lanes_ - 1) / lanes_;
    switch (kind) {
      case REC_INTERNAL:
      case REC_REPSPC:
        cycles += active_ * half;
        node(length / 2, kind == REC_REPSPC ? REC_REP : -1);
        cycles += active_ * half;
        node(length / 2, kind == REC_REPSPC ? REC_SPC : -1);
        return;
      case REC_RATE0:
        cycles += active_ * wide;
        return;
      default:
        break;
    }

    // forking leaves: the node step of every path, then the list phase
    cycles += kind == REC_LEAF_IF ? active_ : active_ * wide;
    ListPhase phase;
    phase.start = cycles;
    phase.steps = unsigned(list_steps(kind, int(length), list_size_));
    phase.cand = unsigned(cand_cycles(list_size_));
    phase.copy = unsigned(copy_cycles(list_size_));
    phases.push_back(phase);
    cycles = phase.end();
    for (unsigned t = 0; t < phase.steps; ++t) active_ = std::min<uint64_t>(uint64_t(list_size_), 2 * active_);
  }
};

inline WideKind wide_kind(const Job& job) {
  if (chase_t(job.desc) > 0) return wide_chase;
  return job.mode == Mode::adaptive ? wide_adaptive : wide_list;
}

// the traffic's state, and the checks of its records, buffers and bursts
class TrafficChecks : public Stimulus {
 public:
  TrafficChecks(const AxiMemConfig& config, uint64_t seed) : Stimulus(seed), env(config, 120000000) {}

  Env env;
  std::map<uint32_t, Job> jobs;
  std::map<std::pair<uint16_t, uint8_t>, Profile> profiles;
  std::vector<uint32_t> order;
  std::vector<CombBuffer> buffers{kCombBuffers};
  Pieces comb_regions;
  Pieces comb_lists;
  std::vector<std::pair<uint64_t, uint64_t>> ring_regions, record_regions;
  Counts counts;
  size_t records_done = 0;
  uint64_t lag_until = 0;
  unsigned partial = 0;
  bool until_full = false;

  // cycle at which the last beat of each read burst in the log was taken, zero while it is outstanding
  std::vector<uint64_t> read_done;
  std::array<size_t, 16> read_next{};

  // read beats answered with an error, as the cycle and the log entry of their burst
  std::vector<std::pair<uint64_t, size_t>> error_beats;

  // tags of jobs whose combining list breaks on the write-back's walk
  std::vector<uint32_t> list_breaks;

  // expectation from the model, keeping the ring fields that put() set
  void set_expect(Job& job, Expect& e, const DecodeJob& model) {
    const uint16_t index = e.record.ring_index;
    e.record = model.record;
    e.record.tag = job.tag;
    unsigned patterns = 0;
    if (model.record.chase & PCP_CPL_CHASE_RAN)
      patterns = model.passing_pattern >= 0 ? unsigned(model.passing_pattern + 1) : unsigned(chase_p(job.desc));
    job.model_attempts = model.record.attempts;
    job.regular_attempts = uint8_t(model.record.attempts - patterns);
    job.attempt_bounds = model.attempt_bounds;
    counts.chase_biased_pass += job.biased && model.passing_pattern >= 0 ? 1 : 0;
    e.record.type = 0;
    e.record.ring_index = index;
    if (model.writes_comb && model.record.status == ST_OK) e.record.flags |= PCP_CPL_FLAG_COMB_WRITTEN;
    e.output = model.output;
    e.bound = model.bound;
    e.check_output = model.record.status == ST_OK;
    job.comb_after = model.comb_after;
    if (exact_expected(job) && model.record.status == ST_OK)
      check(model.codeword == job.codeword, "decode tag %08x: the model does not decode its noiseless frame (N %u K %u E %u C %u L %u flags %x)", job.desc.tag, 1u << job.desc.n_log2, job.desc.k, job.desc.e, job.desc.crc_len, job.desc.list_size, job.desc.flags);
  }

  // noiseless frames without puncturing or stored sums decode exactly; with a CRC only when the
  // information bits sent pass it, since on a mask that is not domination contiguous a list may
  // select another path that passes
  bool exact_expected(const Job& job) {
    const Descriptor& d = job.desc;
    if (!job.noiseless || (d.flags & PCP_FLAG_PUNCTURE) || job.comb >= 0) return false;
    if (d.crc_len == 0) return true;
    std::vector<uint8_t> info;
    for (int position : info_positions(job.frozen)) info.push_back(job.codeword[size_t(position)]);
    return info == attach_crc(job.payload, d.crc_len, d.crc_poly, d.crc_init);
  }

  // record fields that the specification leaves to one of a few values
  std::vector<Pair> attempt_prefixes(const Job& job, const Pair& ran) {
    std::vector<Pair> pairs{{0, 0}};
    if (job.mode != Mode::list) pairs.push_back({1, 1});
    if (ran.second > 1 || job.mode == Mode::list) pairs.push_back(ran);
    for (unsigned a = job.regular_attempts; a <= job.model_attempts && job.model_attempts > job.regular_attempts; ++a)
      pairs.push_back({ran.first, uint8_t(a)});
    return pairs;
  }

  // a DMA error on the buffer that the fault names, and what the combining buffer then holds
  void expect_fault(Job& job, Expect& e) {
    const Pair ran{e.record.list_used, e.record.attempts};
    e.record.status = ST_DMA_ERROR;
    e.record.flags = 0;
    e.check_output = false;
    if (!job.decode) return;
    const bool combining = job.desc.flags & PCP_FLAG_COMBINE;
    switch (job.fault) {
      case Fault::output:
        job.pairs = {ran};
        e.record.flags = combining ? PCP_CPL_FLAG_COMB_WRITTEN : 0;
        break;
      case Fault::output_list:
        job.pairs = attempt_prefixes(job, ran);
        e.record.flags = combining ? PCP_CPL_FLAG_COMB_WRITTEN : 0;
        break;
      case Fault::comb_write:
        job.pairs = attempt_prefixes(job, ran);
        e.record.flags = PCP_CPL_FLAG_COMB_UNDEFINED;
        break;
      case Fault::comb_writeback_list:
        job.pairs = attempt_prefixes(job, ran);
        e.record.status = job.list_break == ListBreak::response ? ST_DMA_ERROR : ST_SG_ERROR;
        e.record.flags = PCP_CPL_FLAG_COMB_UNDEFINED;
        break;
      default:
        job.pairs = {{0, 0}};
    }
  }

  void expect_aborted(Job& job, Expect& e) {
    job.abort_strict = true;
    job.abort_either = false;
    e.record = Completion();
    e.record.tag = job.tag;
    e.record.type = job.decode ? 0 : 1;
    e.record.ring_index = job.index;
    e.record.status = ST_ABORTED;
    e.check_output = false;
    e.status_either_ok_or_aborted = false;
  }

  // the cycle of the first error response on the job's injected fault, if any has come
  uint64_t error_cycle(const Job& job) {
    const auto& log = env.mem.log();
    uint64_t cycle = UINT64_MAX;
    for (auto& beat : error_beats) {
      if (beat.second < job.put_log || beat.second >= log.size()) continue;
      const AxiAccess& a = log[beat.second];
      const uint64_t lo = a.addr & ~uint64_t(15);
      if (!a.write && lo < job.fault_hi && job.fault_lo < lo + 16ull * a.beats) cycle = std::min(cycle, beat.first);
    }
    return cycle;
  }

  // The last beat of every burst of the failed transfer, UINT64_MAX while one is open. A burst
  // whose address was already raised when the error came can be accepted after it, so it counts
  // too. A transfer through a scatter list holds its entry reads as well as the bursts of its
  // pieces, whichever of them failed. The failed beat takes the place of any beat that its client
  // has not taken, so no other client's reads count.
  uint64_t drained_cycle(const Job& job, uint64_t error_at) {
    const auto& log = env.mem.log();
    read_done.resize(log.size(), 0);
    if (error_at == UINT64_MAX) return UINT64_MAX;
    const bool comb = job.fault == Fault::comb_read || job.fault == Fault::comb_list;
    if (comb && job.comb < 0) return UINT64_MAX;
    const Pieces& data = comb ? buffers[job.comb].pieces : job.fault == Fault::mask ? job.mask : job.input;
    const Pieces& list = comb ? buffers[job.comb].lists : job.lists;
    const bool walks = job.fault != Fault::mask;
    const unsigned id = comb                      ? kCombRead
                        : job.fault == Fault::mask ? (job.decode ? kDecMaskRead : kEncMaskRead)
                                                   : (job.decode ? kLlrRead : kPayloadRead);
    uint64_t drained = 0;
    bool data_started = false, list_started = false;
    for (size_t i = job.put_log; i < log.size(); ++i) {
      const AxiAccess& a = log[i];
      if (a.write) continue;
      const uint64_t lo = a.addr & ~uint64_t(15);
      const uint64_t hi = lo + 16ull * a.beats;
      const bool on_data = a.id == id && overlaps(lo, hi, data);
      const bool on_list = walks && a.id == kListRead && overlaps(lo, hi, list);
      if (!on_data && !on_list) continue;

      // A later job's transfer on the same combining buffer reads the first line again. The failed
      // transfer's own first burst can come after the error, because the first piece's bursts may
      // follow a failed read of the next list entry, so only a second read of the line ends the walk.
      const Pieces& region = on_data ? data : list;
      const bool first_line = !region.empty() && lo == (region.front().first & ~uint64_t(15));
      bool& started = on_data ? data_started : list_started;
      if (first_line && started && a.cycle > error_at) break;
      started = started || first_line;
      if (read_done[i] == 0) return UINT64_MAX;
      drained = std::max(drained, read_done[i]);
    }
    return drained;
  }

  // An abort that reached the block before the error response ends a fetched job ABORTED. One
  // written once the failed transfer has drained finds the job's status set, and the job keeps it.
  // Between the two the order inside the block cannot be seen, so either outcome is accepted.
  void settle_fault_abort(Job& job, Expect& e) {
    const uint64_t error_at = error_cycle(job);
    const uint64_t drained = drained_cycle(job, error_at);
    bool aborted = false, either = false;
    for (const FaultAbort& abort : job.fault_aborts) {
      if (error_at == UINT64_MAX || abort.edge + kAbortReach < error_at)
        (abort.fetched ? aborted : either) = true;
      else if (drained == UINT64_MAX || abort.edge <= drained + kErrorBound)
        either = true;
    }
    note("tag %08x: %zu aborts of a job with a %s fault, error response at %lld, drained at %lld: %s", job.tag,
         job.fault_aborts.size(), fault_name(job.fault), error_at == UINT64_MAX ? -1ll : (long long)error_at,
         drained == UINT64_MAX ? -1ll : (long long)drained,
         aborted ? "ABORTED" : either ? "ABORTED or its own status" : "its own status");
    if (aborted) {
      expect_aborted(job, e);
    } else if (either) {
      job.abort_either = true;
      e.status_either_ok_or_aborted = true;
    }
  }

  // expectations that wait for earlier records, resolved as each record is read
  void prepare(const Completion& c) {
    auto it = jobs.find(c.tag);
    if (it == jobs.end() || it->second.done || it->second.lost) return;
    Job& job = it->second;
    Expect* e = expect_of(job);
    if (!e) return;
    if (job.deferred && !job.abort_strict) {
      const DecodeJob model = decode_job(job.desc, 0, job.mask_bytes, job.input_bytes, buffers[job.comb].expected,
                                         build_accepted());
      set_expect(job, *e, model);
    }
    if (read_fault(job.fault) && !job.fault_aborts.empty()) settle_fault_abort(job, *e);
    if (job.fault != Fault::none && !job.abort_strict) expect_fault(job, *e);
    job.expected_flags = e->record.flags;
    if (job.pairs.empty()) return;
    const Pair seen{c.list_used, c.attempts};
    e->record.list_used = job.pairs[0].first;
    e->record.attempts = job.pairs[0].second;
    for (const Pair& pair : job.pairs)
      if (pair == seen) {
        e->record.list_used = seen.first;
        e->record.attempts = seen.second;
      }
    if (e->record.status != ST_OK) e->record.chase = e->record.attempts > job.regular_attempts ? PCP_CPL_CHASE_RAN : 0;
  }

  // completion ring consumer
  void consume(unsigned limit) {
    Ring& cpl = env.cpl;
    const uint16_t prod = uint16_t(env.rd_ring(cpl, PCP_RING_PROD));
    const unsigned pending = uint16_t(prod - cpl.cons);
    if (pending > cpl.size()) {
      fail("CPL_PROD %u runs more than the ring size ahead of CPL_CONS %u", prod, cpl.cons);
      return;
    }
    if (pending == cpl.size()) ++counts.cpl_full;
    const unsigned take = std::min(pending, limit);
    for (unsigned i = 0; i < take; ++i) {
      uint8_t image[kCplBytes];
      env.mem.read(env.entry_addr(cpl, cpl.cons, kCplBytes), image, kCplBytes);
      const CplRecord record = record_from_image(image);
      prepare(record.c);
      env.check_record(record);
      after_records();
      ++cpl.cons;
    }
    if (take) env.wr_ring(cpl, PCP_RING_CONS, cpl.cons);
  }

  void service(unsigned cycles) {
    env.tb.step(cycles);
    if (env.tb.cycle() < lag_until) {
      if (!until_full || uint16_t(env.rd_ring(env.cpl, PCP_RING_PROD) - env.cpl.cons) < env.cpl.size()) return;
      until_full = false;
      lag_until = 0;
    }
    consume(partial ? partial : 0xFFFF);
  }

  std::vector<uint8_t> bytes_of(const Pieces& pieces) {
    std::vector<uint8_t> bytes;
    for (auto& piece : pieces) {
      const std::vector<uint8_t> part = env.mem.bytes(piece.first, piece.second);
      bytes.insert(bytes.end(), part.begin(), part.end());
    }
    return bytes;
  }

  void check_buffer(const CombBuffer& buffer, uint32_t tag) {
    const std::vector<uint8_t> seen = bytes_of(buffer.pieces);
    for (size_t i = 0; i < seen.size(); ++i)
      if (!check(seen[i] == buffer.expected[i], "combining buffer after tag %08x: byte %zu is %d, expected %d", tag, i,
                 int(int8_t(seen[i])), int(int8_t(buffer.expected[i]))))
        return;
    bool guards = true;
    for (auto& piece : buffer.pieces)
      for (unsigned i = 0; i < 16; ++i)
        guards = guards && env.mem.rd8(piece.first - 16 + i) == kGuard &&
                 env.mem.rd8(piece.first + piece.second + i) == kGuard;
    check(guards, "combining buffer after tag %08x: bytes next to it were written", tag);
  }

  // A failed write-back leaves the buffer undefined, but it writes nothing other than the sums, so
  // each byte holds its old value or its sum, and the bytes beside the pieces are untouched.
  void check_partial(const CombBuffer& buffer, const Job& job, uint32_t tag) {
    const std::vector<uint8_t> seen = bytes_of(buffer.pieces);
    if (!check(job.comb_after.size() == seen.size(), "decode tag %08x: the model gives %zu sums for a buffer of %zu bytes",
               tag, job.comb_after.size(), seen.size()))
      return;
    bool old_bytes = false, new_bytes = false;
    for (size_t i = 0; i < seen.size(); ++i) {
      const uint8_t sum = uint8_t(job.comb_after[i]);
      if (!check(seen[i] == buffer.expected[i] || seen[i] == sum,
                 "combining buffer after the failed write-back of tag %08x: byte %zu is %d, neither its old value %d"
                 " nor its sum %d", tag, i, int(int8_t(seen[i])), int(int8_t(buffer.expected[i])), int(int8_t(sum))))
        return;
      old_bytes = old_bytes || (seen[i] != sum);
      new_bytes = new_bytes || (seen[i] != buffer.expected[i]);
    }
    if (old_bytes && new_bytes) ++counts.partial_writebacks;
    bool guards = true;
    for (auto& piece : buffer.pieces)
      for (unsigned i = 0; i < 16; ++i)
        guards = guards && env.mem.rd8(piece.first - 16 + i) == kGuard &&
                 env.mem.rd8(piece.first + piece.second + i) == kGuard;
    check(guards, "combining buffer after the failed write-back of tag %08x: bytes next to it were written", tag);
  }

  // the list entry that the write-back's walk was made to fail is put back once the job is over
  void mend_list(Job& job) {
    env.mem.write(job.break_entry, job.break_saved.data(), job.break_saved.size());
    list_breaks.erase(std::remove(list_breaks.begin(), list_breaks.end(), job.tag), list_breaks.end());
  }

  // the record's combining flags decide what the buffer holds from now on
  void settle_comb(Job& job, const Completion& c) {
    CombBuffer& buffer = buffers[job.comb];
    --buffer.in_flight;
    buffer.faulted -= job.fault != Fault::none ? 1 : 0;
    // flags that differ from a certain expectation are already reported by check_record; the buffer
    // follows the expectation then, so one wrong record does not fail every later job on it
    uint8_t flags = c.flags;
    if (!job.abort_either && (flags & 6) != (job.expected_flags & 6)) flags = job.expected_flags;
    const bool written = (flags & PCP_CPL_FLAG_COMB_WRITTEN) || (c.status == ST_OK && !job.comb_after.empty());
    const bool undefined = flags & PCP_CPL_FLAG_COMB_UNDEFINED;
    check(!(written && undefined), "decode tag %08x: COMB_WRITTEN and COMB_UNDEFINED together", c.tag);
    if (c.status == ST_ABORTED)
      check(!written && !undefined, "decode tag %08x: ABORTED with combining flags %x", c.tag, c.flags);
    if (written && check(!job.comb_after.empty(), "decode tag %08x: COMB_WRITTEN on a job that writes no sums", c.tag)) {
      for (size_t i = 0; i < job.comb_after.size(); ++i) buffer.expected[i] = uint8_t(job.comb_after[i]);
      ++counts.comb_written;
    } else if (undefined) {
      if (job.fault == Fault::comb_write || job.fault == Fault::comb_writeback_list) check_partial(buffer, job, c.tag);
      buffer.defined = false;
      ++counts.comb_undefined;
    } else {
      ++counts.comb_untouched;
    }
    if (buffer.in_flight == 0 && buffer.defined) check_buffer(buffer, c.tag);
  }

  // invariants of every decoded frame, on the bytes the block wrote
  void check_frame(const Job& job, const Completion& c) {
    const Descriptor& d = job.desc;
    const std::vector<uint8_t> bytes = bytes_of(job.output);
    const std::vector<int> positions = info_positions(job.frozen);
    if (d.flags & PCP_FLAG_OUT_CODEWORD) {
      char what[64];
      std::snprintf(what, sizeof what, "decode tag %08x", c.tag);
      check_codeword(bytes, job.frozen, what);
      const std::vector<uint8_t> estimate = unpack_bits(bytes, job.frozen.size());
      std::vector<uint8_t> info;
      for (int position : positions) info.push_back(estimate[size_t(position)]);
      const std::vector<uint8_t> again = encode_codeword(info, job.frozen);
      const bool systematic = again == estimate;
      if (job.systematic)
        check(systematic, "decode tag %08x: re-encoding the information bits of the codeword output does not give it back",
              c.tag);
      ++counts.reencoded;
    }
    if (!exact_expected(job)) return;
    std::vector<uint8_t> sent = job.codeword;
    if (!(d.flags & PCP_FLAG_OUT_CODEWORD)) {
      sent.clear();
      for (unsigned j = 0; j < unsigned(d.k - d.crc_len); ++j) sent.push_back(job.codeword[size_t(positions[j])]);
    }
    check(bytes == pack_bits(sent), "decode tag %08x: a noiseless frame is not decoded exactly", c.tag);
    if (d.crc_len)
      check(c.flags & PCP_CPL_FLAG_CRC_OK, "decode tag %08x: CRC_OK clear on a noiseless frame", c.tag);
    ++counts.noiseless_exact;
  }

  void tally(const Job& job, const Completion& c) {
    if (c.status == ST_UNSUPPORTED) ++counts.unsupported;
    if (job.abort_either) ++(c.status == ST_ABORTED ? counts.either_aborted : counts.either_own);
    if (!job.decode || c.status != ST_OK) return;
    if (job.mode != Mode::adaptive) ++counts.list_ok[__builtin_ctz(job.desc.list_size)];
    if (job.mode == Mode::adaptive) ++counts.adaptive_ok;
    if (job.mode == Mode::adaptive && job.regular_attempts == 2 && c.attempts >= 2) {
      ++counts.retries;
      ++counts.lmax_retries[__builtin_ctz(job.desc.list_size)];
    }
    if (chase_t(job.desc) > 0) {
      ++counts.chase[job.mode == Mode::single ? 0 : job.mode == Mode::list ? 1 : 2];
      counts.chase_ran += (c.chase & PCP_CPL_CHASE_RAN) ? 1 : 0;
      counts.chase_passed += (c.chase & PCP_CPL_CHASE_PASSED) ? 1 : 0;
    }
    if (job.desc.crc_len && !(c.flags & PCP_CPL_FLAG_CRC_OK)) ++counts.crc_failed;
  }

  void tally_wide(const Job& job, const Completion& c) {
    if (!job.decode || job.fields_bad || job.k_differs || job.desc.list_size < 16) return;
    Wide& wide = counts.wide[job.desc.list_size == 32 ? 1 : 0];
    wide.aborted += c.status == ST_ABORTED ? 1 : 0;
    note("decode tag %08x at L = %u, N = %u: %s %s, ATTEMPTS %u, CHASE %02x, CYCLES %u", c.tag, job.desc.list_size,
         1u << job.desc.n_log2, wide_name(wide_kind(job)), status_name(c.status).c_str(), c.attempts, c.chase,
         c.cycles);
    if (c.status != ST_OK) return;
    ++wide.ok[wide_kind(job)];
    wide.cycles += c.cycles;
    wide.retries += job.mode == Mode::adaptive && job.regular_attempts == 2 && c.attempts >= 2 ? 1 : 0;
    wide.chase_ran += (c.chase & PCP_CPL_CHASE_RAN) ? 1 : 0;
    wide.biased_passed += job.biased && (c.chase & PCP_CPL_CHASE_PASSED) ? 1 : 0;
  }

  // record checks beyond the model
  void after_records() {
    for (; records_done < env.records.size(); ++records_done) {
      const Completion& c = env.records[records_done].c;
      auto it = jobs.find(c.tag);
      if (it == jobs.end()) continue;
      Job& job = it->second;
      if (job.done) {
        fail("second record for tag %08x", c.tag);
        continue;
      }
      job.done = true;
      if (job.fault_handle >= 0) env.mem.remove_error(job.fault_handle);
      if (job.fault == Fault::comb_writeback_list) {
        if (c.status != ST_ABORTED)
          check(job.break_applied, "decode tag %08x: the write-back did not read the combining list entry at %llx",
                c.tag, (unsigned long long)job.break_entry);
        if (job.break_applied && (c.flags & PCP_CPL_FLAG_COMB_UNDEFINED)) ++counts.list_breaks_seen;
        mend_list(job);
      }
      if (job.fault != Fault::none && !job.fault_aborts.empty())
        ++(job.abort_strict ? counts.faulted_aborted : job.abort_either ? counts.faulted_either : counts.faulted_kept);
      if (job.decode) --profiles[job.key].users;
      if (job.comb >= 0) settle_comb(job, c);
      tally(job, c);
      tally_wide(job, c);
      if (job.pattern_edge) settle_pattern_abort(job, c);
      if (job.phase_part >= 0) settle_phase_abort(job, c);
      if (job.late) {
        check(c.status == ST_OK, "decode tag %08x: %s after an abort written once its result's write request was"
              " raised", c.tag, status_name(c.status).c_str());
        counts.late_ok += c.status == ST_OK ? 1 : 0;
      }

      // a job without COMBINE that is aborted before its write-back begins ends ABORTED
      if (c.status == ST_OK && job.decode && job.comb < 0 && !job.either_edges.empty()) {
        const uint64_t loaded = loaded_cycle(job.put_log, job.input, kLlrRead);
        const uint64_t first = *std::min_element(job.either_edges.begin(), job.either_edges.end());
        counts.either_timed += loaded != UINT64_MAX ? 1 : 0;
        if (loaded != UINT64_MAX)
          check(first + kAbortReach >= loaded + c.cycles,
                "decode tag %08x: completed OK after an abort at cycle %llu, before its attempts could end (last LLR"
                " beat at %llu, CYCLES %u)", c.tag, (unsigned long long)first, (unsigned long long)loaded, c.cycles);
      }
      const char* kind = job.decode ? "decode" : "encode";
      if (c.status == ST_ABORTED) ++counts.aborted_seen;
      if (c.status == ST_OK) {
        const uint64_t elapsed = env.tb.cycle() - job.put_cycle;
        check(uint64_t(c.cycles) + c.select_cycles <= elapsed,
              "%s tag %08x: CYCLES %u and SELECT_CYCLES %u exceed the %llu cycles since it was queued", kind, c.tag,
              c.cycles, c.select_cycles, (unsigned long long)elapsed);
        if (job.decode) check_frame(job, c);
        continue;
      }
      if (job.fields_bad && !job.decode)
        check(c.cycles == 0 && c.select_cycles == 0, "encode tag %08x: cycle counts %u %u on a job that never ran",
              c.tag, c.cycles, c.select_cycles);
      if (c.status == ST_ABORTED && job.decode) {
        const Pair seen{c.list_used, c.attempts};
        const Pair ran = job.mode == Mode::single ? Pair{1, 1} : job.mode == Mode::list
                                                                    ? Pair{job.desc.list_size, 1}
                                                                    : Pair{job.desc.list_size, 2};
        const std::vector<Pair> pairs = attempt_prefixes(job, ran);
        check(std::find(pairs.begin(), pairs.end(), seen) != pairs.end(),
              "decode tag %08x: ABORTED with LIST_USED %u ATTEMPTS %u", c.tag, c.list_used, c.attempts);
        const uint8_t chase = c.attempts > job.regular_attempts && job.model_attempts > job.regular_attempts
                                  ? PCP_CPL_CHASE_RAN
                                  : 0;
        check(c.chase == chase, "decode tag %08x: ABORTED with ATTEMPTS %u and CHASE %02x, expected %02x", c.tag,
              c.attempts, c.chase, chase);
        counts.chase_aborted += chase ? 1 : 0;

        // the attempts start after the load, so an aborted combining job ran none
        if (job.comb >= 0)
          check(c.list_used == 0 && c.attempts == 0,
                "decode tag %08x: combining job ABORTED with LIST_USED %u ATTEMPTS %u, after its load had ended", c.tag,
                c.list_used, c.attempts);
      }
      if (c.status == ST_ABORTED && job.decode && job.abort_strict)
        check(c.cycles == 0 && c.select_cycles == 0,
              "decode tag %08x: aborted before its LLRs were read, yet CYCLES %u and SELECT_CYCLES %u", c.tag, c.cycles,
              c.select_cycles);

      // no output write without OK, but a failed write of the output itself or of the sums beside it
      if (c.status != ST_ABORTED && (job.fault == Fault::output || job.fault == Fault::output_list ||
                                     job.fault == Fault::comb_write || job.fault == Fault::comb_writeback_list))
        continue;
      const auto& log = env.mem.log();
      for (size_t i = job.put_log; i < log.size(); ++i) {
        const AxiAccess& a = log[i];
        const uint64_t lo = a.addr & ~uint64_t(15);
        if (a.write && a.id != kRecordWrite && overlaps(lo, lo + 16ull * a.beats, job.output)) {
          fail("%s tag %08x index %u: ended %s after a write to its output at cycle %llu", kind, c.tag, job.index,
               status_name(c.status).c_str(), (unsigned long long)a.cycle);
          break;
        }
        if (job.k_differs && job.decode && !a.write && a.id == kLlrRead &&
            overlaps(lo, lo + 16ull * a.beats, job.input)) {
          fail("decode tag %08x index %u: LLRs read although K differs from the mask", c.tag, job.index);
          break;
        }
      }
    }
  }

  // pieces covered by bursts from log entry from on whose data has all arrived
  bool delivered(size_t from, const Pieces& pieces, unsigned id, uint64_t until) {
    const auto& log = env.mem.log();
    read_done.resize(log.size(), 0);
    for (auto& piece : pieces) {
      std::vector<std::pair<uint64_t, uint64_t>> spans;
      for (size_t i = from; i < log.size() && log[i].cycle <= until; ++i) {
        const AxiAccess& a = log[i];
        if (a.write || a.id != id || read_done[i] == 0 || read_done[i] > until) continue;
        const uint64_t lo = a.addr & ~uint64_t(15);
        spans.push_back({lo, lo + 16ull * a.beats});
      }
      std::sort(spans.begin(), spans.end());
      uint64_t reach = piece.first;
      for (auto& span : spans)
        if (span.first <= reach) reach = std::max(reach, span.second);
      if (reach < piece.first + piece.second) return false;
    }
    return true;
  }

  // cycle of the last beat of the reads that cover the pieces, UINT64_MAX while one is missing
  uint64_t loaded_cycle(size_t from, const Pieces& pieces, unsigned id) {
    const auto& log = env.mem.log();
    read_done.resize(log.size(), 0);
    if (!delivered(from, pieces, id, env.tb.cycle())) return UINT64_MAX;
    uint64_t last = 0;
    for (size_t i = from; i < log.size(); ++i) {
      const AxiAccess& a = log[i];
      const uint64_t lo = a.addr & ~uint64_t(15);
      if (!a.write && a.id == id && overlaps(lo, lo + 16ull * a.beats, pieces) && read_done[i] > 0)
        last = std::max(last, read_done[i] - 1);
    }
    return last;
  }

  // every input beat of a decode job, the combining buffer's included
  uint64_t job_loaded(const Job& job) {
    const uint64_t llr = loaded_cycle(job.put_log, job.input, kLlrRead);
    if (job.comb < 0 || llr == UINT64_MAX) return llr;
    return std::max(llr, loaded_cycle(job.put_log, buffers[job.comb].pieces, kCombRead));
  }

  // cycle of the first burst of the job's result, UINT64_MAX when there is none
  uint64_t result_written(const Job& job) {
    const auto& log = env.mem.log();
    for (size_t i = job.put_log; i < log.size(); ++i) {
      const AxiAccess& a = log[i];
      const uint64_t lo = a.addr & ~uint64_t(15);
      if (a.write && a.id == kResultWrite && overlaps(lo, lo + 16ull * a.beats, job.output)) return a.cycle;
    }
    return UINT64_MAX;
  }

  // Every attempt starts after the last input beat, because the root's first step reads the whole
  // frame, and takes at least its bound, because the bound charges each step the cycles in which
  // it issues. The patterns therefore end no earlier than the last beat plus CYCLES, and start no
  // later than the result's first burst less the bounds of the patterns run.
  void settle_pattern_abort(const Job& job, const Completion& c) {
    const uint64_t edge = job.pattern_edge;
    if (job.comb < 0) {
      const bool inside = c.status == ST_ABORTED && c.attempts > job.regular_attempts;
      counts.pattern_aborted += inside ? 1 : 0;
      note("decode tag %08x: abort aimed at its patterns at cycle %llu, %s with ATTEMPTS %u of %u regular", job.tag,
           (unsigned long long)edge, status_name(c.status).c_str(), c.attempts, job.regular_attempts);
      return;
    }
    if (c.status != ST_OK || !(c.chase & PCP_CPL_CHASE_RAN)) return;
    uint64_t patterns = 0;
    for (size_t a = job.regular_attempts; a < job.attempt_bounds.size(); ++a) patterns += job.attempt_bounds[a];
    const uint64_t written = result_written(job);
    const bool started = written != UINT64_MAX && edge + patterns >= written;
    const bool running = edge + kAbortReach < job.loaded + c.cycles;
    counts.comb_pattern_aborts += started && running ? 1 : 0;
    note("decode tag %08x: combining abort aimed at its patterns at cycle %llu, last input beat %llu, CYCLES %u,"
         " pattern bounds %llu, first result burst %llu: %s", job.tag, (unsigned long long)edge,
         (unsigned long long)job.loaded, c.cycles, (unsigned long long)patterns, (unsigned long long)written,
         started && running ? "inside the patterns" : "not shown inside the patterns");
  }

  // An abort aimed at a list phase reaches the core no later than kAbortReach cycles after its
  // write, the decode starts after the last LLR beat, and an aborted job leaves the core within 16
  // cycles of its abort, so CYCLES cannot pass the write by more than those allowances. The record
  // places the abort in the aimed phase when the decode reached the aimed window and stopped within
  // 16 cycles of the window's end.
  void settle_phase_abort(const Job& job, const Completion& c) {
    static const char* parts[] = {"candidate step", "row copy"};
    const uint64_t latest = job.phase_edge + kAbortReach + 16 - (job.loaded + 1);
    bool shown = false;
    if (c.status == ST_ABORTED) {
      check(c.chase == 0 && c.flags == 0, "decode tag %08x: ABORTED in its first attempt with CHASE %02x FLAGS %x",
            c.tag, c.chase, c.flags);
      check(c.cycles <= latest,
            "decode tag %08x: ABORTED with CYCLES %u, more than %llu after its last LLR beat at %llu and the abort"
            " at %llu", c.tag, c.cycles, (unsigned long long)latest, (unsigned long long)job.loaded,
            (unsigned long long)job.phase_edge);
      shown = c.cycles >= job.window_lo && c.cycles <= job.window_hi + 16 && c.attempts == 1 &&
              c.list_used == job.desc.list_size;
    }
    counts.phase_shown[job.phase_part] += shown ? 1 : 0;
    note("decode tag %08x at L = %u: abort aimed at the %s of decode cycles %llu to %llu, written %llu cycles after"
         " the last LLR beat: %s, ATTEMPTS %u, CYCLES %u%s", c.tag, job.desc.list_size, parts[job.phase_part],
         (unsigned long long)job.window_lo, (unsigned long long)job.window_hi,
         (unsigned long long)(job.phase_edge - job.loaded), status_name(c.status).c_str(), c.attempts, c.cycles,
         shown ? ", inside the phase" : "");
  }

  Expect* expect_of(const Job& job) {
    for (Expect& e : job.decode ? env.dec_expect : env.enc_expect)
      if (e.record.tag == job.tag) return &e;
    return nullptr;
  }

  // bursts against the buffers of their clients
  void check_accesses() {
    enum { rings, masks, inputs, lists, outputs, records, combs, kinds };
    std::vector<std::vector<std::pair<uint64_t, uint64_t>>> regions(kinds);
    for (const auto& ring : ring_regions) regions[rings].push_back(ring);
    for (const auto& ring : record_regions) regions[records].push_back(ring);
    for (auto& piece : comb_regions) regions[combs].push_back({piece.first, piece.first + piece.second});
    for (auto& piece : comb_lists) regions[lists].push_back({piece.first, piece.first + piece.second});
    for (auto& entry : jobs) {
      const Job& job = entry.second;
      for (auto& piece : job.mask) regions[masks].push_back({piece.first, piece.first + piece.second});
      for (auto& piece : job.input) regions[inputs].push_back({piece.first, piece.first + piece.second});
      for (auto& piece : job.lists) regions[lists].push_back({piece.first, piece.first + piece.second});
      if (!job.fields_bad)
        for (auto& piece : job.output) regions[outputs].push_back({piece.first, piece.first + piece.second});
    }
    // rings placed again after a reset may overlap the earlier ones, so each kind's regions are merged
    for (auto& kind : regions) {
      std::sort(kind.begin(), kind.end());
      std::vector<std::pair<uint64_t, uint64_t>> merged;
      for (auto& region : kind)
        if (!merged.empty() && region.first <= merged.back().second)
          merged.back().second = std::max(merged.back().second, region.second);
        else
          merged.push_back(region);
      kind = merged;
    }

    // merged regions do not overlap, so only the last region that starts below the beat's end can hold it
    auto inside = [&](unsigned kind, uint64_t lo, uint64_t hi) {
      const auto& list = regions[kind];
      auto it = std::upper_bound(list.begin(), list.end(), std::make_pair(hi, uint64_t(0)));
      return it != list.begin() && std::prev(it)->second > lo;
    };
    unsigned stray = 0;
    for (const AxiAccess& a : env.mem.log()) {
      int kind = -1;
      if (a.write)
        kind = a.id == kRecordWrite ? records : a.id == kCombWrite ? combs
             : (a.id == kResultWrite || a.id == kEncodeWrite) ? outputs : -1;
      if (!a.write)
        kind = a.id == kDescRead ? rings : (a.id == kDecMaskRead || a.id == kEncMaskRead) ? masks
             : (a.id == kLlrRead || a.id == kPayloadRead) ? inputs : a.id == kCombRead ? combs
             : a.id == kListRead ? lists : -1;
      const uint64_t first = a.addr & ~uint64_t(15);
      for (unsigned beat = 0; beat < a.beats; ++beat) {
        const uint64_t lo = first + 16ull * beat;
        if (kind >= 0 && inside(unsigned(kind), lo, lo + 16)) continue;
        if (++stray <= 4)
          fail("%s id %u at %llx, beat %u of %u at cycle %llu, touches no buffer of that client",
               a.write ? "write" : "read", a.id, (unsigned long long)a.addr, beat, a.beats,
               (unsigned long long)a.cycle);
        break;
      }
    }
    check(stray == 0, "%u bursts outside the buffers of their clients", stray);
  }
};

}  // namespace pcp

#endif
