#include "random_checks.h"

using namespace pcp;

namespace {

// buffers of descriptors that fail validation
constexpr uint64_t kPoisonBase = 0x7'0000'0000ULL;

// cycles for irq_o to follow a record write response or a W1C
constexpr uint64_t kIrqSlack = 16;

constexpr uint16_t kCombProfile = 0x40;
constexpr uint16_t kFaultProfile = 0x1000;

class Traffic : public TrafficChecks {
 public:
  Traffic(const AxiMemConfig& config, uint64_t seed) : TrafficChecks(config, seed) {}

  uint32_t next_tag = 0x52000000;
  uint64_t poison = kPoisonBase;
  uint16_t fresh_profile = kFaultProfile;
  uint32_t ctrl = PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN;
  bool published[2] = {true, true};

  // CAP bit 19: packed decode jobs join the traffic only where it is set
  bool packing = false;
  bool quiet = false;
  uint64_t last_edge = 0;

  // cycles from an aimed abort's call to its write, and the last cycle with a result write request
  uint64_t abort_lag = 8;
  uint64_t result_request = 0;

  // irq_o monitor
  uint64_t last_b0 = 0, last_clear = 0;
  bool any_b0 = false;
  bool clearing = false;
  bool resetting = false;
  bool masked = false;
  bool irq_failed = false;
  uint32_t irq_enable = 0xF;

