#include <functional>

#include "data_env.h"

using namespace pcp;

namespace {

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

constexpr uint32_t kRings = PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN;
constexpr uint32_t kPacking = kRings | PCP_CTRL_PACK_EN;
constexpr uint8_t kFill = 0xA5;
constexpr unsigned kLlrId = 2;

// A job aimed at its decode has the core to itself, and its first step is taken to issue this many
// cycles after its last LLR beat at the port. The figure is the testbench's.
constexpr uint64_t kDecodeStart = 16;

// the build as the specification defines it once packed decode is enabled
Build target() {
  Build b = build();
  b.pack_decode_en = true;
  return b;
}

bool packed_decode() { return pack_decode_accepted(target()); }

// CAP bit 19 as last read, for the failure messages
bool cap_bit = false;

int padded(int frames) {
  int p = 1;
  while (p < frames) p <<= 1;
  return p;
}

// the packed limit of the target build
bool frames_fit(int n, int frames) {
  return (1 << n) <= PACK_N_MAX && (uint64_t(padded(frames)) << n) <= (uint64_t(1) << target().n_max_log2);
}

bool cap_shows_packed(DataEnv& env) {
  const uint32_t cap = env.rd(PCP_CAP);
  cap_bit = cap & PCP_CAP_PACK_DEC_EN;
  check(cap_bit == packed_decode(),
        "CAP %08x: bit 19 reads %d, but packed decode is %s in this build, so the packed jobs below expect %s", cap,
        int(cap_bit), packed_decode() ? "specified" : "never accepted", packed_decode() ? "OK" : "UNSUPPORTED");
  return cap_bit;
}

void start_packed(DataEnv& env, unsigned dec_log2 = 5, unsigned cpl_log2 = 6) {
  env.power_on();
  env.start(dec_log2, 3, cpl_log2, kPacking);
  cap_shows_packed(env);
}

std::string hint(uint8_t status) {
  return status == ST_UNSUPPORTED && !cap_bit ? " (CAP bit 19 reads 0: packed decode is not enabled)" : "";
}

// one frame as sent: its E LLR bytes, and the codeword where the frame has one
struct Sent {
  std::vector<uint8_t> input;
  std::vector<uint8_t> codeword;
  bool noiseless = false;
};

enum class Channel { noiseless, noisy, saturated };

Sent make_frame(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, Channel channel,
                double ebn0_db = 2.0) {
  Sent s;
  const std::vector<uint8_t> payload = random_bits(d.k - d.crc_len, env.rng);
  s.codeword = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), frozen);
  std::vector<int8_t> llrs;
  if (channel == Channel::noisy) {
    llrs = awgn(s.codeword, ebn0_db, double(d.k - d.crc_len) / d.e, env.rng());
  } else if (channel == Channel::saturated) {
    llrs.resize(s.codeword.size());
    for (size_t i = 0; i < llrs.size(); ++i) llrs[i] = int8_t(s.codeword[i] ? (env.rng() % 2 ? -128 : -127) : 127);
  } else {
    llrs = noiseless(s.codeword, env.rng);
  }
  s.noiseless = channel != Channel::noisy;
  s.input = transmitted(llrs, d.e, d.flags & PCP_FLAG_PUNCTURE);
  return s;
}

std::vector<Sent> make_frames(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, int frames,
                              Channel channel, double ebn0_db = 2.0) {
  std::vector<Sent> sent;
  for (int f = 0; f < frames; ++f) sent.push_back(make_frame(env, frozen, d, channel, ebn0_db));
  return sent;
}

// noisy and noiseless frames in turn, so that a reduction that mixes neighbouring frames changes a result
std::vector<Sent> mixed_frames(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, int frames,
                               double ebn0_db) {
  std::vector<Sent> sent;
  for (int f = 0; f < frames; ++f)
    sent.push_back(make_frame(env, frozen, d, (f + env.rng()) % 3 ? Channel::noisy : Channel::noiseless, ebn0_db));
  return sent;
}

// piece lengths of a scatter list; empty lets the environment cut the buffer
struct Layout {
  std::vector<size_t> in_cuts;
  std::vector<size_t> out_cuts;
  size_t input_gap = 0;
};

// pieces that end inside frames, a few shorter than one frame, and none at a frame boundary
std::vector<size_t> splitting_cuts(DataEnv& env, size_t total, size_t frame_bytes) {
  std::vector<size_t> points;
  const size_t frames = total / frame_bytes;
  for (size_t f = 0; f < frames && frame_bytes > 1; f += 1 + env.rng() % 4) {
    points.push_back(f * frame_bytes + 1 + env.rng() % (frame_bytes - 1));
    if (frame_bytes > 4 && env.rng() % 3 == 0) points.push_back(f * frame_bytes + 1 + env.rng() % (frame_bytes - 1));
  }
  std::sort(points.begin(), points.end());
  points.erase(std::unique(points.begin(), points.end()), points.end());
  std::vector<size_t> cuts;
  size_t at = 0;
  for (size_t point : points) {
    if (point <= at || point >= total) continue;
    cuts.push_back(point - at);
    at = point;
  }
  cuts.push_back(total - at);
  return cuts;
}

// a scatter list of the given pieces, each with guard bytes around it
uint64_t place_cuts(DataEnv& env, const std::vector<uint8_t>& bytes, const std::vector<size_t>& cuts, Pieces* where) {
  std::vector<SgEntry> list;
  size_t done = 0;
  for (size_t i = 0; i < cuts.size(); ++i) {
    const size_t length = cuts[i];
    const uint64_t at = env.alloc(length + 32) + 16;
    env.mem.fill(at - 16, length + 32, kFill);
    if (!bytes.empty() && length) env.mem.write(at, bytes.data() + done, length);
    if (where && length) where->push_back({at, length});
    list.push_back({at, uint32_t(length), i + 1 == cuts.size(), uint32_t(env.rng()) & ~1u});
    done += length;
  }
  const std::vector<uint8_t> image = sg_image(list);
  const uint64_t at = env.alloc(image.size() + 16, 16);
  env.mem.write(at, image.data(), image.size());
  return at;
}

