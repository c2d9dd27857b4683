#include "prof_env.h"

using namespace pcp;

namespace {

constexpr uint64_t kJobLimit = 400000;

// masks

std::vector<uint8_t> random_mask(std::mt19937_64& rng, int n, int frozen_pct) {
  std::vector<uint8_t> m(size_t(1) << n);
  for (auto& b : m) b = int(rng() % 100) < frozen_pct;
  return m;
}

// a random tree of leaf patterns, so every record kind and long leaves appear
void tree_fill(std::mt19937_64& rng, std::vector<uint8_t>& m, size_t start, size_t len, int leaf_pct) {
  int pick = int(rng() % 100);
  bool leaf = len == 2 || pick < leaf_pct;
  if (!leaf) {
    tree_fill(rng, m, start, len / 2, leaf_pct + 4);
    tree_fill(rng, m, start + len / 2, len / 2, leaf_pct + 4);
    return;
  }
  int kind = int(rng() % 6);
  for (size_t i = 0; i < len; i++) {
    uint8_t f = 0;
    switch (kind) {
      case 0: f = 1; break;
      case 1: f = 0; break;
      case 2: f = i + 1 < len; break;
      case 3: f = (len >= 4) ? i == 0 : i + 1 < len; break;
      case 4:
        if (len == 8) {
          static const uint8_t rs[8] = {1, 1, 1, 0, 1, 0, 0, 0};
          f = rs[i];
        } else {
          f = rng() & 1;
        }
        break;
      default: f = (len == 2) ? i == 1 : (rng() & 1); break;
    }
    m[start + i] = f;
  }
}

std::vector<uint8_t> tree_mask(std::mt19937_64& rng, int n, int leaf_pct) {
  std::vector<uint8_t> m(size_t(1) << n);
  tree_fill(rng, m, 0, m.size(), leaf_pct);
  return m;
}

std::vector<uint8_t> uniform_mask(int n, uint8_t v) { return std::vector<uint8_t>(size_t(1) << n, v); }

// K = 1 with the last bit free, or K = N - 1 with u_0 frozen
std::vector<uint8_t> rep_root(int n) {
  auto m = uniform_mask(n, 1);
  m.back() = 0;
  return m;
}

std::vector<uint8_t> spc_root(int n) {
  auto m = uniform_mask(n, 0);
  m[0] = 1;
  return m;
}

// a mask whose profile takes exactly the given number of slots
std::vector<uint8_t> slot_mask(std::mt19937_64& rng, int slots) {
  int n = kNMaxLog2;
  for (int tries = 0; tries < 200; tries++) {
    size_t span = (size_t(1) << n) * size_t(slots * 2 + int(rng() % 3) - 1) / 10;
    std::vector<uint8_t> m(size_t(1) << n, 0);
    for (size_t i = 0; i < span && i < m.size(); i++) m[i] = rng() & 1;
    size_t records = compile_profile(m).size();
    if (int((records + kSlotRecords - 1) / kSlotRecords) == slots) return m;
  }
  fatal("no mask found for %d slots", slots);
}

// tokens

Token make_token(std::mt19937_64& rng, unsigned id, unsigned profile_id, int n_log2, unsigned k, uint64_t mask_addr) {
  Token t;
  for (int f = 0; f < F_FIELDS; f++) {
    unsigned w = kFieldWidth[f];
    t.v[f] = w >= 64 ? rng() : rng() & ((1ull << w) - 1);
  }
  t.v[F_ID] = id & 7;
  t.v[F_PROFILE_ID] = profile_id;
  t.v[F_N_LOG2] = unsigned(n_log2);
  t.v[F_K_LEN] = k;
  t.v[F_MASK_ADDR] = mask_addr;
  t.v[F_STATUS] = ST_OK;
  t.v[F_PINNED] = 0;
  t.v[F_ORDER] = 0;
  t.v[F_COUNT] = 0;
  return t;
}

struct Bench {
  ProfEnv env;
  CacheModel model;
  std::deque<std::unique_ptr<Job>> held;  // jobs not yet retired, oldest first
  unsigned next_id = 0;
  uint64_t next_addr = 0x1000;

  uint64_t place(const Profile& p) {
    uint64_t addr = next_addr + (env.rng()() % 16);
    next_addr += 0x10000;
    env.map_mask(addr, p.bytes);
    return addr;
  }

