#include "data_env.h"

using namespace pcp;

namespace {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr uint32_t kCtrlRings = PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN;
constexpr uint8_t kGuard = 0xA5;

// one job as software queues it; desc.frames is the byte placed at 0x0D
struct PackedJob {
  bool decode = true;
  Descriptor desc;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> input;
  std::vector<uint8_t> comb;
  std::string what;
};

// what the job left in memory, against the model's result
struct Queued {
  uint16_t index = 0;
  uint32_t tag = 0;
  bool pack_en = false;
  std::string what;
  Completion expected;
  std::vector<uint8_t> output;
  Pieces out;
  Pieces comb;
  std::vector<uint8_t> comb_expected;
};

std::string junk_name(const PackedJob& job, bool pack_en) {
  char text[64];
  std::snprintf(text, sizeof text, ", byte 0x0D %02x, PACK_EN %d", job.desc.frames, int(pack_en));
  return job.what + text;
}

// places the buffers, takes record and output from the model with PACK_EN as given, and writes
// the descriptor with its byte 0x0D
Queued queue(DataEnv& env, const PackedJob& job, bool pack_en) {
  env.make_room(job.decode);
  Queued q;
  q.pack_en = pack_en;
  q.what = junk_name(job, pack_en);
  Descriptor d = job.desc;
  d.tag = q.tag = env.next_tag++;
  if (job.decode) d.profile_id = env.profile_for(job.frozen);
  const std::vector<uint8_t> mask = pack_bits(job.frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = env.place(job.input, job.input.size(), d.flags & PCP_FLAG_IN_SG, 3);
  const bool combining = job.decode && (d.flags & PCP_FLAG_COMBINE);
  d.comb_addr = combining ? env.place(job.comb, job.comb.size(), d.flags & PCP_FLAG_COMB_SG, 3, &q.comb)
                          : 0xDEAD'3000ULL;
  q.comb_expected = job.comb;

  Expect e;
  if (job.decode) {
    const DecodeJob model = decode_job(d, 0, mask, job.input, job.comb, build(), pack_en);
    if (!model.modelled) fatal("%s: the model does not cover this job", q.what.c_str());
    e.record = model.record;
    e.output = model.output;
    e.bound = model.bound;
    if (model.record.status == ST_OK && model.writes_comb)
      q.comb_expected.assign(model.comb_after.begin(), model.comb_after.end());
  } else {
    const EncodeJob model = encode_job(d, 0, mask, job.input, build(), pack_en);
    e.record = model.record;
    e.output = model.output;
  }
  e.check_output = e.record.status == ST_OK;
  d.out_addr = env.place({}, e.check_output ? e.output.size() : 16, d.flags & PCP_FLAG_OUT_SG, 3, &e.out);
  q.expected = e.record;
  q.output = e.output;
  q.out = e.out;
  q.index = env.put(job.decode, d, e);
  env.mem.wr8(env.entry_addr(job.decode ? env.dec : env.enc, q.index, kDescBytes) + PCP_DESC_FRAMES, job.desc.frames);
  note("%s: queued at index %u, model %s", q.what.c_str(), q.index, status_name(e.record.status).c_str());
  return q;
}

std::vector<uint8_t> contents(DataEnv& env, const Pieces& pieces) {
  std::vector<uint8_t> bytes;
  for (auto& piece : pieces) {
    const std::vector<uint8_t> part = env.mem.bytes(piece.first, piece.second);
    bytes.insert(bytes.end(), part.begin(), part.end());
  }
  return bytes;
}

// the combining buffer holds the model's sums after an OK job and is untouched otherwise
void check_comb(DataEnv& env, const Queued& q) {
  if (q.comb.empty()) return;
  check(contents(env, q.comb) == q.comb_expected, "%s: combining buffer differs from the model's", q.what.c_str());
  bool guards = true;
  for (auto& piece : q.comb)
    for (unsigned i = 0; i < 16; ++i)
      guards = guards && env.mem.rd8(piece.first - 16 + i) == kGuard &&
               env.mem.rd8(piece.first + piece.second + i) == kGuard;
  check(guards, "%s: bytes next to the combining buffer were written", q.what.c_str());
}

const Completion* record_of(DataEnv& env, const Queued& q) {
  const Completion* c = env.record_of(q.tag);
  if (!c) fail("%s: no record", q.what.c_str());
  return c;
}

// every record of the run has CRC_PASS zero, since no build of this release decodes more than one frame
void check_crc_pass_zero(DataEnv& env, const char* what) {
  unsigned nonzero = 0;
  for (const CplRecord& r : env.records) nonzero += r.c.crc_pass != 0;
  check(!env.records.empty() && nonzero == 0, "%s: %u of %zu records with CRC_PASS set", what, nonzero,
        env.records.size());
}

void set_pack_en(DataEnv& env, bool pack_en) {
  env.wait_idle();
  env.wr(PCP_CTRL, kCtrlRings | (pack_en ? PCP_CTRL_PACK_EN : 0));
  PCP_CHECK_EQ(env.rd(PCP_CTRL), kCtrlRings | (pack_en ? PCP_CTRL_PACK_EN : 0), "CTRL with PACK_EN");
}

std::vector<uint8_t> noisy_frame(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d,
                                 double ebn0_db) {
  const std::vector<uint8_t> payload = random_bits(d.k - d.crc_len, env.rng);
  const std::vector<uint8_t> codeword = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
  const double rate = double(d.k - d.crc_len) / d.e;
  const std::vector<int8_t> llrs = awgn(codeword, ebn0_db, rate, env.rng());
  return transmitted(llrs, d.e, d.flags & PCP_FLAG_PUNCTURE);
}

// every job kind, on small codes so that the run stays short
std::vector<PackedJob> job_kinds(DataEnv& env) {
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 136, 2.0);
  const std::vector<uint8_t> punctured = rate_matched_mask(7, 64, 101, true, 2.0);
  const std::vector<uint8_t> shortened = rate_matched_mask(7, 60, 99, false, 2.0);
  struct Kind {
    const char* what;
    bool decode;
    Descriptor desc;
    const std::vector<uint8_t>* frozen;
  };
  const Kind kinds[] = {
      {"decode L = 1", true, code_desc(8, 136, 256, 8), &frozen},
      {"list decode L = 4", true, code_desc(8, 136, 256, 8, 0, 4), &frozen},
      {"adaptive Lmax = 8", true, code_desc(8, 136, 256, 8, PCP_FLAG_ADAPTIVE, 8), &frozen},
      {"Chase T = 3 P = 8", true, code_desc(8, 136, 256, 8, chase_flags(3, 8)), &frozen},
      {"combining", true, code_desc(8, 136, 256, 8, PCP_FLAG_COMBINE), &frozen},
      {"OUT_CODEWORD", true, code_desc(8, 136, 256, 8, PCP_FLAG_OUT_CODEWORD), &frozen},
      {"punctured, scatter lists", true,
       code_desc(7, 64, 101, 6, PCP_FLAG_PUNCTURE | PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG), &punctured},
      {"shortened combining, COMB_SG", true, code_desc(7, 60, 99, 6, PCP_FLAG_COMBINE | PCP_FLAG_COMB_SG), &shortened},
      {"encode", false, code_desc(8, 136, 256, 8), &frozen},
      {"encode punctured, scatter lists", false,
       code_desc(7, 64, 101, 6, PCP_FLAG_PUNCTURE | PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG), &punctured},
  };
  std::vector<PackedJob> jobs;
  for (const Kind& kind : kinds) {
    PackedJob job;
    job.decode = kind.decode;
    job.desc = kind.desc;
    job.frozen = *kind.frozen;
    job.what = name(kind.what, kind.desc);
    if (job.decode) {
      job.input = noisy_frame(env, job.frozen, job.desc, env.rng() % 2 ? 1.0 : 2.0);
      if (job.desc.flags & PCP_FLAG_COMBINE) {
        job.comb.resize(size_t(1) << job.desc.n_log2);
        for (auto& byte : job.comb) byte = uint8_t(int(env.rng() % 17) - 8);
      }
    } else {
      job.input = pack_bits(random_bits(job.desc.k - job.desc.crc_len, env.rng));
    }
    jobs.push_back(job);
  }
  return jobs;
}

// the records, outputs and combining buffers of a finished batch
void finish_batch(DataEnv& env, const std::vector<Queued>& batch) {
  env.doorbell(true);
  env.doorbell(false);
  env.finish(kLimit);
  for (const Queued& q : batch) {
    const Completion* c = record_of(env, q);
    if (!c) continue;
    check(c->crc_pass == 0, "%s: CRC_PASS %08x", q.what.c_str(), c->crc_pass);
    check_comb(env, q);
  }
}

}  // namespace