// what a queued job should leave in its result buffer
enum class Result { exact, untouched, undefined };

struct Queued {
  uint16_t index = 0;
  uint32_t tag = 0;
  int frames = 1;
  std::string what;
  Descriptor desc;
  DecodeJob model;
  std::vector<Sent> sent;
  Pieces in;
  Pieces out;
  uint64_t list_addr = 0;
  Result result = Result::exact;
};

// each frame of the model's packed job equals the same frame decoded alone, and a noiseless frame
// without puncturing decodes to its codeword
void check_model_frames(const Queued& q, const std::vector<uint8_t>& mask) {
  if (q.model.record.status != ST_OK || q.frames == 1) return;
  Descriptor one = q.desc;
  one.frames = 0;
  const size_t result = decode_out_bytes(q.desc, 1);
  const size_t length = size_t(1) << q.desc.n_log2;
  for (int f = 0; f < q.frames; ++f) {
    const DecodeJob alone = decode_job(one, 0, mask, q.sent[f].input, {}, target(), false);
    const bool pass = q.model.record.crc_pass >> f & 1;
    const bool same =
        alone.record.status == ST_OK &&
        std::equal(alone.output.begin(), alone.output.end(), q.model.output.begin() + f * result) &&
        bool(alone.record.flags & PCP_CPL_FLAG_CRC_OK) == pass &&
        std::equal(alone.codeword.begin(), alone.codeword.end(), q.model.codeword.begin() + f * length);
    check(same, "%s: frame %d of the model's packed job differs from the frame decoded alone", q.what.c_str(), f);
    if (q.sent[f].noiseless && !(q.desc.flags & PCP_FLAG_PUNCTURE))
      check(alone.codeword == q.sent[f].codeword, "%s: the model does not decode noiseless frame %d", q.what.c_str(),
            f);
  }
}

