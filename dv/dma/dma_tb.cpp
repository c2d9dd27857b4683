#include "dma_env.h"

using namespace pcp;

namespace {

uint32_t random_len(Env& env) {
  unsigned r = env.rand(100);
  if (r < 40) return env.between(1, 64);
  if (r < 70) return env.between(65, 1024);
  if (r < 90) return env.between(1025, 8192);
  return env.between(8193, 32768);
}

bool client_present_rd(unsigned c) { return kCombine || c != RD_COMB; }
bool client_present_wr(unsigned c) { return kCombine || c != WR_COMB; }

// random direct and scattered transfers on every client at once
void random_traffic(Env& env, unsigned per_client, unsigned sg_pct) {
  for (unsigned k = 0; k < per_client; k++) {
    for (unsigned c = 0; c < kRdClients; c++) {
      if (!client_present_rd(c)) continue;
      uint32_t len = random_len(env);
      bool sg = env.chance(sg_pct);
      Buffer b = sg ? env.scatter(len, env.between(1, 600), env.rand(3), env.chance(50))
                    : env.direct(len, (k * 7 + c) % 16);
      env.rd[c].push(env.read_of(b));
    }
    for (unsigned c = 0; c < kWrClients; c++) {
      if (!client_present_wr(c)) continue;
      uint32_t len = random_len(env);
      bool sg = env.chance(sg_pct);
      Buffer b = sg ? env.scatter(len, env.between(1, 600), env.rand(3), env.chance(50))
                    : env.direct(len, (k * 5 + c + 3) % 16);
      env.wr[c].push(env.write_of(b));
    }
  }
}

unsigned total_completed(Env& env) {
  unsigned n = 0;
  for (auto& c : env.rd) n += c.completed();
  for (auto& c : env.wr) n += c.completed();
  return n;
}

void random_clients(Env& env) {
  for (auto& c : env.rd) c.ready_pct = env.between(30, 100);
  for (auto& c : env.wr) {
    c.valid_pct = env.between(30, 100);
    c.done_ready_pct = env.between(30, 100);
  }
}

// cycles from the response that fails a transfer to the last cycle in which one of its bursts or
// list entry reads is first presented at the master port, as the interface specification gives it
constexpr uint64_t kStopCycles = 2;

// A transfer expected to fail, watched at the master port. It fails at its first non-OKAY response
// on its client's ID, at the first non-OKAY response to one of its list entries, or at the
// response to its entry fail_entry, whose content breaks the list rules.
struct Watched {
  std::string what;
  bool write;
  unsigned id;
  Buffer buf;
  int fail_entry;
  uint64_t failed = UINT64_MAX;
  unsigned after = 0;     // addresses first presented after the failing response
  unsigned at_bound = 0;  // of those, presented exactly kStopCycles after it
  unsigned late = 0;      // presented later, and not right behind an address held at the bound
  uint64_t first_late = 0;
  // per address channel (read, write): on a channel backed up at the bound, the address valid then
  // may have one queued behind it
  bool held[2] = {false, false};
  uint64_t behind[2] = {UINT64_MAX, UINT64_MAX};
};

class StopMonitor {
 public:
  explicit StopMonitor(Env& env) : env_(env) {
    env.tb.on_before_edge([this] { sample(); });
  }

  Watched& watch(const std::string& what, bool write, unsigned id, const Buffer& b, int fail_entry = -1) {
    watched_.push_back({what, write, id, b, fail_entry});
    return watched_.back();
  }

  // every watched transfer failed, and none presented an address beyond the bound
  void check_all() {
    for (auto& w : watched_) {
      check(w.failed != UINT64_MAX, "%s: no failing response seen", w.what.c_str());
      check(w.late == 0, "%s: %u addresses first presented beyond the bound, the first %llu cycles after the "
            "failing response", w.what.c_str(), w.late, (unsigned long long)w.first_late);
      note("%s: %u addresses after the failing response, %u at the bound", w.what.c_str(), w.after, w.at_bound);
    }
  }

 private:
  struct Channel {
    bool valid, ready, first;
    unsigned id;
    uint64_t lo, hi;
  };

  Env& env_;
  std::deque<Watched> watched_;
  std::deque<uint64_t> entries_;  // entry reads accepted and not yet answered, in order
  bool pending_[2] = {false, false};
  // an address was held back, and one has been valid in every cycle since
  bool backed_[2] = {false, false};

  static bool on_data(const Watched& w, const Channel& c) {
    if (c.id != w.id) return false;
    for (auto& p : w.buf.pieces)
      if (p.used && c.lo < p.addr + p.used && p.addr < c.hi) return true;
    return false;
  }

  static bool on_list(const Watched& w, uint64_t a) {
    return w.buf.sg && a >= w.buf.addr && a < w.buf.addr + 16 * w.buf.pieces.size();
  }

  bool owns(const Watched& w, unsigned channel, const Channel& c) const {
    if (channel == 1) return w.write && on_data(w, c);
    return (!w.write && on_data(w, c)) || (c.id == kSgFetchId && on_list(w, c.lo));
  }

  void sample() {
    Top* t = env_.top();
    if (!env_.tb.rst_ni()) {
      entries_.clear();
      pending_[0] = pending_[1] = false;
      backed_[0] = backed_[1] = false;
      return;
    }
    const uint64_t now = env_.mem.cycle();

    // failing responses
    const bool r_fire = t->m_axi_rvalid_i && t->m_axi_rready_o;
    const bool b_fire = t->m_axi_bvalid_i && t->m_axi_bready_o;
    uint64_t entry = UINT64_MAX;
    if (r_fire && t->m_axi_rid_i == kSgFetchId && !entries_.empty()) {
      entry = entries_.front();
      entries_.pop_front();
    }
    for (auto& w : watched_) {
      if (w.failed != UINT64_MAX) continue;
      bool fails = false;
      if (!w.write && r_fire && t->m_axi_rid_i == w.id && t->m_axi_rresp_i != RESP_OKAY) fails = true;
      if (w.write && b_fire && t->m_axi_bid_i == w.id && t->m_axi_bresp_i != RESP_OKAY) fails = true;
      if (entry != UINT64_MAX && on_list(w, entry) &&
          (t->m_axi_rresp_i != RESP_OKAY || (w.fail_entry >= 0 && entry == w.buf.addr + 16 * uint64_t(w.fail_entry))))
        fails = true;
      if (fails) w.failed = now;
    }

    // first presentations on both address channels
    Channel ch[2];
    ch[0] = {bool(t->m_axi_arvalid_o), bool(t->m_axi_arready_i), false, unsigned(t->m_axi_arid_o),
             uint64_t(t->m_axi_araddr_o), uint64_t(t->m_axi_araddr_o) + 16 * (uint64_t(t->m_axi_arlen_o) + 1)};
    ch[1] = {bool(t->m_axi_awvalid_o), bool(t->m_axi_awready_i), false, unsigned(t->m_axi_awid_o),
             uint64_t(t->m_axi_awaddr_o), uint64_t(t->m_axi_awaddr_o) + 16 * (uint64_t(t->m_axi_awlen_o) + 1)};
    for (unsigned c = 0; c < 2; c++) ch[c].first = ch[c].valid && !pending_[c];

    for (auto& w : watched_) {
      if (w.failed == UINT64_MAX) continue;
      for (unsigned c = 0; c < 2; c++) {
        if (ch[c].first && owns(w, c, ch[c]) && now > w.failed) {
          w.after++;
          if (now == w.failed + kStopCycles) w.at_bound++;
          if (now > w.failed + kStopCycles && now != w.behind[c] && w.late++ == 0) w.first_late = now - w.failed;
        }
        if (now == w.failed + kStopCycles && ch[c].valid && backed_[c]) w.held[c] = true;
        if (w.held[c] && ch[c].valid && ch[c].ready) {
          w.behind[c] = now + 1;
          w.held[c] = false;
        }
      }
    }

    if (ch[0].valid && ch[0].ready && ch[0].id == kSgFetchId) entries_.push_back(ch[0].lo);
    for (unsigned c = 0; c < 2; c++) {
      pending_[c] = ch[c].valid && !ch[c].ready;
      backed_[c] = ch[c].valid && (!ch[c].ready || backed_[c]);
    }
  }
};

}  // namespace