// DR-42: junk in byte 0x0D with PACK_EN clear leaves every job kind as with a clean byte, and
// with PACK_EN set the byte is FRAMES. A job of more than one frame that the build accepts is
// left to packed_frames_byte_enabled, whose buffers hold every frame.
PCP_TEST(packed_frames_byte) {
  DataEnv env;
  env.power_on();
  env.start(5, 5, 6);
  const std::vector<PackedJob> kinds = job_kinds(env);

  // the model's result of a junk byte without PACK_EN is that of a clean descriptor
  for (const PackedJob& kind : kinds) {
    const std::vector<uint8_t> mask = pack_bits(kind.frozen);
    Descriptor junk = kind.desc;
    junk.frames = 0xFF;
    if (kind.decode) {
      const DecodeJob clean = decode_job(kind.desc, 0, mask, kind.input, kind.comb, build());
      const DecodeJob dirty = decode_job(junk, 0, mask, kind.input, kind.comb, build(), false);
      check(clean.record.status == dirty.record.status && clean.output == dirty.output &&
                clean.record.flags == dirty.record.flags,
            "%s: the model reads byte 0x0D without PACK_EN", kind.what.c_str());
    } else {
      const EncodeJob clean = encode_job(kind.desc, 0, mask, kind.input, build());
      const EncodeJob dirty = encode_job(junk, 0, mask, kind.input, build(), false);
      check(clean.record.status == dirty.record.status && clean.output == dirty.output,
            "%s: the model reads byte 0x0D without PACK_EN", kind.what.c_str());
    }
  }

  std::vector<Queued> batch;
  for (uint8_t junk : {0x03, 0x1F, 0xFF}) {
    for (PackedJob job : kinds) {
      job.desc.frames = junk;
      batch.push_back(queue(env, job, false));
    }
  }
  finish_batch(env, batch);

  // the same descriptors with PACK_EN set, FRAMES of zero included
  set_pack_en(env, true);
  batch.clear();
  unsigned rejected = 0;
  for (uint8_t frames : {0x00, 0x03, 0x1F, 0xFF}) {
    for (PackedJob job : kinds) {
      job.desc.frames = frames;
      if (frames != 0 && validate(job.desc, job.decode, build(), true) == ST_OK) continue;
      batch.push_back(queue(env, job, true));
      const uint8_t status = batch.back().expected.status;
      if (frames == 0) {
        check(status == validate(job.desc, job.decode, build(), false), "%s: the model's F = 1 differs",
              batch.back().what.c_str());
      } else {
        check(status == ST_INVALID || status == ST_UNSUPPORTED, "%s: the model gives %s for F > 1",
              batch.back().what.c_str(), status_name(status).c_str());
        ++rejected;
      }
    }
  }
  finish_batch(env, batch);
  note("%u descriptors of F > 1 rejected", rejected);
  check_crc_pass_zero(env, "byte 0x0D");
}