// places the job's buffers, takes its record and output from the model and writes the descriptor with
// FRAMES; byte is what goes to 0x0D when it differs from F - 1, and pack_en the PACK_EN it meets
Queued queue(DataEnv& env, const std::vector<uint8_t>& frozen, Descriptor d, const std::vector<Sent>& sent,
             const std::string& what, const Layout& layout = Layout(), bool pack_en = true, int byte = -1) {
  env.make_room(true);
  Queued q;
  q.sent = sent;
  d.frames = uint8_t(byte >= 0 ? byte : int(sent.size()) - 1);
  q.frames = frame_count(d, pack_en);
  d.tag = q.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  char text[48];
  std::snprintf(text, sizeof text, " F=%d", q.frames);
  q.what = name(what.c_str(), d) + text;

  const std::vector<uint8_t> mask = pack_bits(frozen);
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  std::vector<uint8_t> input;
  for (const Sent& s : sent) input.insert(input.end(), s.input.begin(), s.input.end());
  if (input.size() < decode_in_bytes(d, q.frames))
    fatal("%s: %zu input bytes for %d frames of E = %u", q.what.c_str(), input.size(), q.frames, d.e);
  if (layout.in_cuts.empty())
    d.in_addr = env.place(input, input.size(), d.flags & PCP_FLAG_IN_SG, 3, &q.in);
  else
    d.in_addr = q.list_addr = place_cuts(env, input, layout.in_cuts, &q.in);
  if (layout.input_gap) env.heap += layout.input_gap;
  q.desc = d;
  q.model = decode_job(d, 0, mask, input, {}, target(), pack_en);
  if (!q.model.modelled) fatal("%s: the model does not cover this job", q.what.c_str());
  check_model_frames(q, mask);
  q.result = q.model.record.status == ST_OK ? Result::exact : Result::untouched;

  const size_t out_len = decode_out_bytes(d, std::max(1, std::min(q.frames, FRAMES_MAX)));
  if (layout.out_cuts.empty())
    d.out_addr = env.place({}, out_len, d.flags & PCP_FLAG_OUT_SG, 3, &q.out);
  else
    d.out_addr = place_cuts(env, {}, layout.out_cuts, &q.out);
  q.desc = d;

  Expect e;
  e.record = q.model.record;
  e.output = q.model.output;
  e.bound = q.model.bound;
  e.check_output = false;
  q.index = env.put(true, d, e);
  env.mem.wr8(env.entry_addr(env.dec, q.index, kDescBytes) + PCP_DESC_FRAMES, d.frames);
  env.n_of_tag[d.tag] = 1u << d.n_log2;
  env.crc_of_tag[d.tag] = d.crc_len;
  env.list_of_tag[d.tag] = d.list_size;
  JobInfo& j = env.info[d.tag];
  j.decode = true;
  j.bound = q.model.bound;
  j.info_bits = d.k - d.crc_len;
  j.what = q.what;
  j.start_cycle = env.tb.cycle();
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

bool guards_kept(DataEnv& env, const Pieces& pieces) {
  bool kept = true;
  for (auto& piece : pieces)
    for (unsigned i = 0; i < 16; ++i)
      kept = kept && env.mem.rd8(piece.first - 16 + i) == kFill && env.mem.rd8(piece.first + piece.second + i) == kFill;
  return kept;
}

// The environment checks every record field against the model as the record arrives. This adds the
// job's name to a wrong status, each frame's result bytes and CRC_PASS bit, and the bytes around
// the result buffer.
bool check_job(DataEnv& env, const Queued& q) {
  const Completion* c = env.record_of(q.tag);
  if (!c) {
    fail("%s: no record", q.what.c_str());
    return false;
  }
  check(guards_kept(env, q.out), "%s: bytes next to the result buffer were written", q.what.c_str());
  const std::vector<uint8_t> seen = contents(env, q.out);
  if (q.result == Result::untouched) {
    const size_t written = size_t(std::count_if(seen.begin(), seen.end(), [](uint8_t b) { return b != kFill; }));
    check(written == 0, "%s: %s job left %zu bytes in its result buffer", q.what.c_str(),
          status_name(c->status).c_str(), written);
    return true;
  }
  if (q.result == Result::undefined) return true;
  if (c->status != ST_OK) {
    fail("%s: STATUS %s, expected OK%s", q.what.c_str(), status_name(c->status).c_str(), hint(c->status).c_str());
    return false;
  }
  const size_t result = decode_out_bytes(q.desc, 1);
  unsigned wrong = 0;
  for (int f = 0; f < q.frames; ++f) {
    for (size_t b = 0; b < result; ++b) {
      const size_t at = size_t(f) * result + b;
      if (seen.at(at) == q.model.output.at(at)) continue;
      if (++wrong <= 4)
        fail("%s: frame %d, result byte %zu (buffer byte %zu) is %02x, expected %02x as the frame decoded alone",
             q.what.c_str(), f, b, at, seen[at], q.model.output[at]);
      break;
    }
  }
  check(wrong == 0, "%s: %u of %d frames with a wrong result", q.what.c_str(), wrong, q.frames);
  for (int f = 0; f < q.frames; ++f)
    check((c->crc_pass >> f & 1) == (q.model.record.crc_pass >> f & 1),
          "%s: CRC_PASS bit %d is %u, the frame decoded alone %s its CRC", q.what.c_str(), f, c->crc_pass >> f & 1,
          (q.model.record.crc_pass >> f & 1) ? "passes" : "fails");
  note("%s: decode cycles %u, packed bound %llu, ratio %.3f, select %u", q.what.c_str(), c->cycles,
       (unsigned long long)q.model.bound, double(c->cycles) / double(q.model.bound), c->select_cycles);
  return wrong == 0;
}

void finish(DataEnv& env, const std::vector<Queued>& jobs, uint64_t limit = kLimit) {
  env.doorbell(true);
  env.finish(limit);
  for (const Queued& q : jobs) check_job(env, q);
}

// kind and length of the last leaf in preorder; the right half of a REP-SPC node is an SPC leaf of 4
struct Leaf {
  uint8_t kind = REC_INTERNAL;
  size_t length = 0;
  bool in_repspc = false;
};

Leaf last_leaf(const std::vector<uint8_t>& records, size_t& next, size_t length) {
  const uint8_t kind = records.at(next++);
  if (kind == REC_INTERNAL) {
    last_leaf(records, next, length / 2);
    return last_leaf(records, next, length / 2);
  }
  if (kind == REC_REPSPC) return {REC_SPC, 4, true};
  return {kind, length, false};
}

Leaf last_leaf(const std::vector<uint8_t>& frozen) {
  size_t next = 0;
  return last_leaf(compile_profile(frozen), next, frozen.size());
}

// Walks the right spine from the channel LLRs with the partial sums of the decoded codeword, down to
// the last leaf, an SPC node of the given length. Its parity flip is applied when the hard decisions
// of its LLRs have odd parity. consistent tells whether the leaf's bits in the codeword are those
// decisions with the flip on the least reliable bit, lowest index first.
bool last_spc_flips(const std::vector<int8_t>& channel, const std::vector<uint8_t>& codeword, size_t leaf,
                    bool* consistent) {
  std::vector<int> alpha(channel.begin(), channel.end());
  std::vector<uint8_t> x = codeword;
  while (alpha.size() > leaf) {
    const size_t half = alpha.size() / 2;
    std::vector<int> next(half);
    for (size_t i = 0; i < half; ++i) next[i] = g_sum(alpha[i], alpha[i + half], x[i] ^ x[i + half]);
    alpha.swap(next);
    x.erase(x.begin(), x.begin() + long(half));
  }
  unsigned parity = 0;
  size_t weakest = 0;
  std::vector<uint8_t> hard(leaf);
  for (size_t i = 0; i < leaf; ++i) {
    hard[i] = alpha[i] < 0;
    parity ^= hard[i];
    if (std::abs(alpha[i]) < std::abs(alpha[weakest])) weakest = i;
  }
  if (parity) hard[weakest] ^= 1;
  *consistent = hard == x;
  return parity;
}

// frames at the given Eb/N0 whose outcome in the model is the one asked for
bool search_frame(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, double ebn0_db,
                  const std::function<int(const Sent&, const DecodeJob&)>& kind, int wanted, Sent* found) {
  const std::vector<uint8_t> mask = pack_bits(frozen);
  for (int trial = 0; trial < 2000; ++trial) {
    Sent s = make_frame(env, frozen, d, Channel::noisy, ebn0_db);
    const DecodeJob alone = decode_job(d, 0, mask, s.input, {}, target(), false);
    if (alone.record.status == ST_OK && kind(s, alone) == wanted) {
      *found = s;
      return true;
    }
  }
  return false;
}

// a pattern of outcomes over the frames with at least one of each
std::vector<int> mixed_pattern(DataEnv& env, int frames) {
  std::vector<int> pattern(static_cast<size_t>(frames), 0);
  for (auto& p : pattern) p = int(env.rng() % 2);
  const size_t zero = env.rng() % size_t(frames);
  pattern[zero] = 0;
  pattern[(zero + 1 + env.rng() % size_t(frames - 1)) % size_t(frames)] = 1;
  return pattern;
}

// beats of LLR reads taken at the port
struct LlrBeats {
  uint64_t count = 0;
  void attach(DataEnv& env) {
    env.tb.on_before_edge([this, &env] {
      Top* top = env.top();
      if (top->m_axi_rvalid_i && top->m_axi_rready_o && top->m_axi_rid_i == kLlrId) ++count;
    });
  }
};

uint64_t beats_of(const Pieces& pieces) {
  uint64_t beats = 0;
  for (auto& piece : pieces) beats += (piece.first + piece.second + 15) / 16 - piece.first / 16;
  return beats;
}

bool wait_beats(DataEnv& env, const LlrBeats& beats, uint64_t target_count, const std::string& what) {
  const uint64_t end = env.tb.cycle() + 400000;
  while (beats.count < target_count) {
    if (env.tb.cycle() > end) {
      fail("%s: %llu of %llu LLR beats after 400000 cycles", what.c_str(), (unsigned long long)beats.count,
           (unsigned long long)target_count);
      return false;
    }
    env.tb.step();
  }
  return true;
}

// a job of the build without packed decode: the one check left is its status
bool rejected_only(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d, const std::vector<Sent>& sent,
                   const std::string& what) {
  if (packed_decode()) return false;
  env.mem.clear_log();
  std::vector<Queued> jobs{queue(env, frozen, d, sent, what)};
  finish(env, jobs);
  env.check_ring_accesses_only(what.c_str());
  note("%s: packed decode is not accepted in this build", what.c_str());
  return true;
}

// the cycles of a packed job run alone: from its last LLR beat, its decode and its selection
struct Span {
  uint64_t cycles = 0;
  uint64_t select = 0;
};

bool calibrate(DataEnv& env, const std::vector<uint8_t>& frozen, const Descriptor& d,
               const std::vector<Sent>& sent, const std::string& what, Span* span) {
  std::vector<Queued> jobs{queue(env, frozen, d, sent, what + ", alone")};
  finish(env, jobs);
  const Completion* c = env.record_of(jobs[0].tag);
  if (!c || c->status != ST_OK) {
    fail("%s: the job run alone did not complete OK, so no abort or reset point can be placed", what.c_str());
    return false;
  }
  span->cycles = c->cycles;
  span->select = c->select_cycles;
  return true;
}

std::vector<uint8_t> with_tail(std::vector<uint8_t> frozen, const std::vector<uint8_t>& tail) {
  std::copy(tail.begin(), tail.end(), frozen.end() - long(tail.size()));
  return frozen;
}

}  // namespace

