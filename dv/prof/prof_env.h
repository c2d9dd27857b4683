#ifndef PCP_PROF_ENV_H
#define PCP_PROF_ENV_H

#include <algorithm>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_prof.h"
#include "pcp_model.h"
#include "port_bits.h"
#include "tb.h"

#ifndef PCP_LANES
#define PCP_LANES 64
#endif
#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace pcp {

constexpr int kLanes = PCP_LANES;
constexpr int kNMaxLog2 = PCP_N_MAX_LOG2;
constexpr int kSlots = 4;
constexpr int kSlotRecords = 8192;
constexpr int kSlotWords = kSlotRecords / 16;
constexpr int kMaskWords = (1 << kNMaxLog2) / kLanes;

// list size and LIST_USED fields, LIST_W of the package
constexpr unsigned kListWidth = 6;

// dec_token_t, most significant field first
enum Field {
  F_ID, F_RING_INDEX, F_TAG, F_N_LOG2, F_K_LEN, F_E_LEN, F_CRC_LEN, F_CRC_POLY, F_CRC_INIT, F_FLAGS,
  F_LIST_SIZE, F_PROFILE_ID, F_MASK_ADDR, F_IN_ADDR, F_OUT_ADDR, F_COMB_ADDR, F_STATUS, F_PINNED,
  F_ORDER, F_COUNT, F_BUF_VALID, F_BUF_ID, F_CRC_OK, F_COMB_UNDEF, F_LIST_USED, F_ATTEMPTS,
  F_CHASE, F_DECODE_CYCLES, F_SELECT_CYCLES, F_FIELDS
};

constexpr unsigned kFieldWidth[F_FIELDS] = {3, 16, 32, 4, 16, 16, 5, 24, 24, 16, kListWidth, 16, 64, 64,
                                            64, 64, 8, 4, 8, 3, 1, 1, 1, 1, kListWidth, 7, 8, 32, 32};

inline unsigned field_lsb(Field f) {
  unsigned lsb = 0;
  for (int i = F_FIELDS - 1; i > int(f); i--) lsb += kFieldWidth[i];
  return lsb;
}

inline unsigned token_bits() { return field_lsb(F_ID) + kFieldWidth[F_ID]; }

struct Token {
  uint64_t v[F_FIELDS] = {};

  template <class W>
  void pack(W& w) const {
    for (int f = 0; f < F_FIELDS; f++) put_bits(w, field_lsb(Field(f)), kFieldWidth[f], v[f]);
  }
  template <class W>
  static Token unpack(const W& w) {
    Token t;
    for (int f = 0; f < F_FIELDS; f++) t.v[f] = get_bits(w, field_lsb(Field(f)), kFieldWidth[f]);
    return t;
  }
  int order(int i) const { return int(v[F_ORDER] >> (2 * i) & 3); }
};

// dma_req_t and dma_rd_beat_t
constexpr unsigned kReqSgLsb = 0, kReqLenLsb = 1, kReqAddrLsb = 33;
constexpr unsigned kBeatStatusLsb = 0, kBeatLastLsb = 8, kBeatBytesLsb = 9, kBeatDataLsb = 14;

// retire_t: valid, slots, buf_valid, buf_id
inline uint32_t retire_word(bool valid, unsigned slots) { return (valid ? 1u << 6 : 0) | (slots & 15u) << 2; }

// a mask and its expected compile
struct Profile {
  int n_log2 = 5;
  std::vector<uint8_t> frozen;
  std::vector<uint8_t> bytes;
  std::vector<uint8_t> records;
  std::vector<uint64_t> words;
  int weight = 0;
  int slots = 1;

  Profile() = default;
  Profile(int n, std::vector<uint8_t> mask) : n_log2(n), frozen(std::move(mask)) {
    bytes = pack_bits(frozen);
    records = compile_profile(frozen);
    words = pack_records(records);
    weight = mask_weight(frozen);
    slots = int((records.size() + kSlotRecords - 1) / kSlotRecords);
  }

  uint64_t mask_word(int w, int j) const {
    size_t idx = size_t(w) * kLanes + j;
    return idx < frozen.size() ? frozen[idx] : 1;
  }
};