// every alignment and lengths from 1 byte to 32 KB in both directions on all clients at once
PCP_TEST(random_all) {
  Env env(AxiMemConfig::stress(), 3'000'000);
  random_clients(env);
  random_traffic(env, 24, 0);
  // every alignment of start and length on a short buffer, both directions
  for (unsigned off = 0; off < 16; off++) {
    for (unsigned len = 1; len <= 48; len += 1 + env.rand(4)) {
      env.rd[RD_PROF_MASK].push(env.read_of(env.direct(len, off)));
      env.wr[WR_ENC_OUT].push(env.write_of(env.direct(len, 15 - off)));
    }
  }
  env.run_until_quiet(2'900'000);
  check(total_completed(env) > 24 * 8, "transfers completed");
  note("reordered %llu interleaved %llu max rd %u max wr %u", (unsigned long long)env.mem.reordered_bursts(),
       (unsigned long long)env.mem.interleaved_beats(), env.mem.max_rd_outstanding_seen(),
       env.mem.max_wr_outstanding_seen());
  check(env.mem.reordered_bursts() > 0 && env.mem.interleaved_beats() > 0, "the memory reordered and interleaved");
}

// scatter lists with random pieces, unaligned entry lengths and pieces longer than the buffer
PCP_TEST(scatter_lists) {
  Env env(AxiMemConfig::stress(), 2'000'000);
  random_clients(env);
  random_traffic(env, 12, 100);
  // single-byte pieces, and one piece holding the whole buffer
  env.rd[RD_LLR].push(env.read_of(env.scatter(77, 1)));
  env.wr[WR_DEC_RESULT].push(env.write_of(env.scatter(53, 1)));
  env.rd[RD_DESC].push(env.read_of(env.scatter(4000, 100000, 2, true)));
  env.wr[WR_CPL].push(env.write_of(env.scatter(3000, 100000, 2, true)));
  env.run_until_quiet(1'900'000);
  check(total_completed(env) >= 12 * 8, "transfers completed");
}