// noiseless packed jobs at every length the packed limit allows, with F of 2, 3, 7, 31 and 32,
// random K, with and without a CRC
PCP_TEST(packed_noiseless_every_n) {
  DataEnv env;
  start_packed(env, 6, 7);
  unsigned count = 0;
  for (int n = 5; n <= 12; ++n) {
    std::vector<Queued> jobs;
    for (int frames : {2, 3, 7, 31, 32}) {
      if (!frames_fit(n, frames)) continue;
      const int length = 1 << n;
      const int k = 1 + int(env.rng() % unsigned(length));
      const int crc_len = count++ % 2 == 0 && k > 1 ? 1 + int(env.rng() % unsigned(std::min(24, k - 1))) : 0;
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, double(env.rng() % 9) / 2.0 - 1.0);
      const Descriptor d = code_desc(n, k, length, crc_len);
      jobs.push_back(queue(env, frozen, d, make_frames(env, frozen, d, frames, Channel::noiseless), "noiseless packed"));
    }
    finish(env, jobs);
  }

  // payloads of whole words of the selector, with and without a CRC, so that a frame's last
  // word brings no new bit
  std::vector<Queued> whole;
  const int lanes = build().lanes;
  for (const auto& [n, crc_len] : {std::pair<int, int>{7, 0}, std::pair<int, int>{8, 11}}) {
    const int k = 2 * lanes + crc_len;
    if (k > (1 << n) || !frames_fit(n, 3)) continue;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 1.0);
    const Descriptor d = code_desc(n, k, 1 << n, crc_len);
    whole.push_back(queue(env, frozen, d, make_frames(env, frozen, d, 3, Channel::noiseless), "whole-word payloads"));
  }
  // and a frame whose payload fills the first codeword word exactly while the second word holds
  // only the CRC, so that the payload ends on a word before the frame's last word
  {
    const int n = lanes == 64 ? 7 : 5;
    const int crc_len = 8;
    std::vector<uint8_t> frozen(size_t(1) << n, 1);
    for (int i = 0; i < lanes + crc_len; ++i) frozen[size_t(i)] = 0;
    const Descriptor d = code_desc(n, lanes + crc_len, 1 << n, crc_len);
    if (frames_fit(n, 3))
      whole.push_back(queue(env, frozen, d, make_frames(env, frozen, d, 3, Channel::noiseless), "payload of one word"));
  }
  check(!whole.empty(), "no whole-word payload fits this build");
  finish(env, whole);
}

// DR-40: REP, SPC and rate-1 roots packed at N = 32 and 64, with strong and noisy frames side by side
PCP_TEST(packed_leaf_roots) {
  DataEnv env;
  start_packed(env, 6, 7);
  std::vector<Queued> jobs;
  for (int n : {5, 6}) {
    const int length = 1 << n;
    struct Root {
      int k;
      uint8_t kind;
      int crc_len;
    };
    for (const Root& root : {Root{1, REC_REP, 0}, Root{length - 1, REC_SPC, 5}, Root{length, REC_RATE1, 8}}) {
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, root.k, 2.0);
      const uint8_t first = compile_profile(frozen)[0];
      check(first == root.kind, "(%d, %d): root record %u, expected %u", length, root.k, first, root.kind);
      for (int frames : {2, 3, 32}) {
        if (!frames_fit(n, frames)) continue;
        const Descriptor d = code_desc(n, root.k, length, frames == 3 ? 0 : root.crc_len);
        jobs.push_back(queue(env, frozen, d, mixed_frames(env, frozen, d, frames, root.k == 1 ? -2.0 : 1.0),
                             "packed leaf root"));
      }
    }
  }
  finish(env, jobs);
}