  // expected outcome of a lookup, applied to the model
  Expect predict(const Job& j) {
    Expect e;
    const Token& t = j.token;
    if (t.v[F_STATUS] != ST_OK) {
      e.status = unsigned(t.v[F_STATUS]);
      return e;
    }
    if (env.abort_bits >> t.v[F_ID] & 1) {
      e.status = ST_ABORTED;
      return e;
    }
    int pid = int(t.v[F_PROFILE_ID]);
    int n = int(t.v[F_N_LOG2]);
    int k = int(t.v[F_K_LEN]);
    int s = model.find(pid, n);
    if (s >= 0) {
      if (model.slot[s].weight != k) {
        e.status = ST_INVALID;
        return e;
      }
      e.order = model.slot[s].order;
      e.pinned = model.slot[s].group;
      for (int m : e.order) model.slot[m].pins++;
      model.touch(e.pinned);
      return e;
    }
    e.reads_mask = true;
    std::vector<int> order;
    unsigned set = 0;
    for (int i = 0; i < j.profile->slots; i++) {
      int v = model.victim();
      if (v < 0) fatal("model: no slot free for the compile");
      model.take(v);
      order.push_back(v);
      set |= 1u << v;
    }
    model.commit(order, pid, n, j.profile->weight);
    if (j.profile->weight != k) {
      model.unpin(set);
      e.status = ST_INVALID;
      return e;
    }
    e.order = order;
    e.pinned = set;
    return e;
  }

  // unpinned slots the next lookup of p needs
  int needs(const Profile& p, int pid) const {
    int s = model.find(pid, p.n_log2);
    return s >= 0 ? 0 : p.slots;
  }

  void retire_oldest() {
    if (held.empty()) fatal("nothing to retire");
    unsigned pinned = unsigned(held.front()->out.v[F_PINNED]);
    env.retire(pinned);
    model.unpin(pinned);
    held.pop_front();
    env.run(2);
  }

  void retire_all() {
    while (!held.empty()) retire_oldest();
  }

  // one job, checked against the model; the job is held until retired
  Job* run(const Profile& p, int pid, int k = -1, unsigned status = ST_OK, bool check_order = true,
           bool check_records = true) {
    while (status == ST_OK && model.unpinned() < needs(p, pid) && !held.empty()) retire_oldest();
    auto job = std::make_unique<Job>();
    job->profile = &p;
    job->mask_addr = place(p);
    job->token = make_token(env.rng(), next_id++, unsigned(pid), p.n_log2, unsigned(k < 0 ? p.weight : k), job->mask_addr);
    job->token.v[F_STATUS] = status;
    model.flushed = false;
    job->expect = predict(*job);
    if (!check_order) job->expect.order.clear();
    env.send(job.get());
    env.drain(kJobLimit, "job");
    verify(*job, check_records);
    Job* raw = job.get();
    held.push_back(std::move(job));
    return raw;
  }