// 16 reads and 8 writes outstanding behind a slow memory
PCP_TEST(full_load) {
  AxiMemConfig cfg;
  cfg.rd_lat_min = 150;
  cfg.rd_lat_max = 250;
  cfg.wr_lat_min = 150;
  cfg.wr_lat_max = 250;
  cfg.reorder = true;
  cfg.interleave = true;
  Env env(cfg, 1'000'000);
  for (unsigned k = 0; k < 3; k++) {
    for (unsigned c = 0; c < kRdClients; c++)
      if (client_present_rd(c)) env.rd[c].push(env.read_of(env.direct(16384 + 16 * k, k)));
    for (unsigned c = 0; c < kWrClients; c++)
      if (client_present_wr(c)) env.wr[c].push(env.write_of(env.direct(16384 + 16 * k, 3 * k)));
  }
  env.run_until_quiet(900'000);
  PCP_CHECK_EQ(env.mem.max_rd_outstanding_seen(), 16, "most read bursts outstanding");
  PCP_CHECK_EQ(env.mem.max_wr_outstanding_seen(), 8, "most write bursts outstanding");
}

// with the address port always ready and a slow memory, the first 16 read addresses leave on
// 16 consecutive cycles
PCP_TEST(ar_back_to_back) {
  AxiMemConfig cfg;
  cfg.rd_lat_min = 150;
  cfg.rd_lat_max = 150;
  Env env(cfg, 200'000);
  unsigned run = 0;
  unsigned longest = 0;
  env.tb.on_before_edge([&] {
    Top* t = env.top();
    run = (t->m_axi_arvalid_o && t->m_axi_arready_i) ? run + 1 : 0;
    longest = std::max(longest, run);
  });
  env.rd[RD_LLR].push(env.read_of(env.direct(16384, 0)));
  env.rd[RD_ENC_PAYLOAD].push(env.read_of(env.direct(16384, 0)));
  env.run_until_quiet(100'000);
  PCP_CHECK_EQ(env.mem.max_rd_outstanding_seen(), 16, "most read bursts outstanding");
  check(longest >= 16, "longest run of read addresses on consecutive cycles is %u", longest);
}

// a client that takes a beat in 20 cycles beside a fast one, with rready checked high by the memory
PCP_TEST(slow_client) {
  AxiMemConfig cfg = AxiMemConfig::stress();
  cfg.r_valid_pct = 100;
  cfg.ar_ready_pct = 100;
  Env env(cfg, 2'000'000);
  env.rd[RD_LLR].ready_pct = 5;
  env.rd[RD_ENC_PAYLOAD].ready_pct = 100;
  env.rd[RD_LLR].push(env.read_of(env.direct(16384, 3)));
  env.rd[RD_ENC_PAYLOAD].push(env.read_of(env.direct(16384, 9)));
  uint64_t start = env.tb.cycle();
  env.tb.wait_until([&] { return env.rd[RD_ENC_PAYLOAD].completed() == 1; }, 20'000, "the fast client");
  uint64_t fast = env.tb.cycle() - start;
  note("fast client took %llu cycles, slow client has taken %llu beats", (unsigned long long)fast,
       (unsigned long long)env.rd[RD_LLR].beats_taken);
  // 1024 beats at one a cycle plus the memory latency, with room for the slow client's share
  check(fast < 3000, "fast client finished 16 KB in %llu cycles", (unsigned long long)fast);
  check(env.rd[RD_LLR].completed() == 0, "slow client still busy when the fast one finished");
  env.run_until_quiet(1'000'000);
}

// a writer that offers a beat about every 30 cycles beside a fast one. Bursts go out whole, and
// the write data channel never idles inside a burst.
PCP_TEST(slow_writer) {
  AxiMemConfig cfg = AxiMemConfig::stress();
  cfg.aw_ready_pct = 100;
  cfg.w_ready_pct = 100;
  Env env(cfg, 2'000'000);
  unsigned gaps = 0;
  bool inside = false;
  env.tb.on_before_edge([&] {
    Top* t = env.top();
    if (inside && !t->m_axi_wvalid_o) gaps++;
    if (t->m_axi_wvalid_o && t->m_axi_wready_i) inside = !t->m_axi_wlast_o;
  });
  env.wr[WR_ENC_OUT].valid_pct = 3;
  env.wr[WR_ENC_OUT].push(env.write_of(env.direct(16384, 3)));
  env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(16384, 9)));
  uint64_t start = env.tb.cycle();
  env.tb.wait_until([&] { return env.wr[WR_DEC_RESULT].completed() == 1; }, 20'000, "the fast writer");
  uint64_t fast = env.tb.cycle() - start;
  check(fast < 3000, "fast writer finished 16 KB in %llu cycles", (unsigned long long)fast);
  check(env.wr[WR_ENC_OUT].completed() == 0, "slow writer still busy when the fast one finished");
  env.run_until_quiet(1'000'000);
  PCP_CHECK_EQ(gaps, 0, "cycles without write data inside a burst");
}

// one long write at one beat a cycle: from the first beat of its second burst to its last beat,
// the write data channel never idles, whatever the buffer's offset in its first word. The first
// burst leaves the buffer before the second is whole, so the gap after it is only noted
PCP_TEST(wr_stream_rate) {
  for (unsigned offset : {0u, 5u, 15u}) {
    Env env(AxiMemConfig::fast(), 200'000);
    std::vector<uint64_t> fired;
    size_t second = 0;
    env.tb.on_before_edge([&] {
      Top* t = env.top();
      if (!(t->m_axi_wvalid_o && t->m_axi_wready_i)) return;
      fired.push_back(env.tb.cycle());
      if (t->m_axi_wlast_o && second == 0) second = fired.size();
    });
    env.wr[WR_DEC_RESULT].gap_max = 0;
    env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(16384, offset)));
    env.run_until_quiet(100'000);
    size_t expect = (offset + 16384 + 15) / 16;
    check(fired.size() == expect, "%zu W beats of a 16 KB write at offset %u, expected %zu", fired.size(),
          offset, expect);
    if (second == 0 || second >= fired.size()) {
      check(false, "no second burst at offset %u", offset);
      continue;
    }
    uint64_t span = fired.back() - fired[second] + 1;
    check(span == fired.size() - second, "%llu cycles for the %zu W beats from the second burst on, offset %u",
          (unsigned long long)span, fired.size() - second, offset);
    note("offset %u: %llu idle cycles after the first burst", offset,
         (unsigned long long)(fired[second] - fired[second - 1] - 1));
  }
}

// SLVERR and DECERR in mid-burst: the owning transfer fails, the others complete, every beat is taken
PCP_TEST(read_error) {
  for (unsigned resp : {unsigned(RESP_SLVERR), unsigned(RESP_DECERR)}) {
    Env env(AxiMemConfig::stress(), 1'000'000);
    random_clients(env);
    StopMonitor stops(env);
    Buffer bad = env.direct(16384, 5);
    unsigned bad_bursts = 0;
    unsigned in_flight_at_error = 0;
    bool pending = false, failed = false;
    env.tb.on_before_edge([&] {
      Top* t = env.top();
      if (t->m_axi_rvalid_i && t->m_axi_rready_o && t->m_axi_rresp_i && t->m_axi_rid_i == RD_LLR && !failed) {
        in_flight_at_error = env.mem.rd_outstanding();
        failed = true;
      }
      bool valid = t->m_axi_arvalid_o;
      uint64_t a = t->m_axi_araddr_o;
      if (valid && !pending && a + 16 * (t->m_axi_arlen_o + 1u) > bad.addr && a < bad.addr + bad.len) bad_bursts++;
      pending = valid && !t->m_axi_arready_i;
    });
    RdXfer x = env.read_of(bad);
    x.status = ST_DMA_ERROR;
    env.mem.add_error(bad.addr + 3000, 8, resp, true, false);
    env.rd[RD_LLR].push(x);
    env.rd[RD_LLR].push(env.read_of(env.direct(3000, 1)));
    stops.watch("direct read", false, RD_LLR, bad);
    // a scattered read whose third piece fails
    Buffer list = env.scatter(2000, 300);
    RdXfer y = env.read_of(list);
    y.status = ST_DMA_ERROR;
    env.mem.add_error(list.pieces[2].addr + list.pieces[2].used - 1, 1, resp, true, false);
    env.rd[RD_ENC_MASK].push(y);
    env.rd[RD_ENC_MASK].push(env.read_of(env.direct(500, 7)));
    stops.watch("scattered read", false, RD_ENC_MASK, list);
    // an entry read that fails
    Buffer list2 = env.scatter(900, 200);
    RdXfer z = env.read_of(list2);
    z.status = ST_DMA_ERROR;
    env.mem.add_error(list2.addr + 16 * 2, 16, resp, true, false);
    env.rd[RD_DESC].push(z);
    env.rd[RD_DESC].push(env.read_of(env.direct(64, 0)));
    stops.watch("read whose entry read fails", false, RD_DESC, list2);
    random_traffic(env, 4, 20);
    env.run_until_quiet(900'000);
    check(env.mem.error_responses() >= 3, "error responses were given");
    // 16 bursts may be in flight when the error returns, and the buffer needs 65
    check(bad_bursts < 40, "failed read stopped issuing bursts after %u", bad_bursts);
    stops.check_all();
    check(in_flight_at_error > 1, "%u read bursts outstanding at the error", in_flight_at_error);
  }
}

// a write whose burst is answered SLVERR or DECERR fails, and the others complete
PCP_TEST(write_error) {
  for (unsigned resp : {unsigned(RESP_SLVERR), unsigned(RESP_DECERR)}) {
    Env env(AxiMemConfig::stress(), 1'000'000);
    random_clients(env);
    StopMonitor stops(env);
    Buffer bad = env.direct(16384, 11);
    unsigned bad_bursts = 0;
    unsigned in_flight_at_error = 0;
    bool pending = false, failed = false;
    env.tb.on_before_edge([&] {
      Top* t = env.top();
      if (t->m_axi_bvalid_i && t->m_axi_bready_o && t->m_axi_bresp_i && t->m_axi_bid_i == WR_DEC_RESULT && !failed) {
        in_flight_at_error = env.mem.wr_outstanding();
        failed = true;
      }
      bool valid = t->m_axi_awvalid_o;
      uint64_t a = t->m_axi_awaddr_o;
      if (valid && !pending && a + 16 * (t->m_axi_awlen_o + 1u) > bad.addr && a < bad.addr + bad.len) bad_bursts++;
      pending = valid && !t->m_axi_awready_i;
    });
    WrXfer x = env.write_of(bad);
    x.status = ST_DMA_ERROR;
    env.mem.add_error(bad.addr + 2100, 8, resp, false, true);
    env.wr[WR_DEC_RESULT].push(x);
    env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(5000, 2)));
    stops.watch("direct write", true, WR_DEC_RESULT, bad);
    // a scattered write whose list read fails
    Buffer list = env.scatter(1500, 200);
    WrXfer y = env.write_of(list);
    y.status = ST_DMA_ERROR;
    env.mem.add_error(list.addr + 16, 16, resp, true, false);
    env.wr[WR_ENC_OUT].push(y);
    env.wr[WR_ENC_OUT].push(env.write_of(env.direct(700, 9)));
    stops.watch("write whose entry read fails", true, WR_ENC_OUT, list);
    random_traffic(env, 4, 20);
    env.run_until_quiet(900'000);
    check(env.mem.error_responses() >= 2, "error responses were given");
    // 8 bursts may be in flight when the error returns, and the buffer needs 65
    check(bad_bursts < 30, "failed write stopped issuing bursts after %u", bad_bursts);
    stops.check_all();
    check(in_flight_at_error > 1, "%u write bursts outstanding at the error", in_flight_at_error);
  }
}

// Failures timed against the bursts of their own transfer, on a burst response and on the second
// list entry (a non-OKAY entry read, a zero-length entry and a last flag before the buffer is
// covered), in both directions with the address channels always ready. The failing beat of a read
// and the memory latency otherwise are swept, so that some failure comes just before a burst is
// granted. Every kind must present an address exactly at the bound, and none after it.
PCP_TEST(error_stop_bound) {
  enum Kind : unsigned { kBurst, kEntryRead, kZeroEntry, kEarlyLast };
  const char* kinds[4] = {"burst response", "entry read", "zero-length entry", "early last flag"};
  for (bool write : {false, true}) {
    const char* dir = write ? "write" : "read";
    const unsigned id = write ? unsigned(WR_DEC_RESULT) : unsigned(RD_LLR);
    for (unsigned kind = kBurst; kind <= kEarlyLast; kind++) {
      unsigned reached = 0;
      for (unsigned step = 1; step <= 20; step++) {
        AxiMemConfig cfg;
        if (kind == kBurst && write)
          cfg.wr_lat_min = cfg.wr_lat_max = step;
        else if (kind != kBurst)
          cfg.rd_lat_min = cfg.rd_lat_max = step;
        Env env(cfg, 100'000);
        StopMonitor stops(env);
        env.rd[RD_LLR].gap_max = 0;
        env.wr[WR_DEC_RESULT].gap_max = 0;

        Buffer b;
        int fail_entry = -1;
        if (kind == kBurst) {
          // a read fails on one beat of its fourth or fifth burst, whose data comes at the pace of
          // the buffer space freed, a write on the fourth burst
          b = env.direct(write ? 16384 : 4096, 0);
          env.mem.add_error(b.addr + 3 * 256 + (write ? 0 : 16 * step), 16, RESP_SLVERR, !write, write);
        } else {
          b.sg = true;
          for (uint32_t n : {4096u, 512u, 512u}) b.pieces.push_back({env.alloc(n, 16), n, n});
          b.len = 4096 + 512 + 512;
          b.addr = env.alloc(16 * 3, 16);
          for (unsigned i = 0; i < 3; i++)
            env.write_entry(b.addr + 16 * i, b.pieces[i].addr, b.pieces[i].len, i == 2 || (i == 1 && kind == kEarlyLast));
          if (kind == kEntryRead) env.mem.add_error(b.addr + 16, 16, RESP_SLVERR, true, false);
          if (kind == kZeroEntry) {
            env.mem.wr32(b.addr + 16 + 8, 0);
            b.pieces[1].used = 0;
          }
          fail_entry = 1;
          b.pieces.resize(2);
        }
        const unsigned status = kind == kBurst || kind == kEntryRead ? ST_DMA_ERROR : ST_SG_ERROR;
        if (write) {
          WrXfer x = env.write_of(b);
          x.data.resize(b.len);
          x.status = status;
          env.wr[WR_DEC_RESULT].push(x);
        } else {
          RdXfer x = env.read_of(b);
          x.status = status;
          env.rd[RD_LLR].push(x);
        }
        Watched& w = stops.watch(std::string(dir) + ", " + kinds[kind], write, id, b, fail_entry);
        env.run_until_quiet(90'000);
        stops.check_all();
        reached += w.at_bound > 0 ? 1 : 0;
      }
      check(reached > 0, "%s, %s: no address first presented %llu cycles after the failing response", dir,
            kinds[kind], (unsigned long long)kStopCycles);
    }
  }
}

// the last entry and its piece end a mapped region with DECERR beyond: the walker reads no further
PCP_TEST(sg_last_at_region_end) {
  Env env(AxiMemConfig::stress(), 400'000);
  for (unsigned round = 0; round < 4; round++) {
    for (bool write : {false, true}) {
      uint64_t region = 0x7'0000'0000ULL + uint64_t(round * 2 + write) * 0x10'0000ULL;
      uint64_t end = region + 0x2000;
      unsigned entries = 1 + round;
      Buffer b;
      b.sg = true;
      b.addr = end - 16 * entries;
      uint32_t len = 0;
      for (unsigned i = 0; i < entries; i++) {
        uint32_t n = env.between(1, 300);
        uint64_t at = i + 1 == entries ? end - 0x1000 - n : region + 0x200 * i + env.rand(16);
        b.pieces.push_back({at, n, n});
        len += n;
      }
      // the last piece ends where the list's page ends its mapping
      b.pieces.back().addr = end - 0x1000 - b.pieces.back().len;
      b.len = len;
      for (unsigned i = 0; i < entries; i++)
        env.write_entry(b.addr + 16 * i, b.pieces[i].addr, b.pieces[i].len, i + 1 == entries);
      env.mem.add_error(end, 0x1000, RESP_DECERR);
      env.mem.add_error(end - 0x1000, 0x1000 - 16 * entries, RESP_DECERR);
      if (write)
        env.wr[WR_DEC_RESULT].push(env.write_of(b));
      else
        env.rd[RD_LLR].push(env.read_of(b));
    }
  }
  env.run_until_quiet(390'000);
  PCP_CHECK_EQ(env.mem.error_responses(), 0, "error responses");
}

// a zero-length entry or a list that ends early fails with SG_ERROR, and later transfers still work
PCP_TEST(sg_errors) {
  Env env(AxiMemConfig::stress(), 600'000);
  StopMonitor stops(env);
  random_clients(env);
  const char* names[3] = {"zero-length entry", "last flag before the buffer is covered", "list shorter than its buffer"};
  for (unsigned variant = 0; variant < 3; variant++) {
    for (bool write : {false, true}) {
      Buffer b = env.scatter(env.between(200, 3000), 250);
      size_t i = b.pieces.size() - 1;
      if (variant == 0) {
        // a zero-length entry in the middle
        i = b.pieces.size() / 2;
        env.mem.wr32(b.addr + 16 * i + 8, 0);
        b.pieces[i].used = 0;
        b.pieces.resize(i + 1);
      } else if (variant == 1) {
        // the last flag on an entry before the buffer is covered
        i = b.pieces.size() > 1 ? b.pieces.size() - 2 : 0;
        if (b.pieces.size() == 1) b.len += 1;
        env.mem.wr32(b.addr + 16 * i + 12, 1);
        b.pieces.resize(i + 1);
      } else {
        // a buffer one byte longer than its list
        b.len += 1;
      }
      stops.watch(std::string(write ? "write, " : "read, ") + names[variant], write, write ? WR_ENC_OUT : RD_PROF_MASK, b,
                  int(i));
      if (write) {
        WrXfer x = env.write_of(b);
        x.data.resize(b.len);
        x.status = ST_SG_ERROR;
        env.wr[WR_ENC_OUT].push(x);
        env.wr[WR_ENC_OUT].push(env.write_of(env.direct(100, 3)));
      } else {
        RdXfer x = env.read_of(b);
        x.status = ST_SG_ERROR;
        env.rd[RD_PROF_MASK].push(x);
        env.rd[RD_PROF_MASK].push(env.read_of(env.direct(100, 3)));
      }
    }
  }
  random_traffic(env, 3, 30);
  env.run_until_quiet(590'000);
  stops.check_all();
}

// cancel during a read, before any data, and during a scattered read
PCP_TEST(cancel_read) {
  Env env(AxiMemConfig::stress(), 600'000);
  random_clients(env);
  for (int after : {0, 1, 20, 300}) {
    RdXfer x = env.read_of(env.direct(32768, after % 16));
    x.status = ST_ABORTED;
    x.cancel_after = after;
    env.rd[RD_LLR].push(x);
    env.rd[RD_LLR].push(env.read_of(env.direct(777, 5)));
    RdXfer y = env.read_of(env.scatter(6000, 100));
    y.status = ST_ABORTED;
    y.cancel_after = after;
    env.rd[RD_ENC_PAYLOAD].push(y);
    env.rd[RD_ENC_PAYLOAD].push(env.read_of(env.direct(300, 1)));
  }
  random_traffic(env, 3, 20);
  env.run_until_quiet(590'000);
}

// a read response with no burst outstanding is taken and trips the design's assertion
PCP_TEST(unknown_read_id) {
  Env env(AxiMemConfig::fast(), 10'000);
  env.rd[RD_LLR].push(env.read_of(env.direct(100, 3)));
  env.run_until_quiet(5'000);
  env.mem.inject_read_response(RD_LLR, 1, RESP_OKAY);
  bool fired = false;
  try {
    env.tb.step(20);
  } catch (TestAbort&) {
    fired = true;
  }
  // the failure this test expects is the design's assertion
  auto& failures = test_state().failures;
  bool only_assertion = failures.size() == 1 && failures[0].find("assertion") != std::string::npos;
  if (only_assertion) failures.clear();
  check(fired && only_assertion, "unknown read ID assertion fired");
  PCP_CHECK_EQ(env.mem.fake_taken(), 1, "beats of the unknown response taken");
}

PCP_TEST(unknown_write_id) {
  Env env(AxiMemConfig::fast(), 10'000);
  env.wr[WR_CPL].push(env.write_of(env.direct(32, 0)));
  env.run_until_quiet(5'000);
  env.mem.inject_write_response(WR_DEC_RESULT, RESP_OKAY);
  bool fired = false;
  try {
    env.tb.step(20);
  } catch (TestAbort&) {
    fired = true;
  }
  auto& failures = test_state().failures;
  bool only_assertion = failures.size() == 1 && failures[0].find("assertion") != std::string::npos;
  if (only_assertion) failures.clear();
  check(fired && only_assertion, "unknown write ID assertion fired");
  PCP_CHECK_EQ(env.mem.fake_taken(), 1, "unknown write response taken");
}

// reset of the DMA and the memory together in mid-traffic, and of the DMA alone while idle
PCP_TEST(reset_mid_traffic) {
  Env env(AxiMemConfig::stress(), 2'000'000);
  random_clients(env);
  for (unsigned round = 0; round < 3; round++) {
    // 32 KB in each direction takes longer than the wait before the reset
    env.rd[RD_LLR].push(env.read_of(env.direct(32768, round)));
    env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(32768, round + 7)));
    random_traffic(env, 6, 25);
    env.tb.step(300 + env.rand(1200));
    check(!env.top()->idle_o, "traffic in flight before the reset");
    env.reset_all();
    check(env.top()->idle_o, "idle_o after reset");
  }
  random_traffic(env, 4, 25);
  env.run_until_quiet(1'000'000);
  // the block alone, once idle
  env.tb.reset_block(3, true);
  random_traffic(env, 4, 25);
  env.run_until_quiet(800'000);
}

// no port takes a transfer while reset is held, and requests in the first cycle after reset
// are taken at once and complete
PCP_TEST(reset_ports) {
  Env env(AxiMemConfig::stress(), 400'000);
  for (auto& c : env.rd) c.gap_max = 0;
  for (auto& c : env.wr) c.gap_max = 0;
  uint8_t rd_present = 0, wr_present = 0;
  for (unsigned c = 0; c < kRdClients; c++)
    if (client_present_rd(c)) rd_present |= uint8_t(1u << c);
  for (unsigned c = 0; c < kWrClients; c++)
    if (client_present_wr(c)) wr_present |= uint8_t(1u << c);

  for (unsigned round = 0; round < 3; round++) {
    // traffic in flight, except in the first round
    if (round > 0) {
      random_traffic(env, 4, 30);
      env.tb.step(200 + env.rand(600));
      check(!env.top()->idle_o, "traffic in flight before reset %u", round);
    }
    for (auto& c : env.rd) c.reset();
    for (auto& c : env.wr) c.reset();
    env.clear_inputs();
    env.tb.assert_reset();
    env.mem.reset();

    // every request raised, in two cycles of the reset
    for (unsigned cycle = 0; cycle < 2; cycle++) {
      Top* t = env.top();
      t->rd_req_valid_i = rd_present;
      t->wr_req_valid_i = wr_present;
      for (unsigned c = 0; c < kRdClients; c++) put_bits(t->rd_req_i, c * kReqBits + 1, 32, 64);
      for (unsigned c = 0; c < kWrClients; c++) put_bits(t->wr_req_i, c * kReqBits + 1, 32, 64);
      t->wr_beat_valid_i = wr_present;
      t->rd_beat_ready_i = rd_present;
      t->wr_done_ready_i = wr_present;
      t->eval();
      PCP_CHECK_EQ(t->rd_req_ready_o, 0, "read request ready in reset");
      PCP_CHECK_EQ(t->wr_req_ready_o, 0, "write request ready in reset");
      PCP_CHECK_EQ(t->wr_beat_ready_o, 0, "write beat ready in reset");
      PCP_CHECK_EQ(t->rd_beat_valid_o, 0, "read beat valid in reset");
      PCP_CHECK_EQ(t->wr_done_valid_o, 0, "write done valid in reset");
      PCP_CHECK_EQ(t->m_axi_arvalid_o | t->m_axi_awvalid_o | t->m_axi_wvalid_o, 0, "axi valid in reset");
      PCP_CHECK_EQ(t->m_axi_rready_o | t->m_axi_bready_o, 0, "axi ready in reset");
      env.tb.step(1);
    }
    env.clear_inputs();
    env.top()->eval();

    // one transfer on every client, requested in the first cycle after reset
    for (unsigned c = 0; c < kRdClients; c++)
      if (client_present_rd(c)) env.rd[c].push(env.read_of(env.direct(env.between(1, 600), env.rand(16))));
    for (unsigned c = 0; c < kWrClients; c++)
      if (client_present_wr(c)) env.wr[c].push(env.write_of(env.direct(env.between(1, 600), env.rand(16))));
    env.tb.release_reset();
    env.tb.step(2);
    // the combining read waits behind the combining write requested with it
    for (unsigned c = 0; c < kRdClients; c++)
      if (client_present_rd(c) && c != RD_COMB) check(env.rd[c].open(), "read client %u took its first request at once", c);
    for (unsigned c = 0; c < kWrClients; c++)
      if (client_present_wr(c)) check(env.wr[c].open(), "write client %u took its first request at once", c);
    env.run_until_quiet(100'000);
  }
}

// a combining read waits until the requested combining write-back has reported done
PCP_TEST(comb_order) {
  if (!kCombine) {
    // the combining clients are tied off in this build
    Env env(AxiMemConfig::fast(), 10'000);
    env.top()->rd_req_valid_i = 1u << RD_COMB;
    env.top()->wr_req_valid_i = 1u << WR_COMB;
    env.top()->eval();
    PCP_CHECK_EQ(env.top()->rd_req_ready_o >> RD_COMB & 1, 0, "combining read request ready");
    PCP_CHECK_EQ(env.top()->wr_req_ready_o >> WR_COMB & 1, 0, "combining write request ready");
    return;
  }
  Env env(AxiMemConfig::stress(), 400'000);
  bool write_done = false;
  unsigned early_reads = 0;
  env.mem.on_access = [&](const AxiAccess& a) {
    if (!a.write && a.id == RD_COMB && !write_done) early_reads++;
  };
  for (unsigned round = 0; round < 3; round++) {
    write_done = false;
    Buffer buf = env.direct(env.between(100, 4000), env.rand(16));
    WrXfer w = env.write_of(buf);
    w.on_done = [&](unsigned) { write_done = true; };
    RdXfer r;
    r.buf = buf;
    r.expect = w.data;
    env.mem.hold_writes(1u << WR_COMB);
    env.wr[WR_COMB].push(w);
    env.tb.step(5);
    env.rd[RD_COMB].push(r);
    // other clients keep moving meanwhile
    env.rd[RD_LLR].push(env.read_of(env.direct(2000, 3)));
    env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(2000, 3)));
    env.tb.wait_until([&] { return env.rd[RD_LLR].completed() == round + 1; }, 50'000, "an unrelated read");
    env.tb.step(200);
    check(env.rd[RD_COMB].completed() == round, "combining read held behind the write-back");
    env.mem.hold_writes(0);
    env.run_until_quiet(100'000);
  }
  PCP_CHECK_EQ(early_reads, 0, "combining reads issued before the write-back was done");
}

// the combining client's read, add and write-back, with the next read requested in the cycle of
// the write request: every read returns the sums of the write before it, through scatter lists
// at odd alignments and beside other traffic
PCP_TEST(comb_read_add_write) {
  if (!kCombine) {
    // the tied-off combining clients take no request and answer nothing beside other traffic
    Env env(AxiMemConfig::stress(), 400'000);
    unsigned answers = 0;
    env.tb.on_after_edge([&] {
      if (!env.tb.rst_ni()) return;
      env.top()->rd_req_valid_i |= 1u << RD_COMB;
      env.top()->wr_req_valid_i |= 1u << WR_COMB;
      env.top()->wr_beat_valid_i |= 1u << WR_COMB;
    });
    env.tb.on_before_edge([&] {
      Top* t = env.top();
      answers += (t->rd_req_ready_o >> RD_COMB & 1) + (t->rd_beat_valid_o >> RD_COMB & 1) +
                 (t->wr_req_ready_o >> WR_COMB & 1) + (t->wr_beat_ready_o >> WR_COMB & 1) +
                 (t->wr_done_valid_o >> WR_COMB & 1);
    });
    random_traffic(env, 3, 20);
    env.run_until_quiet(390'000);
    PCP_CHECK_EQ(answers, 0, "cycles in which a tied-off combining client answered");
    return;
  }
  Env env(AxiMemConfig::stress(), 1'500'000);
  env.rd[RD_COMB].gap_max = 0;
  env.wr[WR_COMB].gap_max = 0;
  const unsigned rounds = 40;
  unsigned reads_done = 0, writes_done = 0, sg_rounds = 0;
  std::function<void(unsigned, const Buffer&, std::vector<uint8_t>)> read_round;
  read_round = [&](unsigned round, const Buffer& buf, std::vector<uint8_t> expect) {
    RdXfer r;
    r.buf = buf;
    r.expect = expect;
    r.on_done = [&, round, buf, expect](unsigned status) {
      PCP_CHECK_EQ(status, ST_OK, "combining read status");
      reads_done++;
      if (round == rounds) return;
      // saturated sums of the stored bytes and a new transmission
      WrXfer w = env.write_of(buf);
      for (size_t i = 0; i < w.data.size(); i++) {
        int sum = int(int8_t(expect[i])) + int(int8_t(env.rng())) % 32;
        w.data[i] = uint8_t(int8_t(std::min(31, std::max(-31, sum))));
      }
      size_t at = 0;
      for (size_t p = 0; p < buf.pieces.size(); p++) {
        for (uint32_t i = 0; i < buf.pieces[p].used; i++) w.windows[p].second[32 + i] = w.data[at + i];
        at += buf.pieces[p].used;
      }
      w.on_done = [&](unsigned) { writes_done++; };
      std::vector<uint8_t> next = w.data;
      env.wr[WR_COMB].push(w);
      read_round(round + 1, buf, next);
    };
    env.rd[RD_COMB].push(r);
  };
  for (unsigned chain = 0; chain < 2; chain++) {
    uint32_t len = 32u << env.rand(9);
    bool sg = chain == 1;
    sg_rounds += sg;
    Buffer buf = sg ? env.scatter(len, env.between(1, 300)) : env.direct(len, 7 + chain);
    RdXfer first = env.read_of(buf);
    read_round(0, buf, first.expect);
    for (unsigned k = 0; k < 3; k++) {
      env.rd[RD_LLR].push(env.read_of(env.direct(env.between(1, 4000), k)));
      env.rd[RD_PROF_MASK].push(env.read_of(env.scatter(env.between(1, 2000), 200)));
      env.wr[WR_DEC_RESULT].push(env.write_of(env.direct(env.between(1, 4000), k + 5)));
    }
    env.run_until_quiet(700'000);
  }
  PCP_CHECK_EQ(reads_done, 2 * (rounds + 1), "combining reads");
  PCP_CHECK_EQ(writes_done, 2 * rounds, "combining write-backs");
  check(sg_rounds == 1, "one chain through a scatter list");
}

// several transfers open on every write client, with the write responses delayed and reordered
// across ids. A client raises a request after its previous last beat whatever its open count, and
// the DMA holds the fifth back; beats and done reports keep request order.
PCP_TEST(wr_open_several) {
  AxiMemConfig cfg = AxiMemConfig::stress();
  cfg.wr_lat_min = 40;
  cfg.wr_lat_max = 200;
  Env env(cfg, 2'000'000);
  random_clients(env);
  for (auto& c : env.wr) {
    c.max_open = 5;
    c.gap_max = 1;
    c.valid_pct = std::max(c.valid_pct, 80u);
  }
  // b responses taken while an older write burst of another id still waits
  std::deque<std::pair<unsigned, uint64_t>> aw_order;
  uint64_t aw_seq = 0, b_overtakes = 0, held_fifth = 0;
  env.tb.on_before_edge([&] {
    Top* t = env.top();
    if (!env.tb.rst_ni()) return;
    if (t->m_axi_bvalid_i && t->m_axi_bready_o) {
      for (auto it = aw_order.begin(); it != aw_order.end(); ++it) {
        if (it->first != (t->m_axi_bid_i & 15u)) continue;
        if (it != aw_order.begin()) b_overtakes++;
        aw_order.erase(it);
        break;
      }
    }
    if (t->m_axi_awvalid_o && t->m_axi_awready_i) aw_order.push_back({t->m_axi_awid_o & 15u, aw_seq++});
    if ((t->wr_req_valid_i >> WR_ENC_OUT & 1) && !(t->wr_req_ready_o >> WR_ENC_OUT & 1) &&
        env.wr[WR_ENC_OUT].open_seen() == 4)
      held_fifth++;
  });
  for (unsigned k = 0; k < 40; k++) {
    for (unsigned c = 0; c < kWrClients; c++) {
      if (!client_present_wr(c)) continue;
      uint32_t len = c == WR_CPL ? 32 : (env.chance(70) ? env.between(1, 300) : random_len(env));
      bool sg = c != WR_CPL && env.chance(20);
      // the held client's first transfers fit in the write bursts allowed outstanding
      if (c == WR_ENC_OUT && k < 6) {
        len = env.between(1, 100);
        sg = false;
      }
      Buffer b = sg ? env.scatter(len, env.between(1, 200)) : env.direct(len, env.rand(16));
      env.wr[c].push(env.write_of(b));
    }
  }
  // responses of one client held back until it has four transfers open
  env.mem.hold_writes(1u << WR_ENC_OUT);
  env.tb.wait_until([&] { return env.wr[WR_ENC_OUT].open_seen() == 4; }, 20'000, "four open transfers");
  env.tb.step(100);
  env.mem.hold_writes(0);
  env.run_until_quiet(1'900'000);
  for (unsigned c = 0; c < kWrClients; c++) {
    if (!client_present_wr(c)) continue;
    PCP_CHECK_EQ(env.wr[c].completed(), 40, "transfers completed on one client");
    PCP_CHECK_EQ(env.wr[c].open_seen(), 4, "most transfers open on one client");
  }
  note("%llu write responses overtook an older burst of another id, fifth request held %llu cycles",
       (unsigned long long)b_overtakes, (unsigned long long)held_fifth);
  check(b_overtakes > 0, "write responses reordered across ids");
  check(held_fifth > 0, "a fifth request waited while four transfers were open");
}

// an error response, or a failed list entry, on one of several open transfers of a client ends
// that transfer alone with DMA_ERROR, and its neighbours in request order complete OK
PCP_TEST(wr_open_error) {
  for (unsigned resp : {unsigned(RESP_SLVERR), unsigned(RESP_DECERR)}) {
    for (unsigned bad_at : {0u, 1u, 3u}) {
      AxiMemConfig cfg = AxiMemConfig::stress();
      cfg.wr_lat_min = 30;
      cfg.wr_lat_max = 120;
      Env env(cfg, 600'000);
      random_clients(env);
      for (auto& c : env.wr) c.max_open = 5;
      env.wr[WR_ENC_OUT].gap_max = 0;
      env.wr[WR_ENC_OUT].valid_pct = 100;
      std::vector<unsigned> order;
      for (unsigned i = 0; i < 6; i++) {
        uint32_t len = i % 3 == 0 ? env.between(500, 1500) : env.between(1, 200);
        if (i == 4) len = env.between(300, 600);
        Buffer b = i == 4 ? env.scatter(len, 100) : env.direct(len, env.rand(16));
        WrXfer x = env.write_of(b);
        if (i == bad_at) {
          x.status = ST_DMA_ERROR;
          env.mem.add_error(b.pieces.back().addr + b.pieces.back().used - 1, 1, resp, false, true);
        }
        if (i == 4) {
          // the list's second entry read fails
          x.status = ST_DMA_ERROR;
          env.mem.add_error(b.addr + 16, 16, resp, true, false);
        }
        x.on_done = [&order, i](unsigned) { order.push_back(i); };
        env.wr[WR_ENC_OUT].push(x);
      }
      env.mem.hold_writes(1u << WR_ENC_OUT);
      env.tb.wait_until([&] { return env.wr[WR_ENC_OUT].open_seen() == 4; }, 20'000, "four open transfers");
      random_traffic(env, 2, 20);
      env.tb.step(50);
      env.mem.hold_writes(0);
      env.run_until_quiet(590'000);
      PCP_CHECK_EQ(order.size(), 6, "transfers done");
      for (unsigned i = 0; i < order.size(); i++) PCP_CHECK_EQ(order[i], i, "done in request order");
      check(env.mem.error_responses() >= 2, "error responses were given");
    }
  }
}

// random traffic with every write client raising its next request as early as the rule allows,
// scatter lists and zero-length-free random pieces included, and a reset of the DMA and the memory
// in mid-traffic
PCP_TEST(random_open) {
  Env env(AxiMemConfig::stress(), 3'000'000);
  random_clients(env);
  for (auto& c : env.wr) {
    c.max_open = 5;
    c.gap_max = env.rand(3);
  }
  random_traffic(env, 6, 30);
  env.tb.step(400 + env.rand(800));
  check(!env.top()->idle_o, "traffic in flight before the reset");
  env.reset_all();
  random_traffic(env, 16, 30);
  env.run_until_quiet(2'900'000);
  unsigned most = 0;
  for (auto& c : env.wr) most = std::max(most, c.open_seen());
  check(most >= 3, "at most %u write transfers open on one client", most);
}

namespace {

// one list alone on one client behind a fixed latency. Every entry read after the first must
// follow the arrival of the entry before it within a few cycles, so entry reads overlap pieces.
struct WalkRun {
  uint64_t cycles = 0;
  unsigned entries = 0;
  unsigned max_gap = 0;
  uint64_t arrived = 0;
  bool seen_entry = false;
};

// entry reads and arrivals of the run in hand
void watch_entries(Env& env, WalkRun*& active) {
  env.tb.on_before_edge([&env, &active] {
    Top* t = env.top();
    if (!active || !env.tb.rst_ni()) return;
    WalkRun& run = *active;
    if (t->m_axi_arvalid_o && t->m_axi_arready_i && t->m_axi_arid_o == kSgFetchId) {
      if (run.seen_entry) run.max_gap = std::max<unsigned>(run.max_gap, unsigned(env.tb.cycle() - run.arrived));
      run.entries++;
    }
    if (t->m_axi_rvalid_i && t->m_axi_rready_o && t->m_axi_rid_i == kSgFetchId) {
      run.arrived = env.tb.cycle();
      run.seen_entry = true;
    }
  });
}

WalkRun walk(Env& env, WalkRun*& active, const Buffer& b, bool write) {
  WalkRun run;
  active = &run;
  uint64_t start = env.tb.cycle();
  if (write)
    env.wr[WR_DEC_RESULT].push(env.write_of(b));
  else
    env.rd[RD_LLR].push(env.read_of(b));
  env.run_until_quiet(200'000);
  run.cycles = env.tb.cycle() - start;
  active = nullptr;
  return run;
}

Buffer list_of(Env& env, uint32_t len, uint32_t piece, unsigned align) {
  Buffer b;
  b.len = len;
  b.sg = true;
  for (uint32_t at = 0; at < len; at += piece) {
    uint32_t n = std::min(piece, len - at);
    uint64_t a = env.alloc(n + align + 16, align > 1 ? align : 1);
    if (align > 1) a = (a + align - 1) / align * align;
    b.pieces.push_back({a, n, n});
    env.heap = std::max(env.heap, a + n + 64);
  }
  b.addr = env.alloc(16 * b.pieces.size(), 16);
  for (size_t i = 0; i < b.pieces.size(); i++)
    env.write_entry(b.addr + 16 * i, b.pieces[i].addr, b.pieces[i].len, i + 1 == b.pieces.size());
  return b;
}

}  // namespace

// one-entry lists, 16-byte pieces and page-sized pieces in both directions at a 40-cycle latency:
// the data is exact, the walker reads each entry within 6 cycles of the one before arriving, a list
// of 16-byte pieces takes about one entry latency a piece, and page-sized pieces cost no more than
// the entry reads ahead of the first piece over a plain buffer
PCP_TEST(sg_walk_overlap) {
  AxiMemConfig cfg;
  cfg.rd_lat_min = cfg.rd_lat_max = 40;
  cfg.wr_lat_min = cfg.wr_lat_max = 40;
  Env env(cfg, 2'000'000);
  for (auto& c : env.rd) c.gap_max = 0;
  for (auto& c : env.wr) c.gap_max = 0;
  WalkRun* active = nullptr;
  watch_entries(env, active);
  for (bool write : {false, true}) {
    const char* dir = write ? "write" : "read";
    // the same 16 KB as a plain buffer, one entry, pages and 16-byte pieces
    WalkRun plain = walk(env, active, env.direct(16384, 0), write);
    Buffer whole = list_of(env, 16384, 16384, 4096);
    WalkRun one = walk(env, active, whole, write);
    WalkRun pages = walk(env, active, list_of(env, 16384, 4096, 4096), write);
    WalkRun odd_pages = walk(env, active, list_of(env, 16384 - 5, 4096, 1), write);
    WalkRun small = walk(env, active, list_of(env, 1024, 16, 16), write);
    WalkRun small_odd = walk(env, active, list_of(env, 1024 - 3, 16, 1), write);
    note("%s: plain %llu, one entry %llu, pages %llu, unaligned pages %llu, 64 x 16 B %llu, unaligned %llu cycles",
         dir, (unsigned long long)plain.cycles, (unsigned long long)one.cycles, (unsigned long long)pages.cycles,
         (unsigned long long)odd_pages.cycles, (unsigned long long)small.cycles, (unsigned long long)small_odd.cycles);
    PCP_CHECK_EQ(plain.entries, 0, "entry reads of a plain buffer");
    PCP_CHECK_EQ(one.entries, 1, "entry reads of a one-entry list");
    PCP_CHECK_EQ(pages.entries, 4, "entry reads of a list of pages");
    PCP_CHECK_EQ(small.entries, 64, "entry reads of a list of 16-byte pieces");
    PCP_CHECK_EQ(small_odd.entries, 64, "entry reads of a list of unaligned 16-byte pieces");
    note("%s: longest wait of an entry read after the previous entry: pages %u, unaligned pages %u, 16 B %u, "
         "unaligned 16 B %u cycles", dir, pages.max_gap, odd_pages.max_gap, small.max_gap, small_odd.max_gap);
    for (const WalkRun* r : {&small, &small_odd})
      check(r->max_gap <= 6, "%s: entry read %u cycles after the previous entry arrived", dir, r->max_gap);
    // one entry latency and a few cycles a piece
    check(small.cycles <= 64 * 48 + 200, "%s: 64 pieces of 16 bytes in %llu cycles", dir,
          (unsigned long long)small.cycles);
    // the first entry read, then the pieces stream as a plain buffer does
    check(pages.cycles <= plain.cycles + 60, "%s: pages in %llu cycles against %llu plain", dir,
          (unsigned long long)pages.cycles, (unsigned long long)plain.cycles);
    check(one.cycles <= plain.cycles + 60, "%s: one entry in %llu cycles against %llu plain", dir,
          (unsigned long long)one.cycles, (unsigned long long)plain.cycles);
  }
}

int main(int argc, char** argv) { return run_tests("dma", argc, argv); }