// DR-39: frames ending in SPC leaves of 8, of 4 and of 4 inside a REP-SPC node, with the leaf's parity
// flip in some frames and not in others
PCP_TEST(packed_spc_flips) {
  DataEnv env;
  start_packed(env, 6, 7);
  struct Shape {
    int n;
    std::vector<uint8_t> tail;
    size_t leaf;
    bool in_repspc;
    int crc_len;
  };
  const Shape shapes[] = {
      {5, {1, 0, 0, 0, 0, 0, 0, 0}, 8, false, 0},
      {5, {1, 1, 1, 1, 1, 0, 0, 0}, 4, false, 3},
      {6, {1, 1, 1, 0, 1, 0, 0, 0}, 4, true, 0},
      {7, {1, 0, 0, 0, 0, 0, 0, 0}, 8, false, 6},
      {6, {1, 1, 1, 1, 1, 0, 0, 0}, 4, false, 0},
  };
  std::vector<Queued> jobs;
  unsigned shape_index = 0;
  for (const Shape& shape : shapes) {
    const std::vector<uint8_t> frozen = with_tail(frozen_bhattacharyya(shape.n, 1 << (shape.n - 1), 2.0), shape.tail);
    const Leaf leaf = last_leaf(frozen);
    if (!check(leaf.kind == REC_SPC && leaf.length == shape.leaf && leaf.in_repspc == shape.in_repspc,
               "N = %d: last leaf kind %u of %zu, expected SPC of %zu", 1 << shape.n, leaf.kind, leaf.length,
               shape.leaf))
      continue;
    const int k = mask_weight(frozen);
    const Descriptor d = code_desc(shape.n, k, 1 << shape.n, shape.crc_len);
    bool consistent = true;
    auto flips = [&](const Sent& s, const DecodeJob& alone) {
      const std::vector<int8_t> channel = front_end(as_llrs(s.input), shape.n, d.e, false);
      bool same = true;
      const bool flip = last_spc_flips(channel, alone.codeword, shape.leaf, &same);
      consistent = consistent && same;
      return int(flip);
    };
    const int frame_counts[] = {4, 7, 32};
    for (int frames : frame_counts) {
      if (!frames_fit(shape.n, frames)) continue;
      const std::vector<int> pattern = mixed_pattern(env, frames);
      std::vector<Sent> sent;
      for (int want : pattern) {
        Sent s;
        if (!search_frame(env, frozen, d, shape_index % 2 ? 1.0 : 2.0, flips, want, &s))
          fatal("N = %d: no frame %s the last SPC leaf's parity found", 1 << shape.n, want ? "flipping" : "keeping");
        sent.push_back(s);
      }
      jobs.push_back(queue(env, frozen, d, sent, "packed SPC flips"));
      note("%s: last leaf SPC of %zu, flips in %d of %d frames", jobs.back().what.c_str(), shape.leaf,
           int(std::count(pattern.begin(), pattern.end(), 1)), frames);
    }
    check(consistent, "N = %d: the spine walk disagrees with the model's SPC leaf", 1 << shape.n);
    ++shape_index;
  }
  finish(env, jobs);
}

// noisy jobs whose frames pass and fail their CRC in a mixed pattern, so CRC_OK is clear, beside jobs
// whose frames all pass or all fail
PCP_TEST(packed_crc_mixed) {
  DataEnv env;
  start_packed(env, 5, 6);
  struct Shape {
    int n;
    int k;
    int crc_len;
    int frames;
    double ebn0_db;
  };
  const Shape shapes[] = {{5, 16, 6, 32, 1.0}, {6, 32, 11, 13, 1.0}, {7, 64, 11, 32, 1.0}, {8, 128, 11, 9, 1.0},
                          {10, 512, 11, 5, 1.25}};
  std::vector<Queued> jobs;
  for (const Shape& shape : shapes) {
    if (!frames_fit(shape.n, shape.frames)) continue;
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(shape.n, shape.k, 2.0);
    const Descriptor d = code_desc(shape.n, shape.k, 1 << shape.n, shape.crc_len);
    auto passes = [](const Sent&, const DecodeJob& alone) { return int(bool(alone.record.flags & PCP_CPL_FLAG_CRC_OK)); };
    std::vector<std::vector<int>> patterns{mixed_pattern(env, shape.frames)};
    if (shape.n == 6 || shape.n == 10) patterns.push_back(std::vector<int>(size_t(shape.frames), 1));
    if (shape.n == 7) patterns.push_back(std::vector<int>(size_t(shape.frames), 0));
    for (const std::vector<int>& pattern : patterns) {
      std::vector<Sent> sent;
      for (int want : pattern) {
        Sent s;
        if (!search_frame(env, frozen, d, want ? shape.ebn0_db + 1.0 : shape.ebn0_db - 0.5, passes, want, &s))
          fatal("(%d, %d): no frame found that %s its CRC", 1 << shape.n, shape.k, want ? "passes" : "fails");
        sent.push_back(s);
      }
      jobs.push_back(queue(env, frozen, d, sent, "packed CRC outcomes"));
      const uint32_t pass = jobs.back().model.record.crc_pass;
      note("%s: model CRC_PASS %08x, CRC_OK %u", jobs.back().what.c_str(), pass,
           jobs.back().model.record.flags & PCP_CPL_FLAG_CRC_OK);
    }
  }
  finish(env, jobs);
}

// E below 16 so that one beat holds several frames, odd E with shortening, puncturing, OUT_CODEWORD,
// and scatter lists whose entries split frames
PCP_TEST(packed_rate_matching) {
  DataEnv env;
  start_packed(env, 5, 6);
  struct Shape {
    int n;
    int k;
    int e;
    int crc_len;
    uint16_t flags;
    int frames;
    bool split;
  };
  const uint16_t punct = PCP_FLAG_PUNCTURE, cw = PCP_FLAG_OUT_CODEWORD, sg = PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG;
  const Shape shapes[] = {
      {5, 5, 9, 0, 0, 32, false},         {5, 10, 13, 3, 0, 31, false},        {5, 7, 15, 0, cw, 7, false},
      {5, 11, 13, 4, sg, 32, true},       {5, 6, 11, 0, uint16_t(sg | cw), 9, true},
      {6, 30, 51, 6, 0, 9, false},        {8, 100, 201, 11, 0, 5, false},      {5, 12, 20, 0, punct, 32, false},
      {7, 50, 99, 6, punct, 6, false},    {6, 40, 64, 6, cw, 13, false},       {7, 60, 111, 0, cw, 3, false},
      {8, 128, 256, 11, uint16_t(sg | cw), 6, true}, {7, 64, 101, 6, uint16_t(punct | sg), 17, true},
  };
  std::vector<Queued> jobs;
  for (const Shape& shape : shapes) {
    if (!frames_fit(shape.n, shape.frames)) continue;
    const bool puncture = shape.flags & PCP_FLAG_PUNCTURE;
    const std::vector<uint8_t> frozen = rate_matched_mask(shape.n, shape.k, shape.e, puncture, 2.0);
    const Descriptor d = code_desc(shape.n, shape.k, shape.e, shape.crc_len, shape.flags);
    Layout layout;
    if (shape.split) {
      layout.in_cuts = splitting_cuts(env, size_t(shape.e) * shape.frames, size_t(shape.e));
      const size_t result = decode_out_bytes(d, 1);
      layout.out_cuts = splitting_cuts(env, result * shape.frames, result);
    }
    jobs.push_back(queue(env, frozen, d, mixed_frames(env, frozen, d, shape.frames, 2.0), "packed rate matching", layout));
    if (shape.split)
      note("%s: %zu input and %zu result pieces", jobs.back().what.c_str(), layout.in_cuts.size(),
           layout.out_cuts.size());
  }
  finish(env, jobs);
  for (const Queued& q : jobs) {
    const Completion* c = env.record_of(q.tag);
    if (!c || c->status != ST_OK || !(q.desc.flags & PCP_FLAG_OUT_CODEWORD) || (q.desc.flags & PCP_FLAG_PUNCTURE))
      continue;
    const std::vector<uint8_t> frozen = rate_matched_mask(q.desc.n_log2, q.desc.k, q.desc.e, false, 2.0);
    const std::vector<uint8_t> seen = contents(env, q.out);
    const size_t result = decode_out_bytes(q.desc, 1);
    for (int f = 0; f < q.frames; ++f)
      check_codeword(std::vector<uint8_t>(seen.begin() + long(f * result), seen.begin() + long((f + 1) * result)),
                     frozen, q.what + ", frame " + std::to_string(f));
  }
}