  void verify(const Job& j, bool check_records = true) {
    const Token& in = j.token;
    const Token& out = j.out;
    const Expect& e = j.expect;
    char what[96];
    snprintf(what, sizeof what, "job %u (profile %u, N 2^%u)", unsigned(in.v[F_TAG] & 0xFFFF),
             unsigned(in.v[F_PROFILE_ID]), unsigned(in.v[F_N_LOG2]));
    PCP_CHECK_EQ(out.v[F_STATUS], e.status, (std::string(what) + " status").c_str());
    check(j.read_mask == e.reads_mask, "%s: mask read %d, expected %d", what, j.read_mask, e.reads_mask);
    for (int f = 0; f < F_FIELDS; f++) {
      if (f == F_STATUS || f == F_PINNED || f == F_ORDER || f == F_COUNT) continue;
      if (out.v[f] != in.v[f]) fail("%s: field %d changed from %llx to %llx", what, f, (unsigned long long)in.v[f],
                                    (unsigned long long)out.v[f]);
    }
    if (out.v[F_STATUS] != ST_OK) {
      check(out.v[F_PINNED] == 0 && out.v[F_COUNT] == 0 && out.v[F_ORDER] == 0, "%s: failed job holds slots", what);
      return;
    }
    int count = int(out.v[F_COUNT]);
    PCP_CHECK_EQ(count, j.profile->slots, (std::string(what) + " slot count").c_str());
    unsigned set = 0;
    for (int i = 0; i < count; i++) set |= 1u << out.order(i);
    check(__builtin_popcount(set) == count && set == out.v[F_PINNED], "%s: pinned %llx does not match order", what,
          (unsigned long long)out.v[F_PINNED]);
    if (!e.order.empty()) {
      for (int i = 0; i < count && i < int(e.order.size()); i++)
        check(out.order(i) == e.order[i], "%s: slot %d is %d, expected %d", what, i, out.order(i), e.order[i]);
    }
    if (check_records) env.check_profile(*j.profile, out, what);
  }
};

// every length, every kind of root and record

PCP_TEST(sizes) {
  Bench b;
  auto& rng = b.env.rng();
  int pid = 0;
  for (int n = 5; n <= kNMaxLog2; n++) {
    std::vector<std::vector<uint8_t>> masks;
    masks.push_back(uniform_mask(n, 1));
    masks.push_back(uniform_mask(n, 0));
    masks.push_back(rep_root(n));
    masks.push_back(spc_root(n));
    masks.push_back(frozen_bhattacharyya(n, (1 << n) / 2, 0.0));
    masks.push_back(frozen_bhattacharyya(n, (1 << n) * 9 / 10, 2.0));
    masks.push_back(random_mask(rng, n, 50));
    masks.push_back(tree_mask(rng, n, 10));
    masks.push_back(tree_mask(rng, n, 40));
    for (auto& m : masks) {
      Profile p(n, m);
      b.run(p, pid++);
      b.retire_all();
    }
  }
}

PCP_TEST(structured) {
  Bench b;
  auto& rng = b.env.rng();
  for (int i = 0; i < 60; i++) {
    int n = 5 + int(rng() % 8);
    Profile p(n, tree_mask(rng, n, int(rng() % 50)));
    b.run(p, i);
    b.retire_all();
  }
}

PCP_TEST(multi_slot) {
  Bench b;
  auto& rng = b.env.rng();
  if (kNMaxLog2 < 15) {
    // the largest profile of this build fits one slot
    Profile p(kNMaxLog2, random_mask(rng, kNMaxLog2, 50));
    check(p.slots == 1, "profile of %zu records", p.records.size());
    b.run(p, 100);
    b.retire_all();
    return;
  }
  for (int slots = 2; slots <= 4; slots++) {
    Profile p(kNMaxLog2, slot_mask(rng, slots));
    check(p.slots == slots, "mask for %d slots", slots);
    b.run(p, 100 + slots);
    b.retire_all();
    // a hit on the same profile reads no mask
    b.run(p, 100 + slots);
    b.retire_all();
  }
}

// every leaf of length 2, so the profile has N - 1 records and fills the last slot
PCP_TEST(most_records) {
  Bench b;
  for (uint8_t first : {0, 1}) {
    std::vector<uint8_t> m(size_t(1) << kNMaxLog2);
    for (size_t i = 0; i < m.size(); i++) m[i] = uint8_t((i & 1) ^ first);
    Profile p(kNMaxLog2, m);
    PCP_CHECK_EQ(p.records.size(), m.size() - 1, "records");
    b.run(p, 200 + first);
    b.retire_all();
    b.run(p, 200 + first);
    check(!b.held.back()->read_mask, "largest profile was not kept");
    b.retire_all();
  }
}

// cache behaviour

PCP_TEST(hit_and_lru) {
  Bench b;
  auto& rng = b.env.rng();
  std::vector<Profile> p;
  for (int i = 0; i < 6; i++) p.emplace_back(10, random_mask(rng, 10, 40));
  for (int i = 0; i < 4; i++) b.run(p[i], i);
  b.retire_all();
  b.run(p[0], 0);  // hit, now most recent
  check(!b.held.back()->read_mask, "repeat lookup reads the mask");
  b.retire_all();
  b.run(p[4], 4);  // evicts profile 1
  b.retire_all();
  b.run(p[1], 1);  // miss
  check(b.held.back()->read_mask, "evicted profile hit");
  b.run(p[0], 0);
  b.run(p[4], 4);
  b.retire_all();
  // the same id at another length is another profile
  Profile other(11, random_mask(rng, 11, 40));
  b.run(other, 0);
  check(b.held.back()->read_mask, "key ignores the length");
  b.retire_all();
}

PCP_TEST(four_slot_evicts) {
  Bench b;
  auto& rng = b.env.rng();
  if (kNMaxLog2 < 15) {
    Profile p(kNMaxLog2, random_mask(rng, kNMaxLog2, 50));
    b.run(p, 100);
    b.retire_all();
    return;
  }
  std::vector<Profile> small;
  for (int i = 0; i < 4; i++) small.emplace_back(8, random_mask(rng, 8, 50));
  for (int i = 0; i < 4; i++) b.run(small[i], i);
  b.retire_all();
  Profile big(kNMaxLog2, slot_mask(rng, 4));
  b.run(big, 9);
  b.retire_all();
  for (int i = 0; i < 4; i++) {
    b.run(small[i], i);
    check(b.held.back()->read_mask, "profile %d survived a four-slot compile", i);
    b.retire_all();
  }
  b.run(small[0], 0);
  b.run(small[1], 1);
  // the four-slot profile lost its slots
  b.retire_all();
  b.run(big, 9);
  check(b.held.back()->read_mask, "four-slot profile hit after eviction");
  b.retire_all();
}

PCP_TEST(pins_wait_for_retire) {
  Bench b;
  auto& rng = b.env.rng();
  std::vector<Profile> p;
  for (int i = 0; i < 6; i++) p.emplace_back(9, random_mask(rng, 9, 50));
  for (int i = 0; i < 4; i++) b.run(p[i], i);
  // every slot pinned: a hit still goes through
  b.run(p[2], 2);
  // a miss waits, without a mask read, until a job retires
  auto job = std::make_unique<Job>();
  job->profile = &p[4];
  job->mask_addr = b.place(p[4]);
  job->token = make_token(rng, b.next_id++, 4, p[4].n_log2, unsigned(p[4].weight), job->mask_addr);
  unsigned reads = b.env.mask_requests();
  b.env.send(job.get());
  b.env.run(3000);
  check(!job->done, "miss completed with every slot pinned");
  check(b.env.mask_requests() == reads, "mask read before a slot was free");
  // retire the two oldest: slot of profile 0 frees, profile 1 still pinned by nothing else
  unsigned first_slots = unsigned(b.held.front()->out.v[F_PINNED]);
  b.retire_oldest();
  b.model.flushed = false;
  job->expect = b.predict(*job);
  b.env.drain(kJobLimit, "waiting miss");
  b.verify(*job);
  check(job->out.v[F_PINNED] == first_slots, "miss took slot %llx, expected the retired %x",
        (unsigned long long)job->out.v[F_PINNED], first_slots);
  b.held.push_back(std::move(job));
  b.retire_all();
}

PCP_TEST(flush_with_pins) {
  Bench b;
  auto& rng = b.env.rng();
  Profile old_mask(10, random_mask(rng, 10, 50));
  Profile new_mask(10, random_mask(rng, 10, 30));
  Job* a = b.run(old_mask, 3);
  b.env.flush_pulse();
  b.model.flush();
  b.env.run(2);
  // the holder keeps reading its slots
  b.env.check_profile(old_mask, a->out, "pinned profile after flush");
  // the same id with a new mask misses and compiles the new one
  b.run(new_mask, 3);
  check(b.held.back()->read_mask, "lookup after flush hit");
  b.retire_all();
  b.run(new_mask, 3);
  check(!b.held.back()->read_mask, "new profile did not stay");
  b.retire_all();
}

// flush while the profile of the job at the front is compiled
void flush_during(bool during_walk) {
  Bench b;
  auto& rng = b.env.rng();
  int n = std::min(kNMaxLog2, 14);
  Profile p(n, random_mask(rng, n, 50));
  auto job = std::make_unique<Job>();
  job->profile = &p;
  job->mask_addr = b.place(p);
  job->token = make_token(rng, b.next_id++, 7, n, unsigned(p.weight), job->mask_addr);
  b.model.flushed = false;
  job->expect = b.predict(*job);
  b.model.flush();
  unsigned reads = b.env.mask_requests();
  b.env.send(job.get());
  uint64_t limit = b.env.cycle() + kJobLimit;
  while (b.env.mask_requests() == reads && b.env.cycle() < limit) b.env.step();
  if (during_walk) b.env.run(uint64_t(p.bytes.size() / 16) * 4 + 50);
  else b.env.run(3);
  check(!job->done, "compile over before the flush");
  b.env.flush_pulse();
  b.env.drain(kJobLimit, "compile after flush");
  b.verify(*job);
  b.held.push_back(std::move(job));
  b.retire_all();
  b.run(p, 7);
  check(b.held.back()->read_mask, "profile compiled across a flush became valid");
  b.retire_all();
  b.run(p, 7);
  check(!b.held.back()->read_mask, "profile compiled after the flush did not stay");
  b.retire_all();
}

PCP_TEST(flush_during_mask_read) { flush_during(false); }
PCP_TEST(flush_during_walk) { flush_during(true); }

PCP_TEST(k_mismatch) {
  Bench b;
  auto& rng = b.env.rng();
  Profile p(9, random_mask(rng, 9, 50));
  b.run(p, 5, p.weight + 1);  // miss
  b.retire_all();
  b.run(p, 5, p.weight - 1);  // hit
  check(!b.held.back()->read_mask, "mismatch hit read the mask");
  b.retire_all();
  b.run(p, 5);
  check(!b.held.back()->read_mask, "profile of an INVALID miss was not kept");
  b.retire_all();
}

PCP_TEST(passthrough) {
  Bench b;
  auto& rng = b.env.rng();
  Profile p(7, random_mask(rng, 7, 50));
  const unsigned statuses[] = {ST_INVALID, ST_UNSUPPORTED, ST_DMA_ERROR, ST_SG_ERROR, ST_ABORTED};
  unsigned reads = b.env.mask_requests();
  for (unsigned s : statuses) b.run(p, 1, -1, s);
  check(b.env.mask_requests() == reads, "failed tokens read a mask");
  b.retire_all();
}

// errors and aborts leave no profile behind

void read_error(unsigned status) {
  Bench b;
  auto& rng = b.env.rng();
  for (int n : {5, 8, std::min(kNMaxLog2, 13)}) {
    Profile p(n, random_mask(rng, n, 50));
    int beats = int((p.bytes.size() + 15) / 16);
    b.env.plan.error_beat = int(rng() % unsigned(beats));
    b.env.plan.error_status = status;
    auto job = std::make_unique<Job>();
    job->profile = &p;
    job->mask_addr = b.place(p);
    job->token = make_token(rng, b.next_id++, unsigned(20 + n), n, unsigned(p.weight), job->mask_addr);
    job->expect.status = status;
    job->expect.reads_mask = true;
    b.model.take(b.model.victim());  // the failed compile took one slot
    b.env.send(job.get());
    b.env.drain(kJobLimit, "read error");
    b.verify(*job, false);
    for (int s = 0; s < kSlots; s++) b.model.slot[s].pins = 0;
    b.held.push_back(std::move(job));
    b.held.clear();
    b.run(p, 20 + n, -1, ST_OK, false);
    check(b.held.back()->read_mask, "profile of a failed read was hit");
    b.retire_all();
  }
}

PCP_TEST(mask_dma_error) { read_error(ST_DMA_ERROR); }
PCP_TEST(mask_sg_error) { read_error(ST_SG_ERROR); }

void abort_case(int where) {
  Bench b;
  auto& rng = b.env.rng();
  int n = std::min(kNMaxLog2, where == 2 ? 15 : 12);
  Profile p(n, random_mask(rng, n, 50));
  auto job = std::make_unique<Job>();
  job->profile = &p;
  job->mask_addr = b.place(p);
  job->token = make_token(rng, 5, 33, n, unsigned(p.weight), job->mask_addr);
  job->expect.status = ST_ABORTED;
  unsigned bit = 1u << 5;
  if (where == 0) {
    b.env.abort_bits = bit;  // before the lookup
  } else if (where == 1) {
    b.env.plan.abort_at_beat = 1 + int(rng() % 4);  // during the mask read
    job->expect.reads_mask = true;
  } else {
    job->expect.reads_mask = true;  // during the walk
  }
  b.env.send(job.get());
  if (where == 2) {
    uint64_t limit = b.env.cycle() + kJobLimit;
    while (b.env.mask_requests() == 0 && b.env.cycle() < limit) b.env.step();
    b.env.run(uint64_t(p.bytes.size() / 16) * 4 + 400);
    check(!job->done, "compile over before the abort");
    b.env.abort_bits = bit;
  }
  b.env.drain(kJobLimit, "aborted compile");
  if (where == 1) check(b.env.cancel_seen(), "abort during the mask read raised no cancel");
  b.verify(*job, false);
  b.env.abort_bits = 0;
  b.env.run(2);
  // the profile is not valid: the next lookup reads the mask
  b.held.clear();
  b.model = CacheModel();
  b.run(p, 33, -1, ST_OK, false);
  check(b.held.back()->read_mask, "aborted compile left a valid profile");
  b.retire_all();
  b.run(p, 33, -1, ST_OK, false);
  check(!b.held.back()->read_mask, "profile after the abort did not stay");
  b.retire_all();
}

PCP_TEST(abort_before_lookup) { abort_case(0); }
PCP_TEST(abort_during_mask_read) { abort_case(1); }
PCP_TEST(abort_during_walk) { abort_case(2); }

// an abort at every cycle of a compile: the job either ends ABORTED and leaves no profile, or
// passes OK with its profile kept
PCP_TEST(abort_sweep) {
  Bench b;
  auto& rng = b.env.rng();
  int aborted = 0;
  int passed = 0;
  for (int n : {5, 7}) {
    Profile p(n, tree_mask(rng, n, 10));
    for (int offset = 0; offset < 160; offset += (n == 5 ? 1 : 3)) {
      Job jobs[2];
      for (Job& job : jobs) {
        job.profile = &p;
        job.mask_addr = b.place(p);
        job.token = make_token(rng, 4, unsigned(40 + n), n, unsigned(p.weight), job.mask_addr);
        job.expect.reads_mask = true;
      }
      b.env.send(&jobs[0]);
      uint64_t limit = b.env.cycle() + kJobLimit;
      while (b.env.queued() && b.env.cycle() < limit) b.env.step();
      for (int i = 0; i < offset && !jobs[0].done; i++) b.env.step();
      b.env.abort_bits = 1u << 4;
      b.env.drain(kJobLimit, "abort sweep");
      b.env.abort_bits = 0;
      b.env.run(2);
      bool ok = jobs[0].out.v[F_STATUS] == ST_OK;
      aborted += !ok;
      passed += ok;
      jobs[0].expect.status = unsigned(jobs[0].out.v[F_STATUS]);
      if (!ok) {
        // an abort seen at the lookup reads no mask
        PCP_CHECK_EQ(jobs[0].out.v[F_STATUS], ST_ABORTED, "aborted status");
        jobs[0].expect.reads_mask = jobs[0].read_mask;
      }
      b.verify(jobs[0], ok);
      b.env.retire(unsigned(jobs[0].out.v[F_PINNED]));

      // the next lookup hits exactly when the aborted compile still passed
      jobs[1].expect.reads_mask = !ok;
      b.env.send(&jobs[1]);
      b.env.drain(kJobLimit, "lookup after the abort sweep");
      b.verify(jobs[1]);
      b.env.retire(unsigned(jobs[1].out.v[F_PINNED]));
      b.env.flush_pulse();
      b.env.run(3);
    }
  }
  check(aborted > 20 && passed > 20, "%d jobs aborted, %d passed", aborted, passed);
}

// a flush at every cycle from the lookup on: the job keeps its own profile, and the next
// lookup misses, except after a flush in the lookup cycle itself, which acts before the lookup
PCP_TEST(flush_sweep) {
  Bench b;
  auto& rng = b.env.rng();
  for (int n : {5, 7}) {
    Profile p(n, tree_mask(rng, n, 10));
    for (int offset = 0; offset < 160; offset += (n == 5 ? 1 : 3)) {
      Job jobs[2];
      for (Job& job : jobs) {
        job.profile = &p;
        job.mask_addr = b.place(p);
        job.token = make_token(rng, b.next_id++, unsigned(50 + n), n, unsigned(p.weight), job.mask_addr);
        job.expect.reads_mask = true;
      }
      b.env.send(&jobs[0]);
      uint64_t limit = b.env.cycle() + kJobLimit;
      while (b.env.queued() && b.env.cycle() < limit) b.env.step();
      for (int i = 0; i < offset; i++) b.env.step();
      b.env.flush_pulse();
      b.env.drain(kJobLimit, "flush sweep");
      b.env.run(2);
      b.verify(jobs[0]);
      b.env.retire(unsigned(jobs[0].out.v[F_PINNED]));
      jobs[1].expect.reads_mask = offset != 0;
      b.env.send(&jobs[1]);
      b.env.drain(kJobLimit, "lookup after the flush sweep");
      b.verify(jobs[1]);
      b.env.retire(unsigned(jobs[1].out.v[F_PINNED]));
      b.env.flush_pulse();
      b.env.run(3);
    }
  }
}

PCP_TEST(abort_waiting_for_slot) {
  Bench b;
  auto& rng = b.env.rng();
  std::vector<Profile> p;
  for (int i = 0; i < 5; i++) p.emplace_back(8, random_mask(rng, 8, 50));
  for (int i = 0; i < 4; i++) b.run(p[i], i);
  auto job = std::make_unique<Job>();
  job->profile = &p[4];
  job->mask_addr = b.place(p[4]);
  job->token = make_token(rng, 6, 4, 8, unsigned(p[4].weight), job->mask_addr);
  job->expect.status = ST_ABORTED;
  unsigned reads = b.env.mask_requests();
  b.env.send(job.get());
  b.env.run(500);
  b.env.abort_bits = 1u << 6;
  b.env.drain(kJobLimit, "abort while waiting");
  b.verify(*job, false);
  check(b.env.mask_requests() == reads, "aborted waiting job read its mask");
  b.env.abort_bits = 0;
  b.retire_all();
  // earlier profiles are untouched
  for (int i = 0; i < 4; i++) {
    b.run(p[i], i);
    check(!b.held.back()->read_mask, "profile %d lost", i);
  }
  b.retire_all();
}

// one lookup outside the cache model, checked for a hit or a miss and retired
void lookup(Bench& b, const Profile& p, int pid, bool hit, const char* what) {
  Job job;
  job.profile = &p;
  job.mask_addr = b.place(p);
  job.token = make_token(b.env.rng(), b.next_id++, unsigned(pid), p.n_log2, unsigned(p.weight), job.mask_addr);
  job.expect.reads_mask = !hit;
  b.env.send(&job);
  b.env.drain(kJobLimit, what);
  check(job.read_mask == !hit, "%s: lookup %s", what, job.read_mask ? "missed" : "hit");
  b.verify(job);
  b.env.retire(unsigned(job.out.v[F_PINNED]));
  b.env.run(2);
}

// a two-slot compile that has walked into its second slot while every other slot is pinned,
// then is aborted, flushed or let go by a retire
void second_slot_wait(int what) {
  Bench b;
  auto& rng = b.env.rng();
  if (kNMaxLog2 < 15) {
    Profile p(kNMaxLog2, random_mask(rng, kNMaxLog2, 50));
    b.run(p, 100);
    b.retire_all();
    return;
  }
  std::vector<Profile> small;
  for (int i = 0; i < 4; i++) small.emplace_back(8, random_mask(rng, 8, 50));
  for (int i = 0; i < 4; i++) b.run(small[i], i);
  b.retire_oldest();
  Profile big(kNMaxLog2, slot_mask(rng, 2));
  auto job = std::make_unique<Job>();
  job->profile = &big;
  job->mask_addr = b.place(big);
  job->token = make_token(rng, 7, 9, kNMaxLog2, unsigned(big.weight), job->mask_addr);
  b.env.send(job.get());
  b.env.run(uint64_t(big.records.size()) + 3000);
  check(!job->done, "two-slot compile ended with one slot free");
  if (what == 0) {
    b.env.abort_bits = 1u << 7;
    b.env.drain(kJobLimit, "abort in the second slot");
    PCP_CHECK_EQ(job->out.v[F_STATUS], ST_ABORTED, "status");
    check(job->out.v[F_PINNED] == 0, "aborted compile holds slots");
    b.env.abort_bits = 0;
    b.env.run(2);
    b.retire_all();
    for (int i = 1; i < 4; i++) lookup(b, small[i], i, true, "profile beside an aborted compile");
    return;
  }
  if (what == 1) b.env.flush_pulse();
  b.env.run(3);
  unsigned first = unsigned(b.held.front()->out.v[F_PINNED]);
  b.retire_oldest();
  b.env.drain(kJobLimit, "compile after a retire");
  PCP_CHECK_EQ(job->out.v[F_STATUS], ST_OK, "status");
  PCP_CHECK_EQ(job->out.v[F_COUNT], 2, "slots");
  check((job->out.v[F_PINNED] & first) == first, "second slot %llx is not the retired %x",
        (unsigned long long)job->out.v[F_PINNED], first);
  b.env.check_profile(big, job->out, "two-slot profile");
  b.env.retire(unsigned(job->out.v[F_PINNED]));
  b.env.run(2);
  b.retire_all();
  lookup(b, big, 9, what != 1, "two-slot profile after its compile");
}

PCP_TEST(abort_in_second_slot) { second_slot_wait(0); }
PCP_TEST(flush_in_second_slot) { second_slot_wait(1); }
PCP_TEST(retire_frees_second_slot) { second_slot_wait(2); }

// the sequencer and selector ports read a held profile while the next one compiles
PCP_TEST(reads_during_compile) {
  Bench b;
  auto& rng = b.env.rng();
  int n = std::min(kNMaxLog2, 14);
  Profile held(n, random_mask(rng, n, 40));
  Profile next(n, random_mask(rng, n, 60));
  Job* a = b.run(held, 1);
  auto job = std::make_unique<Job>();
  job->profile = &next;
  job->mask_addr = b.place(next);
  job->token = make_token(rng, b.next_id++, 2, n, unsigned(next.weight), job->mask_addr);
  b.model.flushed = false;
  job->expect = b.predict(*job);
  b.env.send(job.get());
  for (int i = 0; i < 3; i++) b.env.check_profile(held, a->out, "held profile during a compile");
  check(!job->done, "compile over before the reads");
  b.env.drain(kJobLimit, "compile beside reads");
  b.verify(*job);
  b.held.push_back(std::move(job));
  b.retire_all();
}

// random traffic from a small pool of keys, checked against the model

PCP_TEST(random_traffic) {
  Bench b;
  auto& rng = b.env.rng();
  struct Key {
    int pid;
    std::unique_ptr<Profile> profile;
  };
  std::vector<Key> keys;
  int max_n = std::min(kNMaxLog2, 13);
  for (int i = 0; i < 7; i++) {
    int n = 5 + int(rng() % unsigned(max_n - 4));
    keys.push_back({i, std::make_unique<Profile>(n, tree_mask(rng, n, 15))});
  }
  std::vector<std::unique_ptr<Profile>> retired_profiles;
  for (int i = 0; i < 150; i++) {
    b.env.req_ready_pct = 20 + int(rng() % 80);
    b.env.beat_valid_pct = 20 + int(rng() % 80);
    b.env.out_ready_pct = 20 + int(rng() % 80);
    Key& key = keys[rng() % keys.size()];
    int r = int(rng() % 100);
    if (r < 5) {
      // software flushes and gives the id a new mask
      b.env.flush_pulse();
      b.model.flush();
      b.env.run(2);
      int n = 5 + int(rng() % unsigned(max_n - 4));
      retired_profiles.push_back(std::move(key.profile));
      key.profile = std::make_unique<Profile>(n, random_mask(rng, n, int(rng() % 100)));
    }
    int k = key.profile->weight;
    if (r >= 5 && r < 10) k += 1;
    unsigned status = (r >= 10 && r < 14) ? ST_DMA_ERROR : ST_OK;
    b.run(*key.profile, key.pid, k, status);
    while (b.held.size() > size_t(rng() % 6)) b.retire_oldest();
  }
  b.retire_all();
}

// jobs back to back, hits and failed tokens mixed, collected in order
PCP_TEST(back_to_back) {
  Bench b;
  auto& rng = b.env.rng();
  Profile p(12 <= kNMaxLog2 ? 12 : kNMaxLog2, random_mask(rng, std::min(12, kNMaxLog2), 50));
  b.run(p, 2);
  b.retire_all();
  b.env.out_ready_pct = 100;
  std::vector<std::unique_ptr<Job>> jobs;
  for (int i = 0; i < 7; i++) {
    auto job = std::make_unique<Job>();
    job->profile = &p;
    job->mask_addr = b.place(p);
    job->token = make_token(rng, b.next_id++, 2, p.n_log2, unsigned(p.weight), job->mask_addr);
    if (i % 3 == 2) job->token.v[F_STATUS] = ST_INVALID;
    job->expect = b.predict(*job);
    b.env.send(job.get());
    jobs.push_back(std::move(job));
  }
  uint64_t start = b.env.cycle();
  b.env.drain(kJobLimit, "back to back");
  check(b.env.cycle() - start < 7 * 12, "seven hits took %llu cycles", (unsigned long long)(b.env.cycle() - start));
  for (auto& j : jobs) {
    b.verify(*j, false);
    b.held.push_back(std::move(j));
  }
  b.retire_all();
}

}  // namespace

int main(int argc, char** argv) { return run_tests("prof", argc, argv); }