// the cache's replacement rules as the specification states them, with free slots first
struct CacheModel {
  struct Slot {
    bool valid = false;
    bool first = false;
    int id = -1;
    int n_log2 = 0;
    unsigned group = 0;
    std::vector<int> order;
    int weight = 0;
    int pins = 0;
    uint64_t used = 0;
  };
  Slot slot[kSlots];
  uint64_t now = kSlots;
  bool flushed = false;

  CacheModel() {
    for (int s = 0; s < kSlots; s++) slot[s].used = uint64_t(s);
  }

  int find(int id, int n_log2) const {
    for (int s = 0; s < kSlots; s++)
      if (slot[s].valid && slot[s].first && slot[s].id == id && slot[s].n_log2 == n_log2) return s;
    return -1;
  }

  void touch(unsigned set) {
    std::vector<int> members;
    for (int s = 0; s < kSlots; s++)
      if (set >> s & 1) members.push_back(s);
    std::sort(members.begin(), members.end(), [&](int a, int b) { return slot[a].used < slot[b].used; });
    for (int s : members) slot[s].used = now++;
  }

  int victim() const {
    bool any_free = false;
    for (int s = 0; s < kSlots; s++)
      if (slot[s].pins == 0 && !slot[s].valid) any_free = true;
    int best = -1;
    for (int s = 0; s < kSlots; s++) {
      if (slot[s].pins != 0) continue;
      if (any_free && slot[s].valid) continue;
      if (best < 0 || slot[s].used < slot[best].used) best = s;
    }
    return best;
  }

  int unpinned() const {
    int n = 0;
    for (int s = 0; s < kSlots; s++) n += slot[s].pins == 0;
    return n;
  }

  void take(int s) {
    if (slot[s].valid) {
      unsigned g = slot[s].group;
      for (int t = 0; t < kSlots; t++)
        if (g >> t & 1) slot[t].valid = false;
    }
    slot[s].pins++;
    touch(1u << s);
  }

  void commit(const std::vector<int>& order, int id, int n_log2, int weight) {
    unsigned g = 0;
    for (int s : order) g |= 1u << s;
    for (int s : order) {
      slot[s].valid = !flushed;
      slot[s].first = s == order[0];
      slot[s].id = id;
      slot[s].n_log2 = n_log2;
      slot[s].group = g;
      slot[s].order = order;
      slot[s].weight = weight;
    }
  }

  void unpin(unsigned set) {
    for (int s = 0; s < kSlots; s++)
      if (set >> s & 1) slot[s].pins--;
  }

  void flush() {
    for (auto& s : slot) s.valid = false;
    flushed = true;
  }
};

// what the model expects of one lookup
struct Expect {
  bool reads_mask = false;
  unsigned status = ST_OK;
  unsigned pinned = 0;
  std::vector<int> order;
};

// one job through pcp_prof
struct Job {
  Token token;
  const Profile* profile = nullptr;
  uint64_t mask_addr = 0;
  Expect expect;
  Token out;
  bool done = false;
  bool read_mask = false;
};

struct DmaPlan {
  int error_beat = -1;       // final error beat in place of this data beat
  unsigned error_status = 3;
  int abort_at_beat = -1;    // raise the job's abort when this beat has been taken
};

class ProfEnv {
 public:
  ProfEnv() : ctx_(new VerilatedContext), rng_(test_state().seed) {
    std::vector<const char*> args{"tb"};
    for (auto& a : options().verilator_args) args.push_back(a.c_str());
    ctx_->commandArgs(int(args.size()), args.data());
    ctx_->fatalOnError(false);
    ctx_->randSeed(int(test_state().seed & 0x7FFFFFFF));
    top_.reset(new Vpcp_prof(ctx_.get()));
    Vpcp_prof* t = top_.get();
    t->clk_i = 0;
    t->rst_ni = 0;
    t->job_valid_i = 0;
    t->job_ready_i = 0;
    t->abort_i = 0;
    t->flush_i = 0;
    t->retire_i = 0;
    t->rd_req_ready_i = 0;
    t->rd_beat_valid_i = 0;
    t->rec_rd_en_i = 0;
    t->mask_rd_en_i = 0;
    t->eval();
    for (int i = 0; i < 4; i++) step();
    t->rst_ni = 1;
    t->eval();
    step();
  }