// DR-42 in the build with packed decode: byte 0x0D with PACK_EN clear is ignored, and no read passes
// the input of one frame; with PACK_EN set the same descriptors are checked against the model
PCP_TEST(packed_frames_byte_enabled) {
  DataEnv env;
  env.power_on();
  env.start(5, 3, 6, kRings);
  cap_shows_packed(env);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.5);
  const std::vector<uint8_t> shortened = rate_matched_mask(8, 100, 201, false, 2.0);
  struct Kind {
    const char* what;
    Descriptor desc;
    const std::vector<uint8_t>* frozen;
  };
  const Kind kinds[] = {
      {"decode with a 63-byte result", code_desc(10, 512, 1024, 8), &frozen},
      {"OUT_CODEWORD", code_desc(10, 512, 1024, 8, PCP_FLAG_OUT_CODEWORD), &frozen},
      {"shortened, scatter lists", code_desc(8, 100, 201, 6, PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG), &shortened},
      {"list decode L = 4", code_desc(10, 512, 1024, 8, 0, 4), &frozen},
      {"adaptive Lmax = 2", code_desc(10, 512, 1024, 8, PCP_FLAG_ADAPTIVE, 2), &frozen},
      {"Chase T = 2 P = 4", code_desc(10, 512, 1024, 8, chase_flags(2, 4)), &frozen},
  };
  for (bool pack_en : {false, true}) {
    env.wait_idle();
    env.wr(PCP_CTRL, pack_en ? kPacking : kRings);
    std::vector<Queued> jobs;
    std::vector<int> handles;
    for (const Kind& kind : kinds) {
      std::vector<Sent> sent = mixed_frames(env, *kind.frozen, kind.desc, pack_en ? 4 : 1, 2.5);
      // a read of a beat past the job's own input answers with an error
      Layout layout;
      layout.input_gap = 4096;
      jobs.push_back(queue(env, *kind.frozen, kind.desc, sent, std::string(kind.what) + ", byte 0x0D 03", layout,
                           pack_en, 3));
      if (!(kind.desc.flags & PCP_FLAG_IN_SG)) {
        const uint64_t end = (jobs.back().in[0].first + jobs.back().in[0].second + 15) & ~uint64_t(15);
        handles.push_back(env.mem.add_error(end, 4000, RESP_SLVERR, true, false));
      }
    }
    finish(env, jobs);
    for (int handle : handles) env.mem.remove_error(handle);
    for (const Queued& q : jobs)
      note("%s with PACK_EN %d: model %s", q.what.c_str(), int(pack_en), status_name(q.model.record.status).c_str());
  }
}

// aborts in the load, at points through the decode (packed steps into children below a word and
// steps issued once a frame), and in selection, each followed by a job that decodes exactly
PCP_TEST(packed_aborts) {
  DataEnv env;
  LlrBeats beats;
  beats.attach(env);
  start_packed(env, 5, 6);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(8, 128, 2.0);
  const Descriptor d = code_desc(8, 128, 256, 11);
  const std::vector<uint8_t> other = frozen_bhattacharyya(6, 32, 2.0);
  const Descriptor behind = code_desc(6, 32, 64, 6);
  const std::vector<Sent> sent = mixed_frames(env, frozen, d, 16, 1.5);
  if (rejected_only(env, frozen, d, sent, "packed job to abort")) return;
  Span span;
  if (!calibrate(env, frozen, d, sent, "packed job to abort", &span)) return;

  // the point of each abort: 0 in the load, 1 to 7 through the decode, 8 in selection
  unsigned aborted = 0, selection_ok = 0;
  for (unsigned point = 0; point <= 8; ++point) {
    const std::string what = "packed abort at point " + std::to_string(point);
    const uint64_t from = beats.count;
    std::vector<Queued> jobs{queue(env, frozen, d, sent, what)};
    jobs.push_back(queue(env, other, behind, mixed_frames(env, other, behind, 32, 2.0), what + ", job behind it"));
    Expect& expect = env.dec_expect[env.dec_expect.size() - 2];
    const bool either = point == 8;
    expect.status_either_ok_or_aborted = either;
    if (!either) {
      expect.record.status = ST_ABORTED;
      expect.record.flags = 0;
      expect.record.crc_pass = 0;
      expect.any_attempts = true;
      jobs[0].result = Result::untouched;
    }
    env.doorbell(true);
    const uint64_t need = beats_of(jobs[0].in);
    if (!wait_beats(env, beats, from + (point == 0 ? need / 2 : need), what)) return;
    if (point > 0 && point < 8) env.tb.step(unsigned(kDecodeStart + span.cycles * (2 * point - 1) / 14));
    if (point == 8) env.tb.step(unsigned(kDecodeStart + span.cycles + span.select / 2));
    env.wr(PCP_DEC_ABORT, jobs[0].index);
    env.finish(kLimit);
    const Completion* c = env.record_of(jobs[0].tag);
    if (either && c && c->status == ST_ABORTED) jobs[0].result = Result::untouched;
    if (c && c->status == ST_ABORTED) ++aborted;
    if (either && c && c->status == ST_OK) ++selection_ok;
    for (const Queued& q : jobs) check_job(env, q);
  }
  note("packed aborts: %u ABORTED, the selection point %s", aborted, selection_ok ? "completed OK" : "ABORTED");
}