// with PACK_EN set and F = 1 each job kind equals the same job with PACK_EN clear
PCP_TEST(packed_one_frame) {
  DataEnv env;
  env.power_on();
  env.start(4, 4, 6);
  const std::vector<PackedJob> kinds = job_kinds(env);
  std::vector<Queued> clear, set;
  for (const PackedJob& job : kinds) clear.push_back(queue(env, job, false));
  finish_batch(env, clear);
  set_pack_en(env, true);
  for (const PackedJob& job : kinds) set.push_back(queue(env, job, true));
  finish_batch(env, set);

  for (size_t i = 0; i < kinds.size(); ++i) {
    const Completion* a = record_of(env, clear[i]);
    const Completion* b = record_of(env, set[i]);
    if (!a || !b) continue;
    check(a->status == b->status && a->flags == b->flags && a->list_used == b->list_used &&
              a->attempts == b->attempts && a->chase == b->chase && a->crc_pass == b->crc_pass && a->type == b->type,
          "%s: record with PACK_EN (%s flags %02x LIST_USED %u ATTEMPTS %u CHASE %02x) differs from the one without"
          " (%s flags %02x LIST_USED %u ATTEMPTS %u CHASE %02x)",
          kinds[i].what.c_str(), status_name(b->status).c_str(), b->flags, b->list_used, b->attempts, b->chase,
          status_name(a->status).c_str(), a->flags, a->list_used, a->attempts, a->chase);
    if (a->status == ST_OK && b->status == ST_OK)
      check(contents(env, clear[i].out) == contents(env, set[i].out), "%s: output with PACK_EN differs",
            kinds[i].what.c_str());
    if (!clear[i].comb.empty())
      check(contents(env, clear[i].comb) == contents(env, set[i].comb), "%s: combining sums with PACK_EN differ",
            kinds[i].what.c_str());
  }
  check_crc_pass_zero(env, "one frame");
}