  ~ProfEnv() {
    top_->final();
#if VM_COVERAGE
    static unsigned instance = 0;
    if (!options().coverage_dir.empty()) {
      const std::string path = options().coverage_dir + "/" + test_state().name + "_" + std::to_string(instance++) + ".dat";
      ctx_->coveragep()->write(path.c_str());
    }
#endif
  }

  Vpcp_prof* top() { return top_.get(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  unsigned mask_requests() const { return mask_requests_; }
  bool cancel_seen() const { return cancel_seen_; }

  // random pacing of the agents, in percent
  int req_ready_pct = 60;
  int beat_valid_pct = 70;
  int out_ready_pct = 70;

  unsigned abort_bits = 0;
  DmaPlan plan;

  void map_mask(uint64_t addr, const std::vector<uint8_t>& bytes) { memory_[addr] = bytes; }

  void flush_pulse() { flush_pending_ = true; }
  void retire(unsigned slots) { retire_queue_.push_back(slots); }

  void send(Job* job) { in_queue_.push_back(job); }

  // expected records and mask of a profile, read through the sequencer and selector ports
  void check_profile(const Profile& p, const Token& out, const char* what) {
    int words = int(p.words.size());
    std::vector<std::pair<unsigned, unsigned>> rec_addr;
    for (int r = 0; r < words; r++) rec_addr.push_back({unsigned(out.order(r / kSlotWords)), unsigned(r % kSlotWords)});
    std::vector<uint64_t> seen = read_port(true, rec_addr);
    int bad = 0;
    for (int r = 0; r < words && bad < 4; r++) {
      if (seen[r] != p.words[r]) {
        bad++;
        fail("%s: record word %d of %d (slot %d) expected %016llx seen %016llx", what, r, words, out.order(r / kSlotWords),
             (unsigned long long)p.words[r], (unsigned long long)seen[r]);
      }
    }
    check(bad == 0, "%s: records", what);

    int mwords = std::max(1, int(p.frozen.size()) / kLanes);
    std::vector<std::pair<unsigned, unsigned>> mask_addr;
    for (int w = 0; w < mwords; w++) mask_addr.push_back({unsigned(out.order(0)), unsigned(w)});
    std::vector<uint64_t> mseen = read_port(false, mask_addr);
    bad = 0;
    for (int w = 0; w < mwords && bad < 4; w++) {
      for (int part = 0; part < (kLanes + 63) / 64; part++) {
        uint64_t expect = 0;
        for (int j = 0; j < std::min(64, kLanes); j++) expect |= p.mask_word(w, part * 64 + j) << j;
        uint64_t got = mseen[size_t(w) * ((kLanes + 63) / 64) + part];
        if (got != expect) {
          bad++;
          fail("%s: mask word %d part %d expected %016llx seen %016llx", what, w, part, (unsigned long long)expect,
               (unsigned long long)got);
        }
      }
    }
    check(bad == 0, "%s: mask", what);
  }

  // run until every sent job has come out, with a cycle limit
  void drain(uint64_t limit, const char* what) {
    uint64_t end = cycle_ + limit;
    while (!in_queue_.empty() || !out_pending_.empty()) {
      if (cycle_ >= end) fatal("%s: timeout after %llu cycles", what, (unsigned long long)limit);
      step();
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  bool idle() const { return in_queue_.empty() && out_pending_.empty(); }
  bool queued() const { return !in_queue_.empty(); }

  void step() {
    Vpcp_prof* t = top_.get();
    drive();
    t->eval();

    // handshakes seen before the edge
    bool job_in = t->job_valid_i && t->job_ready_o;
    bool job_out = t->job_valid_o && t->job_ready_i;
    bool req = t->rd_req_valid_o && t->rd_req_ready_i;
    bool beat = t->rd_beat_valid_i && t->rd_beat_ready_o;
    bool cancel = t->rd_cancel_o;
    Token out_tok;
    if (job_out) out_tok = Token::unpack(t->job_o);
    uint64_t req_addr = get_bits(t->rd_req_o, kReqAddrLsb, 64);
    uint64_t req_len = get_bits(t->rd_req_o, kReqLenLsb, 32);
    bool req_sg = get_bits(t->rd_req_o, kReqSgLsb, 1);
    sample_port();

    ctx_->timeInc(1);
    t->clk_i = 1;
    t->eval();
    ctx_->timeInc(1);
    t->clk_i = 0;
    cycle_++;

    if (job_in) {
      out_pending_.push_back(in_queue_.front());
      in_queue_.pop_front();
    }
    if (job_out) {
      if (out_pending_.empty()) {
        fail("job out with none pending");
      } else {
        Job* j = out_pending_.front();
        out_pending_.pop_front();
        j->out = out_tok;
        j->done = true;
      }
    }
    if (req) {
      if (xfer_active_) fail("mask request while a transfer is open");
      mask_requests_++;
      if (!out_pending_.empty()) out_pending_.front()->read_mask = true;
      auto it = memory_.find(req_addr);
      if (it == memory_.end()) {
        fail("mask request at unmapped address %llx", (unsigned long long)req_addr);
        xfer_bytes_.assign(req_len, 0);
      } else {
        if (req_len != it->second.size()) fail("mask request length %llu, expected %zu", (unsigned long long)req_len, it->second.size());
        xfer_bytes_ = it->second;
      }
      if (req_sg) fail("mask request with a scatter list");
      xfer_active_ = true;
      xfer_beat_ = 0;
      xfer_final_sent_ = false;
      cancel_delay_ = -1;
      cur_plan_ = plan;
      plan = DmaPlan();
    }
    if (cancel) {
      cancel_seen_ = true;
      if (!xfer_active_) fail("cancel without an open transfer");
    }
    if (beat) {
      bool last = beat_last_;
      xfer_beat_++;
      if (cur_plan_.abort_at_beat >= 0 && xfer_beat_ == cur_plan_.abort_at_beat && !out_pending_.empty())
        abort_bits |= 1u << out_pending_.front()->token.v[F_ID];
      if (last) xfer_active_ = false;
    }
    beat_held_ = t->rd_beat_valid_i && !beat;
    job_held_ = t->job_valid_i && !job_in;
    if (cancel && xfer_active_ && cancel_delay_ < 0) cancel_delay_ = int(rng_() % 6);
    t->eval();
    if (ctx_->gotError()) fatal("assertion or $error in the design at cycle %llu", (unsigned long long)cycle_);
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpcp_prof> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;

  std::deque<Job*> in_queue_;
  std::deque<Job*> out_pending_;
  std::map<uint64_t, std::vector<uint8_t>> memory_;
  std::deque<unsigned> retire_queue_;
  bool flush_pending_ = false;

  // dma read client
  bool xfer_active_ = false;
  std::vector<uint8_t> xfer_bytes_;
  int xfer_beat_ = 0;
  bool xfer_final_sent_ = false;
  bool beat_held_ = false;
  bool beat_last_ = false;
  bool job_held_ = false;
  int cancel_delay_ = -1;
  DmaPlan cur_plan_;
  unsigned mask_requests_ = 0;
  bool cancel_seen_ = false;

  // ram ports: reads in flight with the cycle their data is due
  struct PortRead {
    uint64_t due;
    size_t index;
  };
  bool port_busy_ = false;
  bool port_records_ = true;
  std::vector<std::pair<unsigned, unsigned>> port_addr_;
  std::vector<uint64_t> port_data_;
  size_t port_next_ = 0;
  std::deque<PortRead> port_inflight_;

  bool pct(int p) { return int(rng_() % 100) < p; }

  void drive() {
    Vpcp_prof* t = top_.get();

    // jobs in: valid stays up once raised
    if (!in_queue_.empty()) {
      if (job_held_ || pct(70)) {
        t->job_valid_i = 1;
        in_queue_.front()->token.pack(t->job_i);
      } else {
        t->job_valid_i = 0;
      }
    } else {
      t->job_valid_i = 0;
    }
    t->job_ready_i = pct(out_ready_pct);

    t->abort_i = abort_bits & 0xFF;
    t->flush_i = flush_pending_;
    flush_pending_ = false;
    if (!retire_queue_.empty()) {
      t->retire_i = retire_word(true, retire_queue_.front());
      retire_queue_.pop_front();
    } else {
      t->retire_i = 0;
    }

    // mask transfer
    t->rd_req_ready_i = !xfer_active_ && pct(req_ready_pct);
    if (beat_held_) {
      t->rd_beat_valid_i = 1;
    } else if (xfer_active_) {
      bool cancel_now = cancel_delay_ == 0;
      if (cancel_delay_ > 0) cancel_delay_--;
      int nbeats = int((xfer_bytes_.size() + 15) / 16);
      bool error_now = cur_plan_.error_beat >= 0 && xfer_beat_ == cur_plan_.error_beat;
      if (cancel_now || error_now) {
        if (pct(beat_valid_pct)) {
          t->rd_beat_valid_i = 1;
          for (int i = 0; i < 5; i++) t->rd_beat_i[i] = 0;
          put_bits(t->rd_beat_i, kBeatStatusLsb, 8, cancel_now ? ST_ABORTED : cur_plan_.error_status);
          put_bits(t->rd_beat_i, kBeatLastLsb, 1, 1);
          beat_last_ = true;
        } else {
          t->rd_beat_valid_i = 0;
        }
      } else if (xfer_beat_ < nbeats && pct(beat_valid_pct)) {
        t->rd_beat_valid_i = 1;
        for (int i = 0; i < 5; i++) t->rd_beat_i[i] = 0;
        size_t base = size_t(xfer_beat_) * 16;
        size_t n = std::min<size_t>(16, xfer_bytes_.size() - base);
        for (size_t b = 0; b < n; b++) put_bits(t->rd_beat_i, kBeatDataLsb + 8 * unsigned(b), 8, xfer_bytes_[base + b]);
        bool last = xfer_beat_ == nbeats - 1;
        put_bits(t->rd_beat_i, kBeatBytesLsb, 5, n);
        put_bits(t->rd_beat_i, kBeatLastLsb, 1, last);
        put_bits(t->rd_beat_i, kBeatStatusLsb, 8, ST_OK);
        beat_last_ = last;
      } else {
        t->rd_beat_valid_i = 0;
      }
    } else {
      t->rd_beat_valid_i = 0;
    }

    // ram port reads, one a cycle with random gaps
    t->rec_rd_en_i = 0;
    t->mask_rd_en_i = 0;
    if (port_busy_ && port_next_ < port_addr_.size() && pct(80)) {
      auto a = port_addr_[port_next_];
      if (port_records_) {
        t->rec_rd_en_i = 1;
        t->rec_rd_addr_i = a.first * kSlotWords + a.second;
      } else {
        t->mask_rd_en_i = 1;
        t->mask_rd_addr_i = a.first * kMaskWords + a.second;
      }
      port_inflight_.push_back({cycle_ + 2, port_next_});
      port_next_++;
    }
  }

  void sample_port() {
    Vpcp_prof* t = top_.get();
    while (!port_inflight_.empty() && port_inflight_.front().due == cycle_) {
      size_t i = port_inflight_.front().index;
      port_inflight_.pop_front();
      if (port_records_) {
        port_data_[i] = t->rec_rd_data_o;
      } else {
        int parts = (kLanes + 63) / 64;
        for (int p = 0; p < parts; p++) port_data_[i * parts + p] = read_mask_part(p);
      }
    }
  }

  uint64_t read_mask_part(int p) {
#if PCP_LANES > 64
    return get_bits(top_->mask_rd_data_o, unsigned(p) * 64, 64);
#else
    (void)p;
    return uint64_t(top_->mask_rd_data_o);
#endif
  }

  std::vector<uint64_t> read_port(bool records, const std::vector<std::pair<unsigned, unsigned>>& addr) {
    port_busy_ = true;
    port_records_ = records;
    port_addr_ = addr;
    port_data_.assign(addr.size() * (records ? 1 : (kLanes + 63) / 64), ~0ull);
    port_next_ = 0;
    port_inflight_.clear();
    uint64_t end = cycle_ + 4 * addr.size() + 100;
    while (port_next_ < port_addr_.size() || !port_inflight_.empty()) {
      if (cycle_ > end) fatal("port read timeout");
      step();
    }
    port_busy_ = false;
    return port_data_;
  }
};

}  // namespace pcp

#endif