// DMA errors on the input, its scatter list and the result write, and a zero-length input entry,
// each followed by a job that decodes exactly
PCP_TEST(packed_dma_errors) {
  DataEnv env;
  start_packed(env, 5, 6);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(7, 64, 2.0);
  const Descriptor plain = code_desc(7, 64, 128, 6);
  const Descriptor listed = code_desc(7, 64, 128, 6, PCP_FLAG_IN_SG | PCP_FLAG_OUT_SG);
  const std::vector<uint8_t> other = frozen_bhattacharyya(5, 16, 2.0);
  const Descriptor behind = code_desc(5, 16, 32, 6);
  const int frames = 20;
  enum Case { input_first, input_last, input_list, input_zero, result_first, result_last, result_list, cases };
  static const char* names[] = {"read error in frame 0", "read error in the last frame", "error on an input list entry",
                                "zero-length input entry", "write error in frame 0", "write error in the last frame",
                                "error on a result list entry"};
  for (int which = 0; which < cases; ++which) {
    const Descriptor d = which == input_list || which == input_zero || which == result_list ? listed : plain;
    const std::string what = std::string("packed ") + names[which];
    const std::vector<Sent> sent = mixed_frames(env, frozen, d, frames, 2.0);
    Layout layout;
    if (d.flags & PCP_FLAG_IN_SG) {
      layout.in_cuts = splitting_cuts(env, size_t(d.e) * frames, d.e);
      if (which == input_zero) layout.in_cuts.insert(layout.in_cuts.begin() + long(layout.in_cuts.size() / 2), 0);
      const size_t result = decode_out_bytes(d, 1);
      layout.out_cuts = splitting_cuts(env, result * frames, result);
    }
    std::vector<Queued> jobs{queue(env, frozen, d, sent, what, layout)};
    jobs.push_back(queue(env, other, behind, mixed_frames(env, other, behind, 32, 2.0), what + ", job behind it"));
    Queued& q = jobs[0];
    if (q.model.record.status != ST_OK) {
      finish(env, jobs);
      continue;
    }
    Expect& expect = env.dec_expect[env.dec_expect.size() - 2];
    expect.record.status = which == input_zero ? ST_SG_ERROR : ST_DMA_ERROR;
    expect.record.flags = 0;
    expect.record.crc_pass = 0;
    const bool read = which <= input_zero;
    expect.record.list_used = read ? 0 : 1;
    expect.record.attempts = read ? 0 : 1;
    expect.any_attempts = which == result_list;
    q.result = read ? Result::untouched : Result::undefined;
    int handle = -1;
    const size_t result = decode_out_bytes(d, 1);
    const uint64_t in_at = q.desc.in_addr;
    switch (which) {
      case input_first:
        handle = env.mem.add_error(in_at + 5, 8, RESP_SLVERR, true, false);
        break;
      case input_last:
        handle = env.mem.add_error(in_at + uint64_t(d.e) * (frames - 1) + 40, 16, RESP_DECERR, true, false);
        break;
      case input_list:
        handle = env.mem.add_error(q.list_addr + kSgBytes * (layout.in_cuts.size() / 2), kSgBytes, RESP_SLVERR, true,
                                   false);
        break;
      case result_first:
        handle = env.mem.add_error(q.out[0].first + 1, 1, RESP_SLVERR, false, true);
        break;
      case result_last:
        handle = env.mem.add_error(q.out[0].first + result * (frames - 1), 1, RESP_DECERR, false, true);
        break;
      case result_list:
        handle = env.mem.add_error(q.desc.out_addr + kSgBytes * (layout.out_cuts.size() / 2), kSgBytes, RESP_SLVERR,
                                   true, false);
        break;
      default:
        break;
    }
    finish(env, jobs);
    if (handle >= 0) env.mem.remove_error(handle);
  }
}

// back to back with every LLR saturated, switching length and profile: a packed job at N = 32, an
// L = 32 job at N = 1,024 and an L = 1 job at N = 32,768, then the same in the other order
PCP_TEST(packed_back_to_back) {
  DataEnv env(AxiMemConfig::stress(), 40000000);
  start_packed(env, 4, 5);
  const std::vector<uint8_t> packed_frozen = frozen_bhattacharyya(5, 16, 2.0);
  const Descriptor packed = code_desc(5, 16, 32, 6);
  const std::vector<uint8_t> list_frozen = frozen_bhattacharyya(10, 512, 2.5);
  const Descriptor list = code_desc(10, 512, 1024, 11, 0, 32);
  const std::vector<uint8_t> long_frozen = frozen_bhattacharyya(15, 29492, 4.5);
  const Descriptor single = code_desc(15, 29492, 1 << 15, 0);
  std::vector<Queued> jobs;
  auto saturated = [&](const std::vector<uint8_t>& frozen, const Descriptor& d, const char* what) {
    const Sent s = make_frame(env, frozen, d, Channel::saturated);
    env.decode(frozen, d, s.input, false, name(what, d));
    if (env.last_decode.record.status == ST_OK)
      check(env.last_decode.codeword == s.codeword, "%s: the model does not decode its saturated frame",
            name(what, d).c_str());
  };
  for (bool forward : {true, false}) {
    if (forward) {
      jobs.push_back(queue(env, packed_frozen, packed, make_frames(env, packed_frozen, packed, 32, Channel::saturated),
                           "packed saturated, first"));
      saturated(list_frozen, list, "L = 32 saturated");
      saturated(long_frozen, single, "N = 32768 saturated");
    } else {
      saturated(long_frozen, single, "N = 32768 saturated");
      saturated(list_frozen, list, "L = 32 saturated");
      jobs.push_back(queue(env, packed_frozen, packed, make_frames(env, packed_frozen, packed, 32, Channel::saturated),
                           "packed saturated, last"));
    }
  }
  finish(env, jobs, 20000000);
}