  void watch_irq() {
    env.tb.on_before_edge([this] {
      Top* top = env.top();
      const uint64_t now = env.tb.cycle();
      if (resetting) return;
      if (top->m_axi_bvalid_i && top->m_axi_bready_o && top->m_axi_bid_i == kRecordWrite) {
        last_b0 = now;
        any_b0 = true;
      }
      if (top->m_axi_awvalid_o && top->m_axi_awid_o == kResultWrite) result_request = now;
      if (top->m_axi_arvalid_o && top->m_axi_arready_i && top->m_axi_arid_o == kListRead && !list_breaks.empty())
        watch_list_read(top->m_axi_araddr_o, top->m_axi_arlen_o + 1u);
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rresp_i != RESP_OKAY) {
        const auto& log = env.mem.log();
        const unsigned id = top->m_axi_rid_i & 15;
        size_t& next = read_next[id];
        while (next < log.size() && (log[next].write || log[next].id != id)) ++next;
        error_beats.push_back({now, next});
      }
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rlast_i) {
        const auto& log = env.mem.log();
        const unsigned id = top->m_axi_rid_i & 15;
        size_t& next = read_next[id];
        while (next < log.size() && (log[next].write || log[next].id != id)) ++next;
        read_done.resize(log.size(), 0);
        if (next < log.size()) read_done[next++] = now + 1;
      }
      if (irq_failed || clearing || masked || !(irq_enable & PCP_IRQ_CPL) || now < kIrqSlack) return;
      const bool set_after_clear = any_b0 && last_b0 > last_clear;
      if (set_after_clear && now >= last_b0 + kIrqSlack && !top->irq_o) {
        fail("cycle %llu: irq_o low %llu cycles after a record write response", (unsigned long long)now,
             (unsigned long long)(now - last_b0));
        irq_failed = true;
      }
      const bool quiet = !any_b0 || last_b0 + kIrqSlack < last_clear;
      if (quiet && last_clear > 0 && now >= last_clear + kIrqSlack && top->irq_o) {
        fail("cycle %llu: irq_o high after IRQ_STATUS was cleared with no record written since",
             (unsigned long long)now);
        irq_failed = true;
      }
    });
  }

  // The second read of the chosen entry is the write-back's, because the load reads each entry
  // once and no other job uses the buffer meanwhile. The entry is broken as that read is accepted,
  // so the memory answers it with the error or the changed bytes.
  void watch_list_read(uint64_t address, unsigned beats) {
    const uint64_t lo = address & ~uint64_t(15);
    for (uint32_t tag : list_breaks) {
      auto found = jobs.find(tag);
      if (found == jobs.end()) continue;
      Job& job = found->second;
      if (job.break_applied || job.break_entry >= lo + 16ull * beats || job.break_entry + kSgBytes <= lo) continue;
      if (++job.break_reads < 2) continue;
      job.break_applied = true;
      switch (job.list_break) {
        case ListBreak::response:
          job.fault_handle = env.mem.add_error(job.break_entry, kSgBytes, job.break_resp, true, false);
          break;
        case ListBreak::zero_length:
          env.mem.wr32(job.break_entry + 8, 0);
          break;
        default:
          env.mem.wr32(job.break_entry + 12, env.mem.rd32(job.break_entry + 12) | 1u);
      }
      ++counts.list_breaks;
    }
  }

  // the irq_o check pauses while the clear is on the port, because it acts before the write returns
  void clear_cpl_cause() {
    clearing = true;
    env.wr(PCP_IRQ_STATUS, PCP_IRQ_CPL);
    last_clear = std::max(env.axil.aw_cycle(), env.axil.w_cycle());
    clearing = false;
  }

  // every job of the old mask completes before the flush, so that all of them have passed their lookup
  void change_mask(const std::pair<uint16_t, uint8_t>& key) {
    const uint64_t end = env.tb.cycle() + 4000000;
    while (profiles[key].users > 0) {
      if (env.tb.cycle() > end) fatal("jobs of profile %u at N=%u did not complete", key.first, 1u << key.second);
      ring_both();
      service(16);
    }
    env.wr(PCP_CMD, PCP_CMD_PROFILE_FLUSH);
    ++counts.flushes;
    ++counts.mask_changes;
  }

  // the profile ID takes the job's mask, flushing the old one when it differs
  void claim_profile(const std::pair<uint16_t, uint8_t>& key, const Code& code) {
    auto found = profiles.find(key);
    if (found != profiles.end() && found->second.frozen != code.frozen) change_mask(key);
    Profile& profile = profiles[key];
    profile.frozen = code.frozen;
    profile.e = code.e;
    profile.puncture = code.puncture;
    ++profile.users;
  }

  uint16_t room(bool decode) {
    Ring& ring = decode ? env.dec : env.enc;
    const uint64_t end = env.tb.cycle() + 4000000;
    for (;;) {
      const uint16_t cons = uint16_t(env.rd_ring(ring, PCP_RING_CONS));
      if (uint16_t(ring.prod - cons) > ring.size())
        fail("%s ring: CONS %u is not within the ring size behind PROD %u", decode ? "decode" : "encode", cons,
             ring.prod);
      if (uint16_t(ring.prod - cons) < ring.size()) return cons;
      if (env.tb.cycle() > end) fatal("no room in the %s ring", decode ? "decode" : "encode");
      ring_both();
      service(8 + pick(0, 40));
    }
  }

  void ring_both() {
    for (bool decode : {true, false})
      if (!published[decode ? 0 : 1]) {
        env.doorbell(decode);
        published[decode ? 0 : 1] = true;
      }
  }

  uint16_t submit(bool decode, Descriptor d, Expect e, Job job) {
    room(decode);
    job.decode = decode;
    job.tag = d.tag;
    job.desc = d;
    job.put_cycle = env.tb.cycle();
    job.put_log = env.mem.log().size();
    e.check_output = e.record.status == ST_OK;
    e.out = job.output;
    Ring& ring = decode ? env.dec : env.enc;
    job.index = env.put(decode, d, e);
    job.entry = env.entry_addr(ring, job.index, kDescBytes);

    // junk in the reserved bytes; with PACK_EN set byte 0x0D is FRAMES
    if (chance(30)) {
      env.mem.wr8(job.entry + 0x0D, uint8_t(rng()));
      env.mem.wr64(job.entry + 0x38, rng());
    }
    if (packing) env.mem.wr8(job.entry + PCP_DESC_FRAMES, d.frames);
    order.push_back(d.tag);
    jobs[d.tag] = job;
    published[decode ? 0 : 1] = false;
    if (!quiet && chance(55)) ring_both();
    return job.index;
  }

  Pieces place(const std::vector<uint8_t>& bytes, size_t length, bool sg, uint64_t* address, Pieces* lists,
               Pieces* list = nullptr) {
    Pieces pieces;
    env.straddle = chance(15);
    *address = env.place(bytes, length, sg, pick(1, 6), &pieces);
    env.straddle = false;
    if (sg) lists->push_back({*address, pieces.size() * kSgBytes});
    if (sg && list) list->push_back(lists->back());
    return pieces;
  }

  // an error response on a few bytes of one piece, for reads, writes or both
  void inject(Job& job, Fault fault, const Pieces& pieces, bool on_read, bool on_write) {
    const auto& piece = pieces[rng() % pieces.size()];
    const uint64_t at = piece.first + rng() % piece.second;
    const uint64_t length = 1 + rng() % std::min<uint64_t>(48, piece.first + piece.second - at);
    const unsigned resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
    job.fault = fault;
    job.fault_lo = at;
    job.fault_hi = at + length;
    job.fault_handle = env.mem.add_error(at, length, resp, on_read, on_write);
    ++counts.faults[int(fault)];
    note("fault %s on tag %08x at %llx, %llu bytes, resp %u", fault_name(fault), job.tag, (unsigned long long)at,
         (unsigned long long)length, resp);
  }

  Mode pick_mode() {
    const unsigned roll = pick(0, 99);
    return roll < 40 ? Mode::single : roll < 72 ? Mode::list : Mode::adaptive;
  }

  // the aimed jobs keep to what the build accepts, so that their patterns run
  Mode accepted_mode() { return build_accepted().list_en ? pick_mode() : Mode::single; }

  size_t result_bytes(const Descriptor& d) {
    return (d.flags & PCP_FLAG_OUT_CODEWORD) ? (1u << d.n_log2) / 8 : (d.k - d.crc_len + 7) / 8;
  }

  // a decode job with its buffers placed; a combining job whose buffer has an earlier job in flight
  // gets its expectation when that job's record has told what the buffer holds
  void put_decode(Job job, Descriptor d, const std::vector<uint8_t>& mask, const std::vector<uint8_t>& input,
                  Fault fault, CombBuffer* buffer) {
    const bool valid = validate(d, true, build_accepted()) == ST_OK;
    job.fields_bad = !valid;
    if (!valid || job.k_differs) fault = Fault::none;
    job.mask_bytes = mask;
    job.input_bytes = input;
    job.frozen = unpack_bits(mask, size_t(1) << d.n_log2);
    job.tag = d.tag;
    job.desc = d;
    job.deferred = buffer && buffer->in_flight > 0;

    Pieces input_list, output_list;
    job.mask = place(mask, mask.size(), false, &d.mask_addr, &job.lists);
    job.input = place(input, input.size(), d.flags & PCP_FLAG_IN_SG, &d.in_addr, &job.lists, &input_list);
    job.output = place({}, result_bytes(d), d.flags & PCP_FLAG_OUT_SG, &d.out_addr, &job.lists, &output_list);
    if (buffer) d.comb_addr = buffer->address;
    job.desc = d;

    Expect e;
    e.record.status = validate(d, true, build_accepted());
    if (!job.deferred) {
      const DecodeJob model =
          decode_job(d, 0, mask, input, buffer ? buffer->expected : std::vector<uint8_t>(), build_accepted());
      if (!model.modelled) fatal("the model does not cover decode tag %08x", d.tag);
      job.comb = buffer ? int(buffer - buffers.data()) : -1;
      set_expect(job, e, model);
    }
    job.comb = buffer ? int(buffer - buffers.data()) : -1;
    if (job.deferred) ++counts.comb_deferred;
    if (valid && !job.k_differs && d.list_size >= 16) {
      Wide& wide = counts.wide[d.list_size == 32 ? 1 : 0];
      ++wide.queued[wide_kind(job)];
      wide.biased += job.biased ? 1 : 0;
      wide.errored += fault != Fault::none ? 1 : 0;
      wide.comb += buffer ? 1 : 0;
    }

    switch (fault) {
      case Fault::none:
        break;
      case Fault::mask:
        inject(job, fault, job.mask, true, false);
        break;
      case Fault::input:
        inject(job, fault, job.input, true, false);
        break;
      case Fault::input_list:
        inject(job, fault, input_list, true, false);
        break;
      case Fault::output:
        inject(job, fault, job.output, false, true);
        break;
      case Fault::output_list:
        inject(job, fault, output_list, true, false);
        break;
      case Fault::comb_read:
        inject(job, fault, buffer->pieces, true, false);
        break;
      case Fault::comb_list:
        inject(job, fault, buffer->lists, true, false);
        break;
      case Fault::comb_writeback_list:
        break_list(job, *buffer);
        break;
      default:
        inject(job, fault, buffer->pieces, false, true);
    }
    ++counts.decode;
    counts.k_differs += job.k_differs ? 1 : 0;
    submit(true, d, e, job);
  }

  // F frames of one short code at L = 1, within the packed limit of N_MAX
  void packed_job_random() {
    Build accepted = build_accepted();
    accepted.pack_decode_en = true;
    const unsigned n = pick(5, 8);
    unsigned frames = pick(2, 32);
    auto padded = [](unsigned count) {
      unsigned p = 1;
      while (p < count) p <<= 1;
      return p;
    };
    while (frames > 2 && (padded(frames) << n) > (1u << accepted.n_max_log2)) frames /= 2;
    Code code = make_code(n);
    const std::pair<uint16_t, uint8_t> key{uint16_t(pick(0, 5)), uint8_t(code.n)};
    claim_profile(key, code);

    const unsigned weight = unsigned(mask_weight(code.frozen));
    Descriptor d;
    d.tag = next_tag++;
    d.n_log2 = uint8_t(code.n);
    d.list_size = 1;
    d.e = uint16_t(code.e);
    d.k = uint16_t(weight);
    d.profile_id = key.first;
    d.comb_addr = rng();
    d.frames = uint8_t(frames - 1);
    fill_crc(d, weight);
    d.flags = uint16_t((code.puncture ? PCP_FLAG_PUNCTURE : 0) | (chance(20) ? PCP_FLAG_OUT_CODEWORD : 0) |
                       (chance(25) ? PCP_FLAG_IN_SG : 0) | (chance(25) ? PCP_FLAG_OUT_SG : 0));
    Job job;
    job.key = key;
    job.mode = Mode::single;
    std::vector<uint8_t> input;
    for (unsigned f = 0; f < frames; ++f) {
      const std::vector<uint8_t> one = frame(code, d, weight, 60, &job);
      input.insert(input.end(), one.begin(), one.end());
    }

    // the frames are checked against the model's packed decode, not one by one
    job.noiseless = false;
    job.payload.clear();
    job.codeword.clear();
    const std::vector<uint8_t> mask = pack_bits(code.frozen);
    job.mask_bytes = mask;
    job.input_bytes = input;
    job.frozen = code.frozen;
    job.mask = place(mask, mask.size(), false, &d.mask_addr, &job.lists);
    job.input = place(input, input.size(), d.flags & PCP_FLAG_IN_SG, &d.in_addr, &job.lists);
    job.output = place({}, decode_out_bytes(d, int(frames)), d.flags & PCP_FLAG_OUT_SG, &d.out_addr, &job.lists);
    job.desc = d;
    const DecodeJob model = decode_job(d, 0, mask, input, {}, accepted, true);
    if (!model.modelled) fatal("the model does not cover packed decode tag %08x", d.tag);
    Expect e;
    set_expect(job, e, model);
    ++counts.decode;
    ++counts.packed;
    counts.packed_frames += frames;
    submit(true, d, e, job);
  }

  // one entry of the combining list fails on the write-back's walk: an error response, a zero
  // length, or the last flag set early so that the list ends before the buffer
  void break_list(Job& job, const CombBuffer& buffer) {
    const unsigned entries = unsigned(buffer.pieces.size());
    const unsigned entry = pick(0, entries - 1);
    const unsigned roll = pick(0, 3);
    job.list_break = roll < 2 ? ListBreak::response
                     : roll == 2 || entry + 1 == entries ? ListBreak::zero_length : ListBreak::early_last;
    job.break_resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
    job.break_entry = buffer.lists.front().first + uint64_t(entry) * kSgBytes;
    job.break_saved = env.mem.bytes(job.break_entry, kSgBytes);
    job.fault = Fault::comb_writeback_list;
    job.fault_lo = job.break_entry;
    job.fault_hi = job.break_entry + kSgBytes;
    list_breaks.push_back(job.tag);
    ++counts.faults[int(Fault::comb_writeback_list)];
    static const char* kinds[] = {"error response", "zero length", "early last flag"};
    note("fault comb write-back list on tag %08x: entry %u of %u at %llx, %s", job.tag, entry, entries,
         (unsigned long long)job.break_entry, kinds[int(job.list_break)]);
  }

  // Part of the Chase jobs take a frame aimed at a passing pattern. Its pattern passes once the
  // regular attempts fail, which the model tells with Chase off, so a few frames are tried and the
  // last one is kept. For a long run of patterns the aim is pattern 2^m - 1, the last one below P
  // that inverts every ranked position it reaches. A list of 16 or 32 corrects the ranked errors
  // alone, so there each trial adds one more error beside them, until the model finds the regular
  // attempts failing and a pattern passing.
  std::vector<uint8_t> chase_input(Job& job, const Descriptor& d, const std::vector<uint8_t>& mask, unsigned n,
                                   unsigned e, bool puncture, const std::vector<uint8_t>& codeword,
                                   const std::vector<uint8_t>& stored, bool late) {
    const unsigned p = unsigned(chase_p(d));
    unsigned top = 1;
    while (top * 2 <= p) top *= 2;
    Descriptor plain = d;
    plain.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
    const bool wide = d.list_size >= 16;
    const unsigned trials = wide ? 8 : (d.list_size << n) >= 8192 ? 3 : 6;
    std::vector<uint8_t> input;
    for (unsigned trial = 0; trial < trials; ++trial) {
      const unsigned j = late || chance(50) ? top - 1 : pick(std::max(1u, p / 2), p - 1);
      input = chase_frame(n, e, puncture, d, codeword, j, wide ? trial : 0);
      if (decode_job(plain, 0, mask, input, stored, build_accepted()).record.flags & PCP_CPL_FLAG_CRC_OK) continue;
      if (!wide || decode_job(d, 0, mask, input, stored, build_accepted()).passing_pattern >= 0) break;
    }
    job.biased = true;
    ++counts.chase_biased;
    return input;
  }

  void decode_job_random(bool may_differ = true, Fault fault = Fault::none, int force_mode = -1, Aim aim = Aim::any,
                         unsigned force_list = 0) {
    Mode mode = force_mode >= 0 ? Mode(force_mode) : aim == Aim::patterns ? accepted_mode() : pick_mode();
    const unsigned list_size = force_list ? force_list : list_size_of(mode);
    Code code = make_code(aim == Aim::patterns ? pick_long_n(list_size)
                          : mode == Mode::single ? 0
                                                 : pick_list_n(list_size));
    while (aim != Aim::any && mask_weight(code.frozen) < 8) code = make_code(code.n);
    std::pair<uint16_t, uint8_t> key{uint16_t(pick(0, 5)), uint8_t(code.n)};
    if (fault == Fault::mask) key.first = fresh_profile++;
    auto found = profiles.find(key);
    if (found != profiles.end() && aim == Aim::any && chance(45)) {
      code.frozen = found->second.frozen;
      code.e = found->second.e;
      code.puncture = found->second.puncture;
      code.ordered = false;
    }
    claim_profile(key, code);

    const unsigned weight = unsigned(mask_weight(code.frozen));
    Descriptor d;
    d.tag = next_tag++;
    d.n_log2 = uint8_t(code.n);
    d.list_size = uint8_t(list_size);
    d.e = uint16_t(code.e);
    d.k = uint16_t(weight);
    d.profile_id = key.first;
    d.comb_addr = rng();
    fill_crc(d, weight, mode == Mode::adaptive || aim != Aim::any);
    if (mode == Mode::adaptive && d.crc_len == 0) mode = Mode::list;
    Job job;
    job.key = key;
    job.mode = mode;
    job.k_differs = fault == Fault::none && may_differ && chance(6) && differing_k(d, weight);
    job.systematic = code.ordered && code.e == (1u << code.n);
    d.flags = uint16_t((code.puncture ? PCP_FLAG_PUNCTURE : 0) | (mode == Mode::adaptive ? PCP_FLAG_ADAPTIVE : 0) |
                       (chance(20) ? PCP_FLAG_OUT_CODEWORD : 0) |
                       (chance(25) || fault == Fault::input_list ? PCP_FLAG_IN_SG : 0) |
                       (chance(25) || fault == Fault::output_list ? PCP_FLAG_OUT_SG : 0));
    Aim chase_aim = aim == Aim::any && (chance(40) || (list_size >= 16 && !wide_reached(4))) ? Aim::pass : aim;
    add_chase(d, list_size, chase_aim);

    // At L of 16 and 32 part of the jobs aimed at a pattern take a noisy frame that fails the
    // regular attempts instead, so that the patterns also run on frames that none of them repairs.
    if (chase_aim == Aim::pass && list_size >= 16 && wide_reached(4) && chance(40)) chase_aim = Aim::fail;

    // a long run of patterns follows a frame aimed at a late pattern, or random bytes
    const std::vector<uint8_t> mask = pack_bits(code.frozen);
    const bool biased = chase_t(d) > 0 && chase_p(d) >= 2 && !job.k_differs &&
                        validate(d, true, build_accepted()) == ST_OK &&
                        (chase_aim == Aim::pass || (aim == Aim::patterns && chance(50)));
    std::vector<uint8_t> input;
    if (biased) {
      job.payload = random_bits(weight - d.crc_len, rng);
      job.codeword = crc_codeword(
          code.frozen, d, encode_codeword(attach_crc(job.payload, d.crc_len, d.crc_poly, d.crc_init), code.frozen));
      input = chase_input(job, d, mask, code.n, code.e, code.puncture, job.codeword, {}, aim == Aim::patterns);
    } else if (aim == Aim::patterns) {
      input.resize(code.e);
      for (auto& byte : input) byte = uint8_t(rng());
    } else if (aim == Aim::retry || (chase_aim == Aim::fail && chase_t(d) > 0)) {
      Descriptor regular = d;
      regular.flags &= uint16_t(~(PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_P_MASK));
      if (aim == Aim::retry) {
        regular.list_size = 1;
        regular.flags &= uint16_t(~PCP_FLAG_ADAPTIVE);
      }
      input = failing_input(job, regular, mask, code, weight);
    } else {
      input = frame(code, d, weight, mode == Mode::single ? 45 : 65, &job);
    }
    put_decode(job, d, mask, input, fault, nullptr);
  }

  // noisy frames until the model fails the CRC of the regular descriptor, keeping the last one tried
  std::vector<uint8_t> failing_input(Job& job, const Descriptor& regular, const std::vector<uint8_t>& mask,
                                     const Code& code, unsigned weight) {
    std::vector<uint8_t> input;
    for (unsigned trial = 0; trial < 24; ++trial) {
      job.payload.clear();
      job.codeword.clear();
      job.noiseless = false;
      input = frame(code, regular, weight, 100, &job);
      if (!(decode_job(regular, 0, mask, input, {}, build_accepted()).record.flags & PCP_CPL_FLAG_CRC_OK)) break;
    }
    return input;
  }

  // software starts a buffer afresh with a new code and payload, or the same code with new
  // contents, and for a job aimed at its patterns with a long code, a CRC, and zeros or random bytes
  void init_buffer(CombBuffer& buffer, unsigned index, bool with_list = false, bool long_frames = false) {
    if (!buffer.coded || with_list || long_frames || chance(50)) {
      buffer.n = long_frames ? pick_long_n(8) : chance(85) ? pick_list_n(8) : pick_n();
      Code code = make_code(buffer.n);
      while (long_frames && mask_weight(code.frozen) < 8) code = make_code(buffer.n);
      const std::pair<uint16_t, uint8_t> key{uint16_t(kCombProfile + index), uint8_t(buffer.n)};
      auto found = profiles.find(key);
      if (found != profiles.end() && found->second.frozen != code.frozen) change_mask(key);
      Profile& profile = profiles[key];
      profile.frozen = code.frozen;
      profile.e = code.e;
      profile.puncture = code.puncture;

      const unsigned weight = unsigned(mask_weight(code.frozen));
      Descriptor& d = buffer.desc;
      d = Descriptor();
      d.n_log2 = uint8_t(buffer.n);
      d.e = uint16_t(code.e);
      d.k = uint16_t(weight);
      d.profile_id = key.first;
      fill_crc(d, weight, long_frames || chance(70));
      d.flags = uint16_t(code.puncture ? PCP_FLAG_PUNCTURE : 0);
      buffer.frozen = code.frozen;
      buffer.systematic = code.ordered && code.e == (1u << code.n);
      buffer.payload = random_bits(weight - d.crc_len, rng);
      buffer.codeword = encode_codeword(attach_crc(buffer.payload, d.crc_len, d.crc_poly, d.crc_init), code.frozen);
      buffer.profile = key.first;
      buffer.sg = with_list || chance(40);
      buffer.pieces.clear();
      buffer.lists.clear();
      buffer.expected.assign(size_t(1) << buffer.n, 0);
      env.straddle = chance(15);
      buffer.address = env.place(buffer.expected, buffer.expected.size(), buffer.sg, pick(2, 6), &buffer.pieces);
      env.straddle = false;
      if (buffer.sg) buffer.lists.push_back({buffer.address, buffer.pieces.size() * kSgBytes});
      comb_lists.insert(comb_lists.end(), buffer.lists.begin(), buffer.lists.end());
      comb_regions.insert(comb_regions.end(), buffer.pieces.begin(), buffer.pieces.end());
      buffer.coded = true;
    }

    // zeros before a first transmission, an earlier reception, or any bytes
    const size_t length = size_t(1) << buffer.n;
    std::vector<uint8_t> contents(length, 0);
    const unsigned kind = long_frames ? (chance(50) ? 0 : 2) : pick(0, 2);
    if (kind == 1) {
      const double rate = double(buffer.desc.k - buffer.desc.crc_len) / buffer.desc.e;
      const std::vector<int8_t> llrs = awgn(buffer.codeword, double(pick(0, 8)) / 2.0 - 1.0, rate, rng());
      for (size_t i = 0; i < length; ++i) contents[i] = uint8_t(llrs[i]);
    } else if (kind == 2) {
      for (auto& byte : contents) byte = uint8_t(rng());
    }
    size_t at = 0;
    for (auto& piece : buffer.pieces) {
      env.mem.write(piece.first, contents.data() + at, piece.second);
      at += piece.second;
    }
    buffer.expected = contents;
    buffer.defined = true;
    buffer.chain = 0;
    ++counts.comb_inits;
  }

  // a retransmission added to a combining buffer; a job with an injected error waits until the
  // buffer has no job in flight, and no job follows it until its record is in. A job aimed at its
  // patterns takes a free buffer afresh and tells whether it was queued.
  bool comb_job_random(Fault fault = Fault::none, Aim aim = Aim::any) {
    unsigned index = pick(0, kCombBuffers - 1);
    for (unsigned other = 0; other < kCombBuffers && aim == Aim::patterns; ++other)
      if (buffers[other].in_flight == 0 && !buffers[other].faulted) index = other;
    const bool list_fault = fault == Fault::comb_list || fault == Fault::comb_writeback_list;
    for (unsigned other = 0; other < kCombBuffers && list_fault; ++other)
      if (buffers[other].in_flight == 0 &&
          (buffers[other].sg || (fault == Fault::comb_writeback_list && buffers[index].in_flight > 0)))
        index = other;
    CombBuffer& buffer = buffers[index];
    const bool fresh = !buffer.coded || !buffer.defined || aim == Aim::patterns || chance(12);
    if (buffer.faulted || buffer.in_flight >= 3 || ((fault != Fault::none || fresh) && buffer.in_flight > 0)) {
      if (aim == Aim::patterns) return false;
      decode_job_random();
      return true;
    }
    if (fresh || (fault == Fault::comb_writeback_list && !buffer.sg))
      init_buffer(buffer, index, fault == Fault::comb_writeback_list, aim == Aim::patterns);
    if (fault == Fault::comb_list && !buffer.sg) fault = Fault::comb_read;

    Mode mode = buffer.n > 12 ? Mode::single : aim == Aim::patterns ? accepted_mode() : pick_mode();
    if (fault == Fault::comb_writeback_list && !build_accepted().list_en) mode = Mode::single;
    if (mode == Mode::adaptive && buffer.desc.crc_len == 0) mode = Mode::list;
    const unsigned list_size = fit_list_size(list_size_of(mode), buffer.n);
    if (list_size == 1 && mode != Mode::single) mode = Mode::single;

    Descriptor d = buffer.desc;
    d.tag = next_tag++;
    d.list_size = uint8_t(list_size);
    d.flags |= uint16_t(PCP_FLAG_COMBINE | (buffer.sg ? PCP_FLAG_COMB_SG : 0) |
                        (mode == Mode::adaptive ? PCP_FLAG_ADAPTIVE : 0) | (chance(20) ? PCP_FLAG_OUT_CODEWORD : 0) |
                        (chance(25) || fault == Fault::input_list ? PCP_FLAG_IN_SG : 0) |
                        (chance(25) || fault == Fault::output_list ? PCP_FLAG_OUT_SG : 0));
    const Aim chase_aim = aim == Aim::any && chance(40) ? Aim::pass : aim;
    add_chase(d, list_size, chase_aim);
    Job job;
    job.mode = mode;
    job.key = {buffer.profile, uint8_t(buffer.n)};
    ++profiles[job.key].users;
    const unsigned weight = d.k;
    job.k_differs = fault == Fault::none && aim == Aim::any && chance(4) && differing_k(d, weight);
    job.payload = buffer.payload;
    job.codeword = buffer.codeword;
    job.systematic = buffer.systematic;

    // a frame aimed at a passing pattern needs the stored values known and zero, so that the sums
    // are the frame's own LLRs
    const std::vector<uint8_t> mask = pack_bits(buffer.frozen);
    const bool zeros = buffer.in_flight == 0 &&
                       std::all_of(buffer.expected.begin(), buffer.expected.end(), [](uint8_t v) { return v == 0; });
    const bool biased = chase_aim != Aim::any && zeros && chase_t(d) > 0 && chase_p(d) >= 2 && !job.k_differs &&
                        fault == Fault::none && validate(d, true, build_accepted()) == ST_OK;
    std::vector<uint8_t> input;
    if (biased) {
      input = chase_input(job, d, mask, buffer.n, d.e, d.flags & PCP_FLAG_PUNCTURE,
                          crc_codeword(buffer.frozen, d, buffer.codeword), buffer.expected, aim == Aim::patterns);
    } else {
      const double rate = double(weight - d.crc_len) / d.e;
      bool clean = false;
      input = transmission(buffer.codeword, d.e, d.flags & PCP_FLAG_PUNCTURE, rate, 70, &clean);
      job.noiseless = clean;
    }
    put_decode(job, d, mask, input, fault, &buffer);

    Job& placed = jobs[order.back()];
    ++buffer.in_flight;
    buffer.faulted += placed.fault != Fault::none ? 1 : 0;
    ++buffer.chain;
    ++counts.comb;
    counts.comb_longest = std::max(counts.comb_longest, buffer.chain);
    return true;
  }

  void encode_job_random(unsigned n = 0, bool may_differ = true, Fault fault = Fault::none) {
    const Code code = make_code(n);
    const unsigned weight = unsigned(mask_weight(code.frozen));
    Descriptor d;
    d.tag = next_tag++;
    d.n_log2 = uint8_t(code.n);
    d.e = uint16_t(code.e);
    d.k = uint16_t(weight);
    fill_crc(d, weight);
    Job job;
    job.k_differs = fault == Fault::none && may_differ && chance(6) && differing_k(d, weight);
    d.flags = uint16_t((code.puncture ? PCP_FLAG_PUNCTURE : 0) |
                       (chance(25) || fault == Fault::input_list ? PCP_FLAG_IN_SG : 0) |
                       (chance(25) || fault == Fault::output_list ? PCP_FLAG_OUT_SG : 0));

    // junk in the decode-only fields
    d.list_size = uint8_t(chance(30) ? rng() : 1);
    d.profile_id = uint16_t(rng());
    d.comb_addr = rng();

    const std::vector<uint8_t> mask = pack_bits(code.frozen);
    const unsigned payload_bits = d.k - d.crc_len;
    std::vector<uint8_t> payload = pack_bits(random_bits(payload_bits, rng));
    if (payload_bits % 8) payload.back() |= uint8_t(rng() << (payload_bits % 8));
    const EncodeJob model = encode_job(d, 0, mask, payload, build_accepted());
    Pieces input_list, output_list;
    job.tag = d.tag;
    job.mask = place(mask, mask.size(), false, &d.mask_addr, &job.lists);
    job.input = place(payload, payload.size(), d.flags & PCP_FLAG_IN_SG, &d.in_addr, &job.lists, &input_list);
    job.output = place({}, (d.e + 7) / 8, d.flags & PCP_FLAG_OUT_SG, &d.out_addr, &job.lists, &output_list);
    if (!job.k_differs) {
      if (fault == Fault::mask) inject(job, fault, job.mask, true, false);
      if (fault == Fault::input) inject(job, fault, job.input, true, false);
      if (fault == Fault::input_list) inject(job, fault, input_list, true, false);
      if (fault == Fault::output) inject(job, fault, job.output, false, true);
      if (fault == Fault::output_list) inject(job, fault, output_list, true, false);
    }

    Expect e;
    e.record = model.record;
    e.output = model.output;
    ++counts.encode;
    counts.k_differs += job.k_differs ? 1 : 0;
    submit(false, d, e, job);
  }

  // a job with an error response on one of its buffers or lists
  void fault_job_random() {
    const unsigned roll = pick(0, 99);
    if (roll < 35 && build_accepted().combine_en) {
      static const Fault kinds[] = {Fault::input,      Fault::output,     Fault::comb_read,
                                    Fault::comb_list,  Fault::comb_write, Fault::comb_write,
                                    Fault::comb_writeback_list, Fault::comb_writeback_list};
      comb_job_random(kinds[pick(0, 7)]);
    } else if (roll < 70) {
      static const Fault kinds[] = {Fault::mask, Fault::input, Fault::input_list, Fault::output, Fault::output_list};
      decode_job_random(false, kinds[pick(0, 4)]);
    } else {
      static const Fault kinds[] = {Fault::mask, Fault::input, Fault::input_list, Fault::output, Fault::output_list};
      encode_job_random(0, false, kinds[pick(0, 4)]);
    }
  }
  // descriptor that fails validation
  void bad_job_random() {
    const bool decode = chance(60);
    const Build accepted = build_accepted();
    const bool want_unsupported = decode && (!accepted.list_en || !accepted.combine_en) && chance(40);
    auto missing_feature = [&] {
      if (accepted.list_en) return 10u;
      if (accepted.combine_en) return pick(8, 9);
      return pick(8, 10);
    };
    Descriptor d;
    uint8_t status = ST_OK;
    while (status == ST_OK || (want_unsupported && status != ST_UNSUPPORTED)) {
      const unsigned n = pick(5, 15);
      d = Descriptor();
      d.n_log2 = uint8_t(n);
      d.list_size = 1;
      d.e = uint16_t(pick(1u << (n - 1), 1u << n));
      d.k = uint16_t(pick(2, d.e));
      d.crc_len = uint8_t(pick(0, std::min(24u, d.k - 1u)));
      d.crc_poly = pick_poly(d.crc_len);
      d.crc_init = pick_init(d.crc_len);
      d.profile_id = uint16_t(pick(0, 5));
      const unsigned faults = want_unsupported ? 1 : pick(1, 2);
      for (unsigned f = 0; f < faults; ++f) {
        switch (want_unsupported ? missing_feature() : pick(0, 15)) {
          case 0:
            d.n_log2 = uint8_t(chance(50) ? pick(0, 4) : pick(16, 255));
            break;
          case 1:
            d.k = 0;
            break;
          case 2:
            d.k = uint16_t(pick((1u << n) + 1, 65535));
            break;
          case 3:
            d.e = uint16_t(d.k > 1 ? pick(0, d.k - 1u) : 0);
            break;
          case 4:
            d.e = uint16_t(pick((1u << n) + 1, 65535));
            break;
          case 5:
            d.crc_len = uint8_t(pick(25, 255));
            break;
          case 6:
            d.crc_len = uint8_t(std::min<unsigned>(d.k, 24));
            break;
          case 7: {
            static const uint8_t sizes[] = {0, 3, 5, 6, 7, 9, 24, 33, 64, 255};
            d.list_size = sizes[pick(0, 9)];
            break;
          }
          case 8:
            d.list_size = uint8_t(1u << pick(1, 5));
            break;
          case 9:
            d.flags |= PCP_FLAG_ADAPTIVE;
            if (chance(50)) d.list_size = uint8_t(1u << pick(1, 5));
            break;
          case 10:
            d.flags |= PCP_FLAG_COMBINE | (chance(50) ? PCP_FLAG_COMB_SG : 0);
            break;
          case 11:
            d.flags |= uint16_t(1u << pick(7, 15));
            break;
          case 12:
            d.flags |= uint16_t(chance(50) ? PCP_FLAG_OUT_CODEWORD : PCP_FLAG_COMB_SG);
            break;
          case 14: {
            // a Chase field past its limit: T of 7, no CRC, P above 2^T or T above E
            const unsigned t = pick(1, 6);
            switch (pick(0, 3)) {
              case 0:
                d.flags |= chase_flags(7, int(pick(1, 64)));
                break;
              case 1:
                d.crc_len = 0;
                d.flags |= chase_flags(int(t), 1);
                break;
              case 2:
                d.flags |= chase_flags(int(std::min(t, 5u)), int(pick((1u << std::min(t, 5u)) + 1, 64)));
                break;
              default:
                d.k = uint16_t(pick(2, std::max(2u, t - 1)));
                d.e = uint16_t(std::max(2u, t - 1));
                d.crc_len = 1;
                d.flags |= chase_flags(int(std::max(3u, t)), 1);
            }
            break;
          }
          case 15: {
            // L of 16 or 32 on a code past N = 4,096 or L·N = N_MAX, as L = 32 at N = 2,048
            const unsigned log2 = pick(4, 5);
            const unsigned lowest = unsigned(std::min(12, accepted.n_max_log2 - int(log2))) + 1;
            d.list_size = uint8_t(1u << log2);
            d.n_log2 = uint8_t(std::max(unsigned(d.n_log2), pick(lowest, unsigned(accepted.n_max_log2))));
            if (chance(30)) d.flags |= PCP_FLAG_ADAPTIVE;
            break;
          }
          default:
            d.flags |= uint16_t(PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG | PCP_FLAG_PUNCTURE);
        }
      }
      status = validate(d, decode, accepted);
    }
    d.tag = next_tag++;
    d.mask_addr = poison + pick(0, 0xFFF);
    d.in_addr = poison + 0x1000 + pick(0, 0xFFF);
    d.out_addr = poison + 0x2000 + pick(0, 0xFFF);
    d.comb_addr = poison + 0x3000 + pick(0, 0xFFF);
    poison += 0x4000;

    Expect e;
    e.record.status = status;
    Job job;
    job.fields_bad = true;
    job.output.push_back({d.out_addr, 16});
    counts.invalid += status == ST_INVALID ? 1 : 0;
    if (decode && (d.list_size == 16 || d.list_size == 32)) {
      Wide& wide = counts.wide[d.list_size == 32 ? 1 : 0];
      Descriptor single = d;
      single.list_size = 1;
      single.flags &= uint16_t(~PCP_FLAG_ADAPTIVE);
      ++wide.invalid;
      wide.rule += validate(single, true, accepted) == ST_OK ? 1 : 0;
    }
    submit(decode, d, e, job);
  }

  // An abort aimed at the job just queued when it has failed or will fail: a read fault shortly
  // before or after its error response or well after it, a write fault or a descriptor that fails
  // validation at a random time after the fetch.
  void abort_failed() {
    const uint32_t tag = order.back();
    const Job& job = jobs[tag];
    if (job.fault == Fault::none && !job.fields_bad) return;
    const bool decode = job.decode;
    const uint16_t index = job.index;
    Ring& ring = decode ? env.dec : env.enc;
    ring_both();
    const uint64_t end = env.tb.cycle() + 400000;
    const unsigned roll = pick(0, 99);
    if (read_fault(job.fault) && roll < 70) {
      // right after the failed transfer has drained, or well after it with the record held back by
      // a clear CPL_EN, so that the abort still finds the job in flight
      const bool hold = roll < 45;
      if (hold) env.wr(PCP_CTRL, ctrl & ~uint32_t(PCP_CTRL_CPL_EN));
      const uint64_t wait_end = env.tb.cycle() + (hold ? 40000 : 400000);
      while (env.tb.cycle() < wait_end && !job.done && drained_cycle(job, error_cycle(job)) == UINT64_MAX)
        service(pick(1, 24));
      service(hold ? pick(unsigned(kErrorBound) + 8, 2000) : pick(1, 40));
      abort_index(decode, index);
      if (hold) {
        service(pick(1, 300));
        env.wr(PCP_CTRL, ctrl);
      }
      return;
    }
    if (read_fault(job.fault) && roll < 85) {
      while (env.tb.cycle() < end && !job.done && error_cycle(job) == UINT64_MAX) service(pick(1, 24));
      service(chance(50) ? pick(1, 40) : pick(1, 768));
    } else {
      while (env.tb.cycle() < end && !job.done && int16_t(env.rd_ring(ring, PCP_RING_CONS) - index) <= 0)
        service(pick(1, 30));
      service(pick(1, 600));
    }
    abort_index(decode, index);
  }

  // Every stream has a write-back list fault that reaches its record. A job aborted by the random
  // aborts before its write-back never breaks its list, and a busy buffer turns the attempt into a
  // plain decode, so up to eight are tried. A build without lists gets an L = 1 job for it.
  void writeback_list_fault() {
    const uint64_t end = env.tb.cycle() + 8000000;
    auto idle = [this] {
      for (const CombBuffer& buffer : buffers)
        if (buffer.in_flight == 0) return true;
      return false;
    };
    for (unsigned attempt = 0; attempt < 8 && counts.list_breaks_seen == 0; ++attempt) {
      ring_both();
      while (!idle()) {
        if (env.tb.cycle() > end) fatal("no combining buffer became free for a write-back list fault");
        service(32);
      }
      comb_job_random(Fault::comb_writeback_list);
      const Job& job = jobs[order.back()];
      ring_both();
      while (!job.done) {
        if (env.tb.cycle() > end) fatal("decode tag %08x with a write-back list fault did not complete", job.tag);
        service(32);
      }
    }
  }

  // abort soon after the fetch
  void abort_soon(bool decode, uint16_t index) {
    Ring& ring = decode ? env.dec : env.enc;
    ring_both();
    const uint64_t end = env.tb.cycle() + pick(0, 3000);
    while (env.tb.cycle() < end && int16_t(env.rd_ring(ring, PCP_RING_CONS) - index) <= 0) service(pick(1, 30));
    service(chance(30) ? pick(1, 400) : pick(1, 12));
    abort_index(decode, index);
  }

  // long encode jobs queue for their mask reads, so the abort can find one that has not read its mask
  void encode_burst() {
    std::vector<uint16_t> indices;
    const unsigned count = pick(3, 8);
    for (unsigned i = 0; i < count; ++i) {
      encode_job_random(pick(11, 15));
      indices.push_back(jobs[order.back()].index);
    }
    abort_soon(false, indices[pick(count / 2, count - 1)]);
  }

  // a job whose input reads are held back by the memory, so it must end ABORTED
  void abort_held(bool decode) {
    const uint64_t end = env.tb.cycle() + 4000000;
    lag_until = 0;
    ring_both();
    while (!(decode ? env.dec_expect : env.enc_expect).empty()) {
      if (env.tb.cycle() > end) fatal("%s jobs did not complete", decode ? "decode" : "encode");
      service(32);
    }

    // the hold comes after any wait for the jobs of an old mask, which need their own reads
    quiet = true;
    if (decode)
      decode_job_random(false, Fault::none, int(Mode::single));
    else
      encode_job_random(0, false);
    quiet = false;
    env.mem.hold_reads(1u << (decode ? kLlrRead : kEncMaskRead));
    const Job& job = jobs[order.back()];
    Ring& ring = decode ? env.dec : env.enc;
    ring_both();
    while (int16_t(env.rd_ring(ring, PCP_RING_CONS) - job.index) <= 0) {
      if (env.tb.cycle() > end) fatal("%s tag %08x was not fetched", decode ? "decode" : "encode", job.tag);
      service(pick(1, 30));
    }
    service(chance(30) ? pick(1, 400) : pick(1, 12));
    abort_index(decode, job.index);
    check(job.abort_strict, "%s tag %08x: the abort with its reads held did not find it fetched and unread",
          decode ? "decode" : "encode", job.tag);
    service(pick(1, 200));
    env.mem.hold_reads(0);
  }

  // An abort aimed at the patterns of a Chase job that has the decoder to itself: at its last input
  // beat plus the bounds of its regular attempts and part of those of its patterns. A job without
  // COMBINE must then end ABORTED, and a combining job, whose load has ended, with its own status.
  void abort_in_patterns(bool combining) {
    const uint64_t end = env.tb.cycle() + 4000000;
    lag_until = 0;
    ring_both();
    while (!env.dec_expect.empty()) {
      if (env.tb.cycle() > end) fatal("decode jobs did not complete before an abort aimed at patterns");
      service(32);
    }
    quiet = true;
    bool queued = true;
    if (combining)
      queued = comb_job_random(Fault::none, Aim::patterns);
    else
      decode_job_random(false, Fault::none, -1, Aim::patterns);
    quiet = false;
    ring_both();
    if (!queued) return;
    Job& job = jobs[order.back()];
    if (job.fields_bad || job.model_attempts <= job.regular_attempts) {
      note("decode tag %08x: no pattern runs in the model, so no abort is aimed at one", job.tag);
      return;
    }

    uint64_t loaded = UINT64_MAX;
    while ((loaded = job_loaded(job)) == UINT64_MAX) {
      if (env.tb.cycle() > end) fatal("decode tag %08x did not load its inputs", job.tag);
      if (job.done) return;
      service(pick(1, 4));
    }
    uint64_t regular = 0, patterns = 0;
    for (size_t a = 0; a < job.attempt_bounds.size(); ++a)
      (a < job.regular_attempts ? regular : patterns) += job.attempt_bounds[a];
    const uint64_t at = loaded + regular + patterns * pick(35, 80) / 100;
    if (env.tb.cycle() < at) env.tb.step(unsigned(at - env.tb.cycle()));
    if (job.done) return;
    job.loaded = loaded;
    abort_index(true, job.index);
    job.pattern_edge = last_edge;
    ++counts.pattern_aims[combining ? 1 : 0];
  }

  // every stream aims aborts at the patterns of jobs without and with COMBINE until one lands in
  // each, which a record shows only once the job is over
  void pattern_aborts(unsigned tries) {
    for (bool combining : {false, true}) {
      if (combining && !build_accepted().combine_en) continue;
      const unsigned& landed = combining ? counts.comb_pattern_aborts : counts.pattern_aborted;
      const unsigned before = landed;
      for (unsigned attempt = 0; attempt < tries && landed == before; ++attempt) {
        abort_in_patterns(combining);
        const uint64_t end = env.tb.cycle() + 4000000;
        while (!env.dec_expect.empty()) {
          if (env.tb.cycle() > end) fatal("decode jobs did not complete after an abort aimed at patterns");
          service(32);
        }
      }
    }
  }

  // Every stream completes a list job at L = 16 and one at L = 32, an adaptive job that retries at
  // Lmax of 16 or 32, a Chase job at L or Lmax of 16 or 32 that runs its patterns and one whose
  // frame was aimed at a passing pattern that passes, and an adaptive job that retries at each Lmax.
  // The random draw reaches most of them, and each one still missing gets up to four jobs, one at a
  // time.
  bool wide_reached(unsigned want) {
    switch (want) {
      case 0:
        return counts.list_ok[4] > 0;
      case 1:
        return counts.list_ok[5] > 0;
      case 2:
        return counts.wide[0].retries + counts.wide[1].retries > 0;
      case 3:
        return counts.wide[0].chase_ran + counts.wide[1].chase_ran > 0;
      case 4:
        return counts.wide[0].biased_passed + counts.wide[1].biased_passed > 0;
      default:
        return counts.lmax_retries[want - 4] > 0;
    }
  }

  void wide_jobs() {
    lag_until = 0;
    partial = 0;
    until_full = false;
    for (unsigned want = 0; want < 10; ++want) {
      for (unsigned attempt = 0; attempt < 4 && !wide_reached(want); ++attempt) {
        const unsigned list_size = want == 0   ? 16
                                   : want == 1 ? 32
                                   : want >= 5 ? 1u << (want - 4)
                                               : 16u << pick(0, 1);
        const bool adaptive = want == 2 || want >= 5 || (want >= 3 && chance(50));
        const Aim aim = want == 2 || want >= 5 ? Aim::retry : want == 3 ? Aim::fail : want == 4 ? Aim::pass : Aim::any;
        decode_job_random(false, Fault::none, int(adaptive ? Mode::adaptive : Mode::list), aim, list_size);
        ++counts.wide_added;
        const Job& job = jobs[order.back()];
        ring_both();
        const uint64_t end = env.tb.cycle() + 4000000;
        while (!job.done) {
          if (env.tb.cycle() > end) fatal("decode tag %08x at L = %u did not complete", job.tag, list_size);
          service(32);
        }
      }
    }
  }

  // the decode ring empties, so that the next job has the decoder to itself
  void drain_decode(const char* what) {
    const uint64_t end = env.tb.cycle() + 4000000;
    lag_until = 0;
    ring_both();
    while (!env.dec_expect.empty()) {
      if (env.tb.cycle() > end) fatal("decode jobs did not complete %s", what);
      service(32);
    }
  }

  // An abort aimed at a list phase of an L = 16 or 32 job without COMBINE that has the decoder to
  // itself: a candidate step, or a row copy, that ends at least 32 cycles before the attempt does.
  // The phases come from the model's records, and the abort is written at the window's decode
  // cycle after the last LLR beat and kDecodeStart.
  void abort_in_list_phase(PhasePart part) {
    drain_decode("before an abort aimed at a list phase");
    quiet = true;
    decode_job_random(false, Fault::none, int(Mode::list), Aim::phase, 16u << pick(0, 1));
    quiet = false;
    ring_both();
    Job& job = jobs[order.back()];
    const Expect* e = expect_of(job);
    if (job.fields_bad || !e || e->record.status != ST_OK || job.attempt_bounds.empty()) {
      note("decode tag %08x: no list decode runs in the model, so no abort is aimed at a list phase", job.tag);
      return;
    }
    const std::vector<uint8_t> records = compile_profile(job.frozen);
    PhaseWalk walk(records, build().lanes, job.desc.list_size);
    const bool walked = walk.run(job.desc.n_log2);
    if (!check(walked && walk.cycles == job.attempt_bounds[0],
               "decode tag %08x: the list charges over the compiled records give %llu cycles, the model's bound %llu",
               job.tag, (unsigned long long)walk.cycles, (unsigned long long)job.attempt_bounds[0]))
      return;
    std::vector<std::pair<uint64_t, uint64_t>> windows;
    for (const ListPhase& phase : walk.phases) {
      if (part == phase_copy) windows.push_back({phase.copy_at(), phase.end() - 1});
      for (unsigned t = 0; part == phase_step && t < phase.steps; ++t)
        windows.push_back({phase.step_at(t), phase.step_at(t) + phase.cand - 1});
    }
    windows.erase(std::remove_if(windows.begin(), windows.end(),
                                 [&](const std::pair<uint64_t, uint64_t>& w) { return w.second + 32 > walk.cycles; }),
                  windows.end());
    if (windows.empty()) {
      note("decode tag %08x: no %s ends 32 cycles before the attempt's %llu", job.tag,
           part == phase_copy ? "row copy" : "candidate step", (unsigned long long)walk.cycles);
      return;
    }
    const auto window = windows[rng() % windows.size()];
    const uint64_t offset = pick(unsigned(window.first), unsigned(window.second));

    const uint64_t end = env.tb.cycle() + 4000000;
    uint64_t loaded = UINT64_MAX;
    while ((loaded = job_loaded(job)) == UINT64_MAX) {
      if (env.tb.cycle() > end) fatal("decode tag %08x did not load its inputs", job.tag);
      if (job.done) return;
      env.tb.step(1);
    }
    const uint64_t at = loaded + kDecodeStart + offset;
    if (env.tb.cycle() + abort_lag < at) env.tb.step(unsigned(at - abort_lag - env.tb.cycle()));
    if (job.done) return;
    const uint64_t called = env.tb.cycle();
    env.axil.random_delays = false;
    abort_index(true, job.index);
    env.axil.random_delays = true;
    abort_lag = last_edge - called;
    job.loaded = loaded;
    job.phase_part = part;
    job.phase_edge = last_edge;
    job.window_lo = window.first;
    job.window_hi = window.second;
    ++counts.phase_aims[part];
  }

  // An abort written while the job's result write request waits at the port, every AW being held,
  // so its write-back has begun and it must end OK. Its OK record is then timed against the abort.
  void abort_late() {
    drain_decode("before a late abort");
    quiet = true;
    decode_job_random(false, Fault::none, int(accepted_mode()));
    quiet = false;
    ring_both();
    Job& job = jobs[order.back()];
    const Expect* e = expect_of(job);
    if (job.fields_bad || !e || e->record.status != ST_OK) {
      note("decode tag %08x: not OK in the model, so no late abort is aimed at it", job.tag);
      return;
    }
    const uint64_t end = env.tb.cycle() + 4000000;
    while (job_loaded(job) == UINT64_MAX) {
      if (env.tb.cycle() > end) fatal("decode tag %08x did not load its inputs", job.tag);
      if (job.done) return;
      service(pick(1, 8));
    }
    AxiMemConfig& config = env.mem.config();
    const unsigned aw_ready = config.aw_ready_pct;
    const uint64_t since = env.tb.cycle();
    config.aw_ready_pct = 0;
    while (result_request < since && env.tb.cycle() < end) env.tb.step(1);
    const uint64_t requested = result_request;
    if (requested >= since) {
      env.tb.step(pick(0, 20));
      abort_index(true, job.index);
      job.late = true;
      ++counts.late_aims;
      note("decode tag %08x: abort at cycle %llu, after its result write request at %llu", job.tag,
           (unsigned long long)last_edge, (unsigned long long)requested);
    }
    config.aw_ready_pct = aw_ready;
  }

  // an aimed abort in place of a draw, tried once more while it has not reached its outcome
  bool aim_reached(unsigned aim) {
    return aim < phase_parts ? counts.phase_shown[aim] > 0 : counts.late_ok > 0 && counts.either_timed > 0;
  }

  void aimed_abort(unsigned aim) {
    for (unsigned attempt = 0; attempt < 2 && !aim_reached(aim); ++attempt) {
      if (aim < phase_parts)
        abort_in_list_phase(PhasePart(aim));
      else
        abort_late();
      drain_decode("after an aimed abort");
    }
  }

  // abort at a random time
  void abort_random() {
    const bool decode = chance(60);
    Ring& ring = decode ? env.dec : env.enc;
    std::vector<uint32_t> open, closed;
    for (uint32_t tag : order) {
      const Job& job = jobs[tag];
      if (job.decode != decode || job.lost) continue;
      (job.done ? closed : open).push_back(tag);
    }
    uint16_t index = uint16_t(ring.prod + pick(0, 3));
    const unsigned roll = pick(0, 99);
    if (roll < 70 && !open.empty())
      index = jobs[open[rng() % open.size()]].index;
    else if (roll < 85 && !closed.empty())
      index = jobs[closed[closed.size() - 1 - rng() % std::min<size_t>(closed.size(), 8)]].index;
    abort_index(decode, index);
  }

  // abort outcome
  void abort_index(bool decode, uint16_t index) {
    Ring& ring = decode ? env.dec : env.enc;
    Job* target = nullptr;
    for (uint32_t tag : order)
      if (jobs[tag].decode == decode && jobs[tag].index == index) target = &jobs[tag];
    if (target && (target->done || target->lost)) target = nullptr;

    // a job whose descriptor read fails is aborted only while its ring is halted, in ring_fault
    if (target && target->ring_fault) return;

    const uint16_t cons = uint16_t(env.rd_ring(ring, PCP_RING_CONS));
    env.wr(decode ? PCP_DEC_ABORT : PCP_ENC_ABORT, index);
    const uint64_t edge = std::max(env.axil.aw_cycle(), env.axil.w_cycle()) + 1;
    last_edge = edge;
    env.tb.step(3);
    ++counts.aborts;
    if (!target) {
      ++counts.abort_no_effect;
      return;
    }

    const auto& log = env.mem.log();
    const bool fetched = uint16_t(cons - index) >= 1 && uint16_t(cons - index) < 0x8000;
    bool maybe_fetched = fetched;
    for (size_t i = target->put_log; i < log.size() && log[i].cycle <= edge && !maybe_fetched; ++i)
      maybe_fetched = !log[i].write && log[i].id == kDescRead && log[i].addr <= target->entry &&
                      target->entry < (log[i].addr & ~uint64_t(15)) + 16ull * log[i].beats;

    // whether a read fault's error came first is known only once the job's record is read
    if (target->fault != Fault::none && maybe_fetched) {
      target->fault_aborts.push_back({edge, fetched});
      ++counts.faulted_aborts;
      if (read_fault(target->fault)) {
        note("abort %s index %u tag %08x with a %s fault at cycle %llu: cons %u, fetched %d",
             decode ? "decode" : "encode", index, target->tag, fault_name(target->fault), (unsigned long long)edge,
             cons, int(fetched));
        return;
      }
    }
    bool output_started = false;
    for (size_t i = target->put_log; i < log.size() && log[i].cycle <= edge; ++i) {
      const uint64_t lo = log[i].addr & ~uint64_t(15);
      output_started = output_started || (log[i].write && log[i].id != kRecordWrite && log[i].id != kCombWrite &&
                                          overlaps(lo, lo + 16ull * log[i].beats, target->output));
    }

    // The write-back of the sums begins after the last beat of both reads. A combining job queued
    // behind another job on its buffer shares its bursts' addresses with that job, so it accepts
    // either outcome; for any other the buffer's bursts after its descriptor was written are its own.
    const bool combining = target->comb >= 0 && !target->fields_bad;
    const bool unresolved = combining && target->deferred;
    const size_t from = target->put_log;
    bool sums_started = false;
    if (combining) {
      const Pieces& pieces = buffers[target->comb].pieces;
      for (size_t i = from; i < log.size() && log[i].cycle <= edge; ++i) {
        const uint64_t lo = log[i].addr & ~uint64_t(15);
        sums_started = sums_started ||
                       (log[i].write && log[i].id == kCombWrite && overlaps(lo, lo + 16ull * log[i].beats, pieces));
      }
    }

    // a combining job timed after its load can no longer be aborted
    const bool after_load = combining && target->loaded && edge >= target->loaded + kWritebackStart;

    enum { none, either, strict } effect = none;
    if (!maybe_fetched || target->fields_bad || output_started) {
      effect = none;
    } else if (combining && unresolved) {
      effect = either;
    } else if (sums_started || after_load) {
      effect = none;
    } else if (!fetched || target->k_differs) {
      effect = either;
    } else {
      // the decoder needs every LLR and the encoder the whole mask before write-back can begin
      bool inputs_read = decode ? delivered(target->put_log, target->input, kLlrRead, edge + 2)
                                : delivered(target->put_log, target->mask, kEncMaskRead, edge + 2);
      if (combining) inputs_read = inputs_read && delivered(from, buffers[target->comb].pieces, kCombRead, edge + 2);
      effect = inputs_read ? either : strict;
      if (effect == either && decode && !combining) target->either_edges.push_back(edge);
    }
    note("abort %s index %u tag %08x at cycle %llu: cons %u, fetched %d, output started %d, combining %d%s, sums"
         " started %d, effect %d", decode ? "decode" : "encode", index, target->tag, (unsigned long long)edge, cons,
         int(fetched), int(output_started), int(combining), unresolved ? " behind another" : "", int(sums_started),
         int(effect));
    if (effect == none) {
      if (output_started || sums_started || after_load)
        ++counts.abort_late;
      else if (fetched && target->fields_bad)
        ++counts.abort_failed;
      else
        ++counts.abort_no_effect;
      return;
    }
    Expect* e = expect_of(*target);
    if (!e) return;
    if (effect == strict || target->abort_strict) {
      target->abort_strict = true;
      target->abort_either = false;
      e->record = Completion();
      e->record.tag = target->tag;
      e->record.type = decode ? 0 : 1;
      e->record.ring_index = index;
      e->record.status = ST_ABORTED;
      e->check_output = false;
      e->status_either_ok_or_aborted = false;
      ++counts.abort_strict;
    } else {
      target->abort_either = true;
      e->status_either_ok_or_aborted = true;
      ++counts.abort_either;
    }
  }

  void drain_all(const char* what) {
    ring_both();
    lag_until = 0;
    partial = 0;
    until_full = false;
    const uint64_t end = env.tb.cycle() + 8000000;
    while (env.pending()) {
      if (env.tb.cycle() > end) {
        std::string waiting;
        for (const auto* queue : {&env.dec_expect, &env.enc_expect})
          for (const Expect& e : *queue)
            waiting += " " + std::string(e.decode ? "decode" : "encode") + "/" + std::to_string(e.index);
        fatal("%s: records missing after 8000000 cycles (CPL_PROD %u, DEC_CONS %u, ENC_CONS %u, STATUS 0x%x):%s",
              what, env.rd_ring(env.cpl, PCP_RING_PROD), env.rd_ring(env.dec, PCP_RING_CONS),
              env.rd_ring(env.enc, PCP_RING_CONS), env.rd(PCP_STATUS), waiting.c_str());
      }
      service(32);
    }
  }

  // failed descriptor read, then recovery by clearing and setting the enable bit
  void ring_fault() {
    const bool decode = chance(60);
    lag_until = 0;
    quiet = true;
    if (decode)
      decode_job_random(false);
    else
      encode_job_random(0, false);
    quiet = false;
    Job& job = jobs[order.back()];
    job.ring_fault = true;
    const uint64_t at = job.entry + pick(0, 63);
    const int handle = env.mem.add_error(at, 1, chance(50) ? RESP_SLVERR : RESP_DECERR, true, false);
    const uint32_t halt = decode ? PCP_STATUS_DEC_HALT : PCP_STATUS_ENC_HALT;
    const uint32_t cause = decode ? PCP_IRQ_DEC_RING_ERR : PCP_IRQ_ENC_RING_ERR;
    const uint32_t enable = decode ? PCP_CTRL_DEC_EN : PCP_CTRL_ENC_EN;
    const Ring& ring = decode ? env.dec : env.enc;
    masked = true;
    ring_both();
    const uint64_t end = env.tb.cycle() + 4000000;
    while (!(env.rd(PCP_STATUS) & halt)) {
      if (env.tb.cycle() > end) fatal("%s ring not halted on a failed read of index %u", decode ? "decode" : "encode", job.index);
      service(pick(4, 40));
    }
    PCP_CHECK_EQ(env.rd_ring(ring, PCP_RING_CONS), job.index, "CONS of a ring halted on a failed descriptor read");
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & cause, cause, "ring error cause of a halted ring");
    service(pick(50, 800));

    // the failed entry is not in flight, so an abort naming it has no effect and the job later
    // completes with its own status
    if (chance(70)) {
      env.wr(decode ? PCP_DEC_ABORT : PCP_ENC_ABORT, job.index);
      ++counts.aborts;
      ++counts.halted_aborts;
      service(pick(1, 200));
    }
    PCP_CHECK_EQ(env.rd_ring(ring, PCP_RING_CONS), job.index, "CONS while its ring stays halted");
    env.mem.remove_error(handle);
    env.wr(PCP_CTRL, ctrl & ~enable);
    PCP_CHECK_EQ(env.rd(PCP_STATUS) & halt, 0, "HALT after the ring's enable bit was cleared");
    env.wr(PCP_IRQ_STATUS, cause);
    env.wr(PCP_CTRL, ctrl);
    env.tb.step(kIrqSlack);
    masked = false;
    ++counts.ring_faults;
  }

  // failed record writes, then recovery by clearing and setting CPL_EN
  void record_fault() {
    lag_until = 0;
    queue_some(false);
    masked = true;
    const uint64_t lo = env.cpl.base;
    const int handle = env.mem.add_error(lo, uint64_t(env.cpl.size()) * kCplBytes,
                                         chance(50) ? RESP_SLVERR : RESP_DECERR, false, true);
    const uint64_t end = env.tb.cycle() + 4000000;
    while (!(env.rd(PCP_STATUS) & PCP_STATUS_CPL_HALT)) {
      if (env.tb.cycle() > end) fatal("completion ring not halted on a failed record write");
      service(pick(4, 40));
    }
    while (env.mem.wr_outstanding(kRecordWrite) > 0) {
      if (env.tb.cycle() > end) fatal("record writes outstanding after the completion ring halted");
      env.tb.step(4);
    }
    const uint16_t prod = uint16_t(env.rd_ring(env.cpl, PCP_RING_PROD));
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS) & PCP_IRQ_CPL_RING_ERR, PCP_IRQ_CPL_RING_ERR,
                 "CPL_RING_ERR of a failed record write");
    consume(0xFFFF);
    service(pick(50, 800));
    PCP_CHECK_EQ(env.rd_ring(env.cpl, PCP_RING_PROD), prod, "CPL_PROD while the completion ring stays halted");
    env.mem.remove_error(handle);
    env.wr(PCP_CTRL, ctrl & ~uint32_t(PCP_CTRL_CPL_EN));
    PCP_CHECK_EQ(env.rd(PCP_STATUS) & PCP_STATUS_CPL_HALT, 0, "CPL_HALT after CPL_EN was cleared");
    env.wr(PCP_IRQ_STATUS, PCP_IRQ_CPL_RING_ERR);
    clear_cpl_cause();
    env.wr(PCP_CTRL, ctrl);
    env.tb.step(kIrqSlack);
    masked = false;
    ++counts.record_faults;
  }

  // STOP ends the fetch; at IDLE every fetched job has its record, and nothing more is fetched
  void stop_until_idle() {
    ring_both();
    lag_until = 0;
    partial = 0;
    until_full = false;
    env.wr(PCP_CTRL, ctrl | PCP_CTRL_STOP);
    const uint64_t end = env.tb.cycle() + 8000000;
    while (!(env.rd(PCP_STATUS) & PCP_STATUS_IDLE)) {
      if (env.tb.cycle() > end) fatal("STATUS.IDLE not set within 8000000 cycles of STOP");
      service(pick(4, 40));
    }
    const uint16_t dec_cons = uint16_t(env.rd_ring(env.dec, PCP_RING_CONS));
    const uint16_t enc_cons = uint16_t(env.rd_ring(env.enc, PCP_RING_CONS));
    check(env.mem.idle(), "bursts outstanding at IDLE after STOP");
    consume(0xFFFF);
    for (uint32_t tag : order) {
      const Job& job = jobs[tag];
      if (job.done || job.lost) continue;
      const uint16_t cons = job.decode ? dec_cons : enc_cons;
      const bool fetched = uint16_t(cons - job.index) >= 1 && uint16_t(cons - job.index) < 0x8000;
      check(!fetched, "%s tag %08x index %u: fetched before IDLE after STOP, yet no record", job.decode ? "decode" : "encode",
            tag, job.index);
    }
    service(pick(100, 2000));
    PCP_CHECK_EQ(env.rd(PCP_STATUS) & PCP_STATUS_IDLE, PCP_STATUS_IDLE, "STATUS.IDLE while STOP holds");
    PCP_CHECK_EQ(env.rd_ring(env.dec, PCP_RING_CONS), dec_cons, "DEC_CONS while STOP holds");
    PCP_CHECK_EQ(env.rd_ring(env.enc, PCP_RING_CONS), enc_cons, "ENC_CONS while STOP holds");
    ++counts.stops;
  }

  // software gives up every job without a record; a buffer that a lost job may have written is undefined
  void forget_jobs(bool mid_traffic) {
    for (uint32_t tag : order) {
      Job& job = jobs[tag];
      if (job.done || job.lost) continue;
      job.lost = true;
      ++counts.lost;
      if (job.fault_handle >= 0) env.mem.remove_error(job.fault_handle);
      if (job.fault == Fault::comb_writeback_list) mend_list(job);
      if (job.decode) --profiles[job.key].users;
      if (job.comb < 0) continue;
      CombBuffer& buffer = buffers[job.comb];
      --buffer.in_flight;
      buffer.faulted -= job.fault != Fault::none ? 1 : 0;
      if (mid_traffic) buffer.defined = false;
    }
    env.dec_expect.clear();
    env.enc_expect.clear();
    published[0] = published[1] = true;
  }

  // the block comes out of reset with its rings disabled and its indices at zero
  void restart() {
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after reset");
    PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after reset");
    PCP_CHECK_EQ(env.rd_ring(env.dec, PCP_RING_CONS), 0, "DEC_CONS after reset");
    PCP_CHECK_EQ(env.rd_ring(env.cpl, PCP_RING_PROD), 0, "CPL_PROD after reset");
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after reset");
    read_done.resize(env.mem.log().size(), 0);
    read_next.fill(env.mem.log().size());
    any_b0 = false;
    last_clear = env.tb.cycle();
    resetting = false;
    irq_enable = chance(70) ? 0xF : PCP_IRQ_CPL;
    env.wr(PCP_IRQ_ENABLE, irq_enable);
    ctrl = PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN | (packing ? PCP_CTRL_PACK_EN : 0);
    env.start(pick(1, 4), pick(1, 4), pick(1, 4), ctrl);
    note("cycle %llu: restart with %u decode entries at %llx, %u encode entries at %llx, %u records",
         (unsigned long long)env.tb.cycle(), env.dec.size(), (unsigned long long)env.dec.base, env.enc.size(),
         (unsigned long long)env.enc.base, env.cpl.size());
  }

  // a few jobs rung together; while STOP holds only encode jobs are queued, and only as far as the
  // ring has room, because a decode job may wait for a flush that needs earlier jobs to complete
  void queue_some(bool stopped) {
    for (unsigned count = pick(1, 4); count > 0; --count) {
      const unsigned roll = stopped ? 2 : pick(0, 2);
      if (stopped && uint16_t(env.enc.prod - env.rd_ring(env.enc, PCP_RING_CONS)) >= env.enc.size()) break;
      if (roll == 0)
        decode_job_random();
      else if (roll == 1)
        comb_job_random();
      else
        encode_job_random();
    }
    ring_both();
  }

  // jobs rung while STOP holds are not fetched, and a reset of the block alone drops them
  void reset_block_alone() {
    stop_until_idle();
    const uint16_t dec_cons = uint16_t(env.rd_ring(env.dec, PCP_RING_CONS));
    const uint16_t enc_cons = uint16_t(env.rd_ring(env.enc, PCP_RING_CONS));
    queue_some(true);
    env.tb.step(pick(50, 500));
    PCP_CHECK_EQ(env.rd_ring(env.dec, PCP_RING_CONS), dec_cons, "DEC_CONS of jobs rung while STOP holds");
    PCP_CHECK_EQ(env.rd_ring(env.enc, PCP_RING_CONS), enc_cons, "ENC_CONS of jobs rung while STOP holds");
    PCP_CHECK_EQ(env.rd(PCP_STATUS) & PCP_STATUS_IDLE, PCP_STATUS_IDLE, "STATUS.IDLE with jobs rung while STOP holds");
    note("cycle %llu: reset of the block alone", (unsigned long long)env.tb.cycle());
    resetting = true;
    irq_enable = 0;
    env.tb.reset_block(pick(1, 8));
    forget_jobs(false);
    ++counts.block_resets;
    restart();
  }

  // block and memory together, with jobs and bursts in flight
  void reset_everything() {
    queue_some(false);
    service(pick(1, 1500));
    note("cycle %llu: reset of block and memory", (unsigned long long)env.tb.cycle());
    resetting = true;
    irq_enable = 0;
    env.tb.reset_all(pick(1, 8));
    forget_jobs(true);
    ++counts.full_resets;
    restart();
  }

  void note_rings() {
    for (const Ring* ring : {&env.dec, &env.enc})
      ring_regions.push_back({ring->base, ring->base + uint64_t(ring->size()) * kDescBytes});
    record_regions.push_back({env.cpl.base, env.cpl.base + uint64_t(env.cpl.size()) * kCplBytes});
  }

  void run(const Variant& variant) {
    env.power_on();
    if (packing) ctrl |= PCP_CTRL_PACK_EN;
    watch_irq();
    irq_enable = chance(70) ? 0xF : PCP_IRQ_CPL;
    env.wr(PCP_IRQ_ENABLE, irq_enable);
    env.start(pick(1, 4), pick(1, 4), pick(1, 4), ctrl);
    note_rings();
    note("rings of %u decode, %u encode and %u completion entries", env.dec.size(), env.enc.size(), env.cpl.size());

    for (unsigned n = 0; n < variant.jobs; ++n) {
      if (n == variant.jobs / 2) {
        abort_held(true);
        abort_held(false);
      }
      if (n == variant.jobs / 6) pattern_aborts(8);
      if (n == variant.jobs * 5 / 6) pattern_aborts(1);

      // one lag until the completion ring is full
      if (n == variant.jobs / 3) {
        lag_until = env.tb.cycle() + 400000;
        partial = 0;
        until_full = true;
      }
      if (chance(7) && env.tb.cycle() >= lag_until) {
        lag_until = env.tb.cycle() + pick(1000, 25000);
        partial = chance(40) ? pick(1, 3) : 0;
        ++counts.lags;
      }

      // stop and resume, stop and reset the block alone, reset everything in mid-traffic
      if (n == variant.jobs / 4 || (n > 0 && chance(1))) {
        stop_until_idle();
        env.wr(PCP_CTRL, ctrl);
      }
      if (n == variant.jobs * 2 / 5) {
        reset_block_alone();
        note_rings();
      }
      if (n == variant.jobs * 3 / 5) ring_fault();
      if (n == variant.jobs * 9 / 10 && build_accepted().combine_en) writeback_list_fault();
      if (n == variant.jobs * 17 / 20 && build_accepted().list_en) wide_jobs();
      if (n == variant.jobs * 7 / 10 || (n > 0 && chance(1))) record_fault();
      if (n == variant.jobs * 3 / 4) {
        reset_everything();
        note_rings();
      }

      // the aims at list phases and the late aim replace the three draws after each run of pattern
      // aims, the second time only where the first fell short
      unsigned aim = phase_parts + 1;
      for (unsigned base : {variant.jobs / 6, variant.jobs * 5 / 6})
        if (n > base && n <= base + phase_parts + 1) aim = n - base - 1;
      if (aim <= phase_parts && (aim == phase_parts || build_accepted().list_en) && !aim_reached(aim)) {
        aimed_abort(aim);
        continue;
      }

      const unsigned roll = pick(0, 99);
      if (roll < 2)
        encode_burst();
      else if (roll < 9)
        bad_job_random();
      else if (roll < 15)
        fault_job_random();
      else if (roll < 16)
        ring_fault();
      else if (roll < 30)
        comb_job_random();
      else if (roll < 62 && packing && chance(25))
        packed_job_random();
      else if (roll < 62)
        decode_job_random();
      else
        encode_job_random();
      if ((roll >= 2 && roll < 9 && chance(30)) || (roll >= 9 && roll < 15 && chance(60)))
        abort_failed();
      else if (chance(6))
        abort_soon(jobs[order.back()].decode, jobs[order.back()].index);
      else if (chance(12))
        abort_random();
      if (chance(4)) {
        env.wr(PCP_CMD, PCP_CMD_PROFILE_FLUSH);
        ++counts.flushes;
      }
      if (chance(5)) clear_cpl_cause();
      service(pick(0, 3) == 0 ? pick(100, 3000) : pick(1, 60));
    }
    drain_all("end of traffic");

    // interrupt and idle at the end
    env.tb.step(kIrqSlack + 8);
    const uint32_t causes = env.rd(PCP_IRQ_STATUS);
    PCP_CHECK_EQ(causes & ~uint32_t(PCP_IRQ_CPL), 0, "IRQ_STATUS error causes after the run");
    if (any_b0 && last_b0 > last_clear) PCP_CHECK_EQ(causes & PCP_IRQ_CPL, PCP_IRQ_CPL, "IRQ_STATUS.CPL after the run");
    check(bool(env.top()->irq_o) == ((causes & irq_enable) != 0), "irq_o %u with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x",
          unsigned(env.top()->irq_o), causes, irq_enable);
    clear_cpl_cause();
    env.tb.step(4);
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after W1C at the end");
    check(!env.top()->irq_o, "irq_o high after the causes were cleared");
    env.wait_idle();
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS at the end");
    PCP_CHECK_EQ(env.rd_ring(env.dec, PCP_RING_CONS), env.dec.prod, "DEC_CONS at the end");
    PCP_CHECK_EQ(env.rd_ring(env.enc, PCP_RING_CONS), env.enc.prod, "ENC_CONS at the end");
    PCP_CHECK_EQ(env.rd_ring(env.cpl, PCP_RING_PROD), env.cpl.cons, "CPL_PROD at the end");
    check(env.mem.idle(), "bursts outstanding at the end");
    check_accesses();
    for (auto& entry : jobs)
      check(entry.second.done || entry.second.lost, "no record for %s tag %08x", entry.second.decode ? "decode" : "encode",
            entry.first);
    for (const CombBuffer& buffer : buffers)
      if (buffer.coded && buffer.defined) check_buffer(buffer, 0);
    report(variant);
  }

  // stimulus reach, then one line of counts
  void report(const Variant& variant) {
    const Build accepted = build_accepted();
    check(counts.abort_strict > 0 && counts.aborted_seen > 0, "no job was aborted");
    check(counts.mask_changes > 0, "no profile ID changed its mask");
    check(counts.cpl_full > 0, "the completion ring never filled");
    check(counts.noiseless_exact > 0 && counts.reencoded > 0, "no noiseless frame or codeword output was checked");
    check(counts.stops > 0 && counts.block_resets > 0 && counts.full_resets > 0, "a stop or reset did not run");
    check(counts.ring_faults > 0, "no descriptor read failed");
    check(counts.record_faults > 0, "no record write failed");
    unsigned faults = 0;
    for (unsigned count : counts.faults) faults += count;
    check(faults > 0, "no error response was injected");
    if (accepted.list_en) {
      for (unsigned log2 = 1; log2 <= 5; ++log2)
        check(counts.list_ok[log2] > 0, "no list decode at L = %u completed OK", 1u << log2);
      check(counts.adaptive_ok > 0 && counts.retries > 0, "no adaptive job completed OK after a retry");
      check(wide_reached(2), "no adaptive job completed OK after a retry at Lmax of 16 or 32");
      check(wide_reached(3), "no Chase job at L or Lmax of 16 or 32 completed OK after running patterns");
      check(wide_reached(4), "no Chase job at L or Lmax of 16 or 32 aimed at a passing pattern passed on one");
      for (unsigned log2 = 1; log2 <= 5; ++log2)
        check(counts.lmax_retries[log2] > 0, "no adaptive job at Lmax = %u completed OK after a retry", 1u << log2);
      check(counts.phase_shown[phase_step] > 0,
            "no abort aimed at a candidate step of an L = 16 or 32 job was shown there by its record (%u aimed)",
            counts.phase_aims[phase_step]);
      check(counts.phase_shown[phase_copy] > 0,
            "no abort aimed at a row copy of an L = 16 or 32 job was shown there by its record (%u aimed)",
            counts.phase_aims[phase_copy]);
      check(counts.chase[1] > 0 && counts.chase[2] > 0, "no Chase job completed OK at L above 1 and in adaptive mode");
    }
    check(counts.chase[0] > 0, "no Chase job at L = 1 completed OK");
    check(counts.chase_passed > 0, "no Chase pattern passed");
    check(counts.pattern_aborted > 0, "no abort aimed at the patterns of a job without COMBINE ended it in them");
    if (accepted.combine_en)
      check(counts.comb_pattern_aborts > 0, "no abort was shown to land in the patterns of a combining job");
    if (accepted.combine_en) {
      check(counts.comb_written > 0 && counts.comb_deferred > 0 && counts.comb_longest >= 3,
            "no combining buffer took three jobs in sequence with sums written");
      check(counts.list_breaks_seen > 0, "no combining list failed on the write-back's walk");
    }
    check(counts.faulted_aborts > 0, "no abort was aimed at a job with an injected error");
    if (packing) check(counts.packed > 0, "no packed decode job was queued with CAP bit 19 set");
    check(counts.late_ok > 0 && counts.either_timed > 0,
          "no OK job was checked against an abort written after its last input beat (%u late aims, %u OK, %u timed)",
          counts.late_aims, counts.late_ok, counts.either_timed);
    std::printf("random traffic seed %llx: %u decode (L=1 OK %u, list OK %u/%u/%u/%u/%u at L=2/4/8/16/32, adaptive"
                " OK %u with %u retries, %u CRC failures), %u encode, %u combining (%u waited for an earlier record,"
                " %u written, %u undefined, %u untouched, %u buffer starts, longest run %u), %u INVALID, %u"
                " UNSUPPORTED, %u with K off the mask; Chase jobs OK %u/%u/%u at L=1, list and adaptive, %u ran"
                " patterns, %u passed on one, %u ABORTED in them; %u frames aimed at a passing pattern, %u passing in"
                " the model; aborts aimed at patterns %u without and %u with COMBINE, %u ended in them, %u shown inside"
                " them with COMBINE; %u OK jobs without COMBINE timed against an earlier abort\n",
                (unsigned long long)variant.seed, counts.decode, counts.list_ok[0], counts.list_ok[1],
                counts.list_ok[2], counts.list_ok[3], counts.list_ok[4], counts.list_ok[5], counts.adaptive_ok,
                counts.retries, counts.crc_failed, counts.encode, counts.comb, counts.comb_deferred,
                counts.comb_written, counts.comb_undefined, counts.comb_untouched, counts.comb_inits,
                counts.comb_longest, counts.invalid, counts.unsupported, counts.k_differs, counts.chase[0],
                counts.chase[1], counts.chase[2], counts.chase_ran, counts.chase_passed, counts.chase_aborted,
                counts.chase_biased, counts.chase_biased_pass, counts.pattern_aims[0], counts.pattern_aims[1],
                counts.pattern_aborted, counts.comb_pattern_aborts, counts.either_timed);
    for (unsigned i = 0; i < 2; ++i) {
      const Wide& wide = counts.wide[i];
      std::printf("  L=%u: list/adaptive/Chase queued %u/%u/%u and OK %u/%u/%u, %u adaptive retries and %u Chase jobs"
                  " running patterns OK, %llu decode cycles OK, %u ABORTED, %u with an injected error, %u combining,"
                  " %u descriptors INVALID (%u on the list rule alone)\n",
                  16u << i, wide.queued[wide_list], wide.queued[wide_adaptive], wide.queued[wide_chase],
                  wide.ok[wide_list], wide.ok[wide_adaptive], wide.ok[wide_chase], wide.retries, wide.chase_ran,
                  (unsigned long long)wide.cycles, wide.aborted, wide.errored, wide.comb, wide.invalid, wide.rule);
    }
    std::printf("  adaptive jobs OK after a retry at Lmax = 2/4/8/16/32: %u/%u/%u/%u/%u; Chase jobs at L or Lmax of"
                " 16 and 32 aimed at a passing pattern %u/%u, passed on one %u/%u; aborts aimed at a candidate step"
                " %u and a row copy %u, shown there %u and %u; late aborts %u, OK %u; %u jobs added for reach\n",
                counts.lmax_retries[1], counts.lmax_retries[2], counts.lmax_retries[3], counts.lmax_retries[4],
                counts.lmax_retries[5], counts.wide[0].biased, counts.wide[1].biased, counts.wide[0].biased_passed,
                counts.wide[1].biased_passed, counts.phase_aims[phase_step], counts.phase_aims[phase_copy],
                counts.phase_shown[phase_step], counts.phase_shown[phase_copy], counts.late_aims, counts.late_ok,
                counts.wide_added);
    std::string fault_line;
    for (int kind = 1; kind < int(Fault::kinds); ++kind)
      fault_line += " " + std::string(fault_name(Fault(kind))) + " " + std::to_string(counts.faults[kind]) + ",";
    std::printf("  errors injected:%s noiseless frames exact %u, codeword outputs re-encoded %u\n", fault_line.c_str(),
                counts.noiseless_exact, counts.reencoded);
    std::printf("  write-back list faults: %u lists broken on the write-back's walk, %u records COMB_UNDEFINED after one,"
                " %u failed write-backs left old and new bytes; aborts of jobs with an injected error: %u aborts, jobs"
                " kept their status %u, ABORTED %u, either %u; %u aborts of a halted ring's failed entry\n",
                counts.list_breaks, counts.list_breaks_seen, counts.partial_writebacks, counts.faulted_aborts,
                counts.faulted_kept, counts.faulted_aborted, counts.faulted_either, counts.halted_aborts);
    std::printf("  %u aborts (%u must abort, %u either: %u ABORTED and %u own status, %u after write-back began, %u of"
                " failed jobs, %u no effect, %u ABORTED), %u stops, %u block resets, %u full resets, %u jobs lost to"
                " resets, %u failed descriptor reads, %u failed record writes, %u flushes, %u mask changes, %u lags, completion ring full %u times, %llu cycles\n",
                counts.aborts, counts.abort_strict, counts.abort_either, counts.either_aborted, counts.either_own,
                counts.abort_late, counts.abort_failed, counts.abort_no_effect, counts.aborted_seen, counts.stops,
                counts.block_resets, counts.full_resets, counts.lost, counts.ring_faults, counts.record_faults, counts.flushes, counts.mask_changes, counts.lags,
                counts.cpl_full, (unsigned long long)env.tb.cycle());
    if (packing) std::printf("  packed decode: %u jobs of %u frames\n", counts.packed, counts.packed_frames);
  }
};

void random_traffic(const Variant& variant) {
  // the suite seed moves the traffic only when it differs from the default of 1
  const uint64_t seed = variant.seed ^ (options().seed - 1) * 0x9E3779B97F4A7C15ULL;
  test_state().seed = seed;

  // Software reads CAP before it queues packed jobs. The read runs on a model of its own, so that
  // the traffic keeps every cycle and draw of a build without packed decode while bit 19 reads 0.
  bool packing = false;
  {
    Env probe(AxiMemConfig::fast());
    probe.power_on();
    packing = probe.rd(PCP_CAP) & PCP_CAP_PACK_DEC_EN;
  }
  Traffic traffic(traffic_memory(seed), seed);
  traffic.packing = packing;
  traffic.run({seed, variant.jobs});
}

}  // namespace

PCP_TEST(random_traffic_1) { random_traffic({0x5EED0001, 360}); }
PCP_TEST(random_traffic_2) { random_traffic({0x5EED0002, 360}); }
PCP_TEST(random_traffic_3) { random_traffic({0x5EED0003, 360}); }