// each packed rule on its own and combined; a failing descriptor does no access but its
// descriptor read and record write
PCP_TEST(packed_validation) {
  DataEnv env;
  env.power_on();
  env.start(6, 5, 7);
  set_pack_en(env, true);

  struct Rule {
    const char* what;
    bool decode;
    Descriptor desc;
    // the status the rule gives in every build, or 0 where the build decides: OK where it
    // accepts packed decode and the frames fit its N_MAX, INVALID or UNSUPPORTED otherwise
    uint8_t status;
  };
  auto with = [](Descriptor d, int frames) {
    d.frames = uint8_t(frames - 1);
    return d;
  };
  const Descriptor plain = code_desc(10, 512, 1024, 11);
  std::vector<Rule> rules = {
      {"FRAMES 32", true, with(plain, 33), ST_INVALID},
      {"FRAMES 33", true, with(plain, 34), ST_INVALID},
      {"FRAMES 0xFF", true, with(plain, 256), ST_INVALID},
      {"FRAMES 32 on encode", false, with(plain, 33), ST_INVALID},
      {"FRAMES 0xFF on encode", false, with(plain, 256), ST_INVALID},
      {"F = 2 at L = 2", true, with(code_desc(10, 512, 1024, 11, 0, 2), 2), ST_INVALID},
      {"F = 2 at L = 32", true, with(code_desc(7, 64, 128, 11, 0, 32), 2), ST_INVALID},
      {"F = 2 at L = 3", true, with(code_desc(10, 512, 1024, 11, 0, 3), 2), ST_INVALID},
      {"F = 2 adaptive", true, with(code_desc(10, 512, 1024, 11, PCP_FLAG_ADAPTIVE, 4), 2), ST_INVALID},
      {"F = 2 combining", true, with(code_desc(10, 512, 1024, 11, PCP_FLAG_COMBINE), 2), ST_INVALID},
      {"F = 32 Chase T = 1", true, with(code_desc(10, 512, 1024, 11, chase_flags(1, 2)), 32), ST_INVALID},
      {"F = 2 at N = 8192", true, with(code_desc(13, 4096, 8192, 11), 2), ST_INVALID},
      {"F = 9 at N = 4096", true, with(code_desc(12, 2048, 4096, 11), 9), ST_INVALID},
      {"F = 17 at N = 2048", true, with(code_desc(11, 1024, 2048, 11), 17), ST_INVALID},
      {"F = 8 at N = 4096", true, with(code_desc(12, 2048, 4096, 11), 8), 0},
      {"F = 5 at N = 4096", true, with(code_desc(12, 2048, 4096, 11), 5), 0},
      {"F = 16 at N = 256", true, with(code_desc(8, 128, 256, 11), 16), 0},
      {"F = 17 at N = 256", true, with(code_desc(8, 128, 256, 11), 17), 0},
      {"F = 32 at N = 128", true, with(code_desc(7, 64, 128, 11), 32), 0},
      {"F = 2 at N = 32", true, with(code_desc(5, 16, 32, 0), 2), 0},
      {"F = 32 at N = 1024", true, with(plain, 32), 0},
      {"F = 2 OUT_CODEWORD with scatter lists", true,
       with(code_desc(10, 512, 1001, 11, PCP_FLAG_OUT_CODEWORD | PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG), 2), 0},
      {"F = 3 punctured", true, with(code_desc(10, 512, 1001, 11, PCP_FLAG_PUNCTURE), 3), 0},
      {"F = 2 encode", false, with(plain, 2), ST_UNSUPPORTED},
      {"F = 32 encode at N = 32768", false, with(code_desc(15, 16384, 32768, 11), 32), 0},
      {"F = 7 encode punctured with scatter lists", false,
       with(code_desc(9, 200, 333, 6, PCP_FLAG_PUNCTURE | PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG), 7), ST_UNSUPPORTED},
      // combined rules
      {"FRAMES 32 at L = 4 adaptive with Chase", true,
       with(code_desc(10, 512, 1024, 11, uint16_t(PCP_FLAG_ADAPTIVE | chase_flags(2, 4)), 4), 33), ST_INVALID},
      {"F = 2 at L = 2 with K of 0", true, with(code_desc(10, 0, 1024, 0, 0, 2), 2), ST_INVALID},
      {"F = 2 with E above N", true, with(code_desc(8, 100, 257, 0), 2), ST_INVALID},
      {"F = 2 at N_LOG2 16", true, with(code_desc(16, 100, 1000, 0), 2), ST_INVALID},
      {"F = 2 list decode and combining", true, with(code_desc(10, 512, 1024, 11, PCP_FLAG_COMBINE, 8), 2),
       ST_INVALID},
      {"F = 4 at N = 8192 combining", true, with(code_desc(13, 4096, 8192, 11, PCP_FLAG_COMBINE), 4), ST_INVALID},
      {"F = 2 encode with a decode flag", false, with(code_desc(10, 512, 1024, 11, PCP_FLAG_OUT_CODEWORD), 2),
       ST_INVALID},
      {"FRAMES 40 encode with K above N", false, with(code_desc(8, 300, 256, 0), 41), ST_INVALID},
  };

  env.mem.clear_log();
  for (const Rule& rule : rules) {
    const uint8_t status = validate(rule.desc, rule.decode, build(), true);
    if (rule.status)
      check(status == rule.status, "%s: the model gives %s, the rule %s", rule.what, status_name(status).c_str(),
            status_name(rule.status).c_str());
    else
      check(status == ST_INVALID || status == ST_UNSUPPORTED || (rule.decode && pack_decode_accepted(build())),
            "%s: the model gives %s", rule.what, status_name(status).c_str());
    note("%s: %s in this build", rule.what, status_name(status).c_str());
    // a descriptor that passes is decoded by the packed decode tests, with buffers of its own
    if (status == ST_OK) continue;
    Descriptor d = rule.desc;
    d.tag = env.next_tag++;
    d.mask_addr = 0xDEAD'0000ULL + env.rng() % 0x1000;
    d.in_addr = 0xDEAD'1000ULL;
    d.out_addr = 0xDEAD'2000ULL;
    d.comb_addr = 0xDEAD'3000ULL;
    Expect e;
    e.record.status = status;
    env.make_room(rule.decode);
    const uint16_t index = env.put(rule.decode, d, e);
    env.mem.wr8(env.entry_addr(rule.decode ? env.dec : env.enc, index, kDescBytes) + PCP_DESC_FRAMES, rule.desc.frames);
  }
  env.doorbell(true);
  env.doorbell(false);
  env.finish(kLimit);
  env.check_ring_accesses_only("packed descriptors that fail validation");
  check_crc_pass_zero(env, "packed validation");
}