// reset of block and memory in the load, the decode and the selection of a packed job, and of the
// block alone after STOP and IDLE, each with an access in the first cycle after reset
PCP_TEST(packed_reset) {
  DataEnv env;
  LlrBeats beats;
  beats.attach(env);
  start_packed(env, 4, 5);
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(7, 64, 2.0);
  const Descriptor d = code_desc(7, 64, 128, 6);
  const std::vector<uint8_t> other = frozen_bhattacharyya(5, 16, 2.0);
  const Descriptor behind = code_desc(5, 16, 32, 6);
  const std::vector<Sent> sent = mixed_frames(env, frozen, d, 32, 1.5);
  if (rejected_only(env, frozen, d, sent, "packed job to reset")) return;
  Span span;
  if (!calibrate(env, frozen, d, sent, "packed job to reset", &span)) return;

  auto after_reset = [&](const std::string& what) {
    env.mem.clear_log();
    env.cpl.cons = 0;
    check(!env.top()->irq_o, "%s: irq_o after reset", what.c_str());
    PCP_CHECK_EQ(env.rd(PCP_IRQ_STATUS), 0, "IRQ_STATUS after reset");
    PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after reset");
    PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 0, "DEC_CONS after reset");
    PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD after reset");
    env.tb.step(300);
    check(env.mem.log().empty(), "%s: %zu bursts after reset with the rings disabled", what.c_str(),
          env.mem.log().size());
    env.start(4, 3, 5, kPacking);
    std::vector<Queued> jobs{queue(env, frozen, d, sent, what + ", after the reset")};
    jobs.push_back(queue(env, other, behind, mixed_frames(env, other, behind, 32, 2.0), what + ", second after it"));
    finish(env, jobs);
  };

  // block and memory together: in the load, at two points of the decode, in selection
  for (unsigned point = 0; point < 4; ++point) {
    const std::string what = "packed reset of block and memory at point " + std::to_string(point);
    const uint64_t from = beats.count;
    std::vector<Queued> jobs{queue(env, frozen, d, sent, what)};
    jobs.push_back(queue(env, other, behind, mixed_frames(env, other, behind, 32, 2.0), what + ", job behind it"));
    env.doorbell(true);
    const uint64_t need = beats_of(jobs[0].in);
    if (!wait_beats(env, beats, from + (point == 0 ? need / 2 : need), what)) return;
    if (point == 1 || point == 2) env.tb.step(unsigned(kDecodeStart + span.cycles * (2 * point - 1) / 4));
    if (point == 3) env.tb.step(unsigned(kDecodeStart + span.cycles + span.select / 2));
    enter_release(env, true, 1 + unsigned(env.rng() % 3));
    first_access(env, false, point % 2 ? PCP_STATUS : PCP_DEC_RING + PCP_RING_CONS, 0, (what + ", first read").c_str());
    PCP_CHECK_EQ(env.axil.read_data(), point % 2 ? PCP_STATUS_IDLE : 0, "first read after a reset in a packed job");
    env.dec_expect.clear();
    env.enc_expect.clear();
    after_reset(what);
  }

  // STOP while a packed job decodes, IDLE, then the block alone
  for (unsigned round = 0; round < 2; ++round) {
    const std::string what = "packed job stopped, round " + std::to_string(round);
    const uint64_t from = beats.count;
    std::vector<Queued> jobs{queue(env, frozen, d, sent, what)};
    jobs.push_back(queue(env, other, behind, mixed_frames(env, other, behind, 32, 2.0), what + ", job behind it"));
    env.doorbell(true);
    if (!wait_beats(env, beats, from + beats_of(jobs[0].in), what)) return;
    env.tb.step(unsigned(kDecodeStart + span.cycles / 3));
    env.wr(PCP_CTRL, kPacking | PCP_CTRL_STOP);
    env.wait_idle(kLimit);
    check(env.mem.idle(), "%s: bursts outstanding with IDLE set", what.c_str());
    env.drain();
    check(env.record_of(jobs[0].tag) != nullptr, "%s: IDLE set before the record of the packed job", what.c_str());

    // the job behind it may not have been fetched before STOP
    env.wr(PCP_CTRL, kPacking);
    finish(env, jobs);
    env.wr(PCP_CTRL, kPacking | PCP_CTRL_STOP);
    env.wait_idle(kLimit);
    enter_release(env, false, 2 + round);
    first_access(env, false, round ? PCP_CTRL : PCP_CPL_RING + PCP_RING_PROD, 0, (what + ", first read").c_str());
    PCP_CHECK_EQ(env.axil.read_data(), 0, "first read after a reset of the block alone");
    PCP_CHECK_EQ(env.rd(PCP_STATUS), PCP_STATUS_IDLE, "STATUS after a reset of the block alone");
    after_reset(what);
  }
}

// the layout build's geometry: 32 frames at N of 32, 64 and 128, which its N_MAX of 4,096 allows
PCP_TEST(packed_layout_frames) {
  DataEnv env;
  start_packed(env, 5, 6);
  std::vector<Queued> jobs;
  for (int n : {5, 6, 7}) {
    const int length = 1 << n;
    for (int round = 0; round < 2; ++round) {
      const int k = round == 0 ? length / 2 : 2 + int(env.rng() % unsigned(length - 2));
      const int crc_len = round == 0 ? (n == 5 ? 6 : 11) : 0;
      const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
      const Descriptor d = code_desc(n, k, length, crc_len, round ? PCP_FLAG_OUT_CODEWORD : 0);
      jobs.push_back(queue(env, frozen, d, mixed_frames(env, frozen, d, 32, 1.5), "packed 32 frames"));
    }
  }
  finish(env, jobs);
}
