#ifndef PCP_AXI_MEM_H
#define PCP_AXI_MEM_H

// AXI4 slave memory for the m_axi_* ports of a Verilated top.
//
//   pcp::AxiMemConfig cfg;                      // or AxiMemConfig::stress(), ::fast()
//   pcp::AxiMem<Vtop> mem(top, seed, cfg);
//   mem.write(addr, buf, n); mem.read(addr, buf, n); mem.wr32(addr, v); mem.rd64(addr) ...
//
// Each cycle, with the inputs settled and clk_i low:
//   mem.before_edge(rst_ni);   // samples the handshakes and checks the master
//   top->clk_i = 1; top->eval();
//   mem.after_edge();          // updates its state and drives the slave inputs
//   top->clk_i = 0; top->eval();
//
//   mem.add_error(lo, len, resp, on_read, on_write)   SLVERR (2) or DECERR (3) on an address range
//   mem.hold_reads(id_mask), mem.hold_writes(id_mask) keep R beats or B responses of these IDs back
//   mem.inject_read_response(id, beats, resp), mem.inject_write_response(id, resp)
//                              stray responses, counted by fake_taken(); with bursts of that ID
//                              outstanding they look like theirs
//   mem.reset()                reset of the interconnect: drops every burst in flight, keeps the bytes
//   mem.idle()                 nothing in flight
//   mem.errors()               protocol violations seen, one message each
//   mem.log()                  every accepted AR and AW, in order
//   mem.rd_outstanding(id), mem.wr_outstanding(id)   id < 0 counts all
//
// The master is checked for: arsize/awsize 4, INCR, cache 4'b0011, prot 0, at most 16 beats, no
// 4 KB crossing, with check_alignment a 16-byte aligned address and no 256-byte crossing, WLAST on
// exactly the last beat, nonzero WSTRB that is contiguous in a beat and, with strict_wstrb, over
// the burst, IDs in rd_ids/wr_ids, the outstanding limits, valid held with a stable payload until
// ready, no valid while rst_ni is low or in its release cycle, and rready high from the second
// rising edge after rst_ni rises.

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace pcp {

enum AxiResp : unsigned {
  RESP_OKAY = 0,
  RESP_EXOKAY = 1,
  RESP_SLVERR = 2,
  RESP_DECERR = 3
};

struct AxiMemConfig {
  unsigned ar_ready_pct = 100;
  unsigned aw_ready_pct = 100;
  unsigned w_ready_pct = 100;
  unsigned r_valid_pct = 100;
  unsigned b_valid_pct = 100;
  unsigned rd_lat_min = 1;
  unsigned rd_lat_max = 1;
  unsigned wr_lat_min = 1;
  unsigned wr_lat_max = 1;
  bool reorder = false;
  bool interleave = false;
  uint32_t rd_ids = 0xBF;
  uint32_t wr_ids = 0x0F;
  unsigned rd_max_outstanding = 16;
  unsigned wr_max_outstanding = 8;
  unsigned w_early_max = 64;
  bool strict_wstrb = true;
  bool check_attrs = true;
  bool check_alignment = true;

  static AxiMemConfig fast() { return AxiMemConfig(); }

  static AxiMemConfig stress() {
    AxiMemConfig c;
    c.ar_ready_pct = 60;
    c.aw_ready_pct = 60;
    c.w_ready_pct = 60;
    c.r_valid_pct = 70;
    c.b_valid_pct = 70;
    c.rd_lat_min = 1;
    c.rd_lat_max = 40;
    c.wr_lat_min = 1;
    c.wr_lat_max = 30;
    c.reorder = true;
    c.interleave = true;
    return c;
  }
};

struct AxiAccess {
  bool write;
  unsigned id;
  uint64_t addr;
  unsigned beats;
  uint64_t cycle;
};

template <class Top>
class AxiMem {
 public:
  AxiMem(Top* top, uint64_t seed, const AxiMemConfig& config = AxiMemConfig())
      : top_(top), cfg_(config), rng_(seed ^ 0xA5A5F00DULL) {
    drive_idle();
  }

  AxiMemConfig& config() { return cfg_; }

  // memory
  uint8_t rd8(uint64_t a) const {
    auto it = pages_.find(a >> kPageBits);
    if (it == pages_.end()) return fill_byte(a);
    return it->second[a & kPageMask];
  }

  void wr8(uint64_t a, uint8_t v) { page(a)[a & kPageMask] = v; }

  void read(uint64_t a, void* dst, size_t n) const {
    uint8_t* d = static_cast<uint8_t*>(dst);
    for (size_t i = 0; i < n; i++) d[i] = rd8(a + i);
  }

  void write(uint64_t a, const void* src, size_t n) {
    const uint8_t* s = static_cast<const uint8_t*>(src);
    for (size_t i = 0; i < n; i++) wr8(a + i, s[i]);
  }

  void fill(uint64_t a, size_t n, uint8_t v) {
    for (size_t i = 0; i < n; i++) wr8(a + i, v);
  }

  std::vector<uint8_t> bytes(uint64_t a, size_t n) const {
    std::vector<uint8_t> v(n);
    read(a, v.data(), n);
    return v;
  }

  uint16_t rd16(uint64_t a) const { return uint16_t(rd_le(a, 2)); }
  uint32_t rd32(uint64_t a) const { return uint32_t(rd_le(a, 4)); }
  uint64_t rd64(uint64_t a) const { return rd_le(a, 8); }
  void wr16(uint64_t a, uint16_t v) { wr_le(a, v, 2); }
  void wr32(uint64_t a, uint32_t v) { wr_le(a, v, 4); }
  void wr64(uint64_t a, uint64_t v) { wr_le(a, v, 8); }

  // error injection
  int add_error(uint64_t lo, uint64_t len, unsigned resp, bool on_read = true, bool on_write = true) {
    err_ranges_.push_back({lo, lo + len, resp, on_read, on_write, true});
    return int(err_ranges_.size()) - 1;
  }

  void remove_error(int handle) {
    if (handle >= 0 && size_t(handle) < err_ranges_.size()) err_ranges_[handle].active = false;
  }

  void clear_errors() { err_ranges_.clear(); }

  // response control
  void hold_reads(uint32_t id_mask) { hold_rd_ = id_mask; }
  void hold_writes(uint32_t id_mask) { hold_wr_ = id_mask; }

  void inject_read_response(unsigned id, unsigned beats, unsigned resp = RESP_OKAY) {
    RdBurst b{};
    b.id = id & 15;
    b.addr = 0;
    b.beats = beats ? beats : 1;
    b.ready_at = cycle_;
    b.fake = true;
    b.fake_resp = resp;
    rd_fake_.push_back(b);
  }

  void inject_write_response(unsigned id, unsigned resp = RESP_OKAY) {
    b_fake_.push_back({id & 15u, resp, cycle_, true});
  }

  uint64_t fake_taken() const { return fake_taken_; }

  // state
  void reset() {
    for (auto& q : rd_q_) q.clear();
    for (auto& q : b_q_) q.clear();
    rd_fake_.clear();
    b_fake_.clear();
    aw_q_.clear();
    w_early_.clear();
    rd_out_.fill(0);
    wr_out_.fill(0);
    r_cur_ = RCur();
    b_cur_ = BCur();
    ar_prev_ = ChanAr();
    aw_prev_ = ChanAr();
    w_prev_ = ChanW();
    hold_rd_ = 0;
    hold_wr_ = 0;
    drive_idle();
  }

  bool idle() const {
    for (auto& q : rd_q_)
      if (!q.empty()) return false;
    for (auto& q : b_q_)
      if (!q.empty()) return false;
    return rd_fake_.empty() && b_fake_.empty() && aw_q_.empty() && w_early_.empty() && !r_cur_.valid &&
           !b_cur_.valid;
  }

  unsigned rd_outstanding(int id = -1) const { return count(rd_out_, id); }
  unsigned wr_outstanding(int id = -1) const { return count(wr_out_, id); }

  const std::vector<std::string>& errors() const { return errors_; }
  void clear_error_list() { errors_.clear(); }
  const std::vector<AxiAccess>& log() const { return log_; }
  void clear_log() { log_.clear(); }
  uint64_t cycle() const { return cycle_; }

  // statistics that show the stress took place
  unsigned max_rd_outstanding_seen() const { return max_rd_seen_; }
  unsigned max_wr_outstanding_seen() const { return max_wr_seen_; }
  uint64_t reordered_bursts() const { return reordered_; }
  uint64_t interleaved_beats() const { return interleaved_; }
  uint64_t error_responses() const { return err_resps_; }

  std::function<void(const AxiAccess&)> on_access;

  // cycle
  void before_edge(bool rst_ni) {
    rst_low_ = !rst_ni;
    ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;

    if (!rst_ni || edges_high_ == 0) {
      if (!rst_ni) edges_high_ = 0;
      // before the first edge, a flop whose reset saw no falling edge still holds its start value
      bool settled = cycle_ > 0;
      if (settled && top_->m_axi_arvalid_o) fail("arvalid high while in reset or in its release cycle");
      if (settled && top_->m_axi_awvalid_o) fail("awvalid high while in reset or in its release cycle");
      if (settled && top_->m_axi_wvalid_o) fail("wvalid high while in reset or in its release cycle");
      ar_prev_ = ChanAr();
      aw_prev_ = ChanAr();
      w_prev_ = ChanW();
      return;
    }

    if (edges_high_ >= 2 && !top_->m_axi_rready_o) fail("rready low outside reset");

    ChanAr ar = sample_ar();
    ChanAr aw = sample_aw();
    ChanW w = sample_w();
    check_stable("AR", ar_prev_, ar);
    check_stable("AW", aw_prev_, aw);
    check_stable_w(w);

    ar_fire_ = ar.valid && top_->m_axi_arready_i;
    aw_fire_ = aw.valid && top_->m_axi_awready_i;
    w_fire_ = w.valid && top_->m_axi_wready_i;
    r_fire_ = r_cur_.valid && top_->m_axi_rready_o;
    b_fire_ = b_cur_.valid && top_->m_axi_bready_o;

    ar.accepted = ar_fire_;
    aw.accepted = aw_fire_;
    w.accepted = w_fire_;
    ar_prev_ = ar;
    aw_prev_ = aw;
    w_prev_ = w;
  }

  void after_edge() {
    cycle_++;
    if (rst_low_) {
      drive_outputs();
      return;
    }
    edges_high_++;

    if (ar_fire_) accept_ar(ar_prev_);
    if (aw_fire_) accept_aw(aw_prev_);
    if (w_fire_) accept_w(w_prev_);
    match_writes();
    if (r_fire_) retire_r();
    if (b_fire_) retire_b();

    choose_r();
    choose_b();
    drive_outputs();
  }

 private:
  static constexpr unsigned kPageBits = 12;
  static constexpr uint64_t kPageMask = (1ULL << kPageBits) - 1;

  struct ErrRange {
    uint64_t lo, hi;
    unsigned resp;
    bool rd, wr, active;
  };

  struct ChanAr {
    bool valid = false;
    bool accepted = false;
    unsigned id = 0;
    uint64_t addr = 0;
    unsigned len = 0, size = 0, burst = 0, cache = 0, prot = 0;
  };

  struct ChanW {
    bool valid = false;
    bool accepted = false;
    uint32_t data[4] = {0, 0, 0, 0};
    unsigned strb = 0;
    bool last = false;
  };

  struct RdBurst {
    unsigned id;
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    uint64_t ready_at;
    uint64_t seq;
    bool fake;
    unsigned fake_resp;
  };

  struct WrBurst {
    unsigned id;
    uint64_t addr;
    unsigned beats;
    unsigned got;
    unsigned resp;
    int64_t next_byte;
    bool ended;
  };

  struct BResp {
    unsigned id;
    unsigned resp;
    uint64_t ready_at;
    bool fake;
  };

  struct RCur {
    bool valid = false;
    int queue = -1;
    unsigned id = 0;
    uint32_t data[4] = {0, 0, 0, 0};
    unsigned resp = 0;
    bool last = false;
  };

  struct BCur {
    bool valid = false;
    int queue = -1;
    unsigned id = 0;
    unsigned resp = 0;
  };

  Top* top_;
  AxiMemConfig cfg_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::vector<ErrRange> err_ranges_;
  std::vector<std::string> errors_;
  std::vector<AxiAccess> log_;

  std::array<std::deque<RdBurst>, 16> rd_q_;
  std::deque<RdBurst> rd_fake_;
  std::deque<WrBurst> aw_q_;
  std::deque<ChanW> w_early_;
  std::array<std::deque<BResp>, 16> b_q_;
  std::deque<BResp> b_fake_;
  std::array<unsigned, 16> rd_out_{};
  std::array<unsigned, 16> wr_out_{};

  RCur r_cur_;
  BCur b_cur_;
  ChanAr ar_prev_, aw_prev_;
  ChanW w_prev_;
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  bool rst_low_ = true;
  unsigned edges_high_ = 0;
  uint32_t hold_rd_ = 0, hold_wr_ = 0;
  uint64_t cycle_ = 0;
  uint64_t seq_ = 0;
  uint64_t fake_taken_ = 0;
  unsigned max_rd_seen_ = 0, max_wr_seen_ = 0;
  uint64_t reordered_ = 0, interleaved_ = 0, err_resps_ = 0;

  static uint8_t fill_byte(uint64_t a) {
    uint64_t x = a * 0x9E3779B97F4A7C15ULL;
    return uint8_t(x >> 56);
  }

  std::vector<uint8_t>& page(uint64_t a) {
    auto& p = pages_[a >> kPageBits];
    if (p.empty()) {
      p.resize(1u << kPageBits);
      uint64_t base = a & ~kPageMask;
      for (unsigned i = 0; i < p.size(); i++) p[i] = fill_byte(base + i);
    }
    return p;
  }

  uint64_t rd_le(uint64_t a, unsigned n) const {
    uint64_t v = 0;
    for (unsigned i = 0; i < n; i++) v |= uint64_t(rd8(a + i)) << (8 * i);
    return v;
  }

  void wr_le(uint64_t a, uint64_t v, unsigned n) {
    for (unsigned i = 0; i < n; i++) wr8(a + i, uint8_t(v >> (8 * i)));
  }

  static unsigned count(const std::array<unsigned, 16>& a, int id) {
    if (id >= 0) return a[id & 15];
    unsigned s = 0;
    for (unsigned v : a) s += v;
    return s;
  }

  bool chance(unsigned pct) { return pct >= 100 || unsigned(rng_() % 100) < pct; }

  unsigned between(unsigned lo, unsigned hi) { return hi <= lo ? lo : lo + unsigned(rng_() % (hi - lo + 1)); }

  void fail(const char* fmt, ...) {
    char buf[512];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    char line[600];
    snprintf(line, sizeof line, "axi cycle %llu: %s", (unsigned long long)cycle_, buf);
    if (errors_.size() < 200) errors_.push_back(line);
  }

  unsigned resp_for(uint64_t lo, uint64_t hi, bool is_write) const {
    unsigned r = RESP_OKAY;
    for (auto& e : err_ranges_) {
      if (!e.active || (is_write ? !e.wr : !e.rd)) continue;
      if (lo < e.hi && e.lo < hi) r = e.resp;
    }
    return r;
  }

  ChanAr sample_ar() const {
    ChanAr c;
    c.valid = top_->m_axi_arvalid_o;
    c.id = top_->m_axi_arid_o;
    c.addr = top_->m_axi_araddr_o;
    c.len = top_->m_axi_arlen_o;
    c.size = top_->m_axi_arsize_o;
    c.burst = top_->m_axi_arburst_o;
    c.cache = top_->m_axi_arcache_o;
    c.prot = top_->m_axi_arprot_o;
    return c;
  }

  ChanAr sample_aw() const {
    ChanAr c;
    c.valid = top_->m_axi_awvalid_o;
    c.id = top_->m_axi_awid_o;
    c.addr = top_->m_axi_awaddr_o;
    c.len = top_->m_axi_awlen_o;
    c.size = top_->m_axi_awsize_o;
    c.burst = top_->m_axi_awburst_o;
    c.cache = top_->m_axi_awcache_o;
    c.prot = top_->m_axi_awprot_o;
    return c;
  }

  ChanW sample_w() const {
    ChanW c;
    c.valid = top_->m_axi_wvalid_o;
    for (unsigned i = 0; i < 4; i++) c.data[i] = top_->m_axi_wdata_o[i];
    c.strb = top_->m_axi_wstrb_o;
    c.last = top_->m_axi_wlast_o;
    return c;
  }

  void check_stable(const char* ch, const ChanAr& p, const ChanAr& c) {
    if (!p.valid || p.accepted) return;
    if (!c.valid) {
      fail("%s valid dropped before ready", ch);
      return;
    }
    if (p.id != c.id || p.addr != c.addr || p.len != c.len || p.size != c.size || p.burst != c.burst ||
        p.cache != c.cache || p.prot != c.prot)
      fail("%s payload changed while valid and not ready (id %u addr %llx len %u -> id %u addr %llx len %u)",
           ch, p.id, (unsigned long long)p.addr, p.len, c.id, (unsigned long long)c.addr, c.len);
  }

  void check_stable_w(const ChanW& c) {
    const ChanW& p = w_prev_;
    if (!p.valid || p.accepted) return;
    if (!c.valid) {
      fail("W valid dropped before ready");
      return;
    }
    if (memcmp(p.data, c.data, sizeof p.data) != 0 || p.strb != c.strb || p.last != c.last)
      fail("W payload changed while valid and not ready");
  }

  void check_attrs(const char* ch, const ChanAr& c, uint32_t allowed_ids) {
    if (!(allowed_ids >> c.id & 1)) fail("%s id %u not in the allowed set", ch, c.id);
    if (c.size != 4) fail("%s size %u, expected 4", ch, c.size);
    if (c.burst != 1) fail("%s burst type %u, expected INCR", ch, c.burst);
    if (c.len > 15) fail("%s len %u exceeds 256 bytes", ch, c.len);
    uint64_t start = c.addr & ~uint64_t(15);
    uint64_t end = start + uint64_t(c.len + 1) * 16 - 1;
    if ((start >> 12) != (end >> 12))
      fail("%s id %u addr %llx len %u crosses a 4 KB boundary", ch, c.id, (unsigned long long)c.addr, c.len);
    if (cfg_.check_alignment) {
      if (c.addr & 15) fail("%s id %u addr %llx not aligned to 16 bytes", ch, c.id, (unsigned long long)c.addr);
      if ((start >> 8) != (end >> 8))
        fail("%s id %u addr %llx len %u crosses a 256-byte boundary", ch, c.id, (unsigned long long)c.addr, c.len);
    }
    if (cfg_.check_attrs) {
      if (c.cache != 3) fail("%s cache %u, expected 3", ch, c.cache);
      if (c.prot != 0) fail("%s prot %u, expected 0", ch, c.prot);
    }
  }

  void accept_ar(const ChanAr& c) {
    check_attrs("AR", c, cfg_.rd_ids);
    RdBurst b{};
    b.id = c.id;
    b.addr = c.addr;
    b.beats = c.len + 1;
    b.sent = 0;
    b.ready_at = cycle_ + between(cfg_.rd_lat_min, cfg_.rd_lat_max);
    b.seq = seq_++;
    b.fake = false;
    rd_q_[c.id].push_back(b);
    rd_out_[c.id]++;
    unsigned total = rd_outstanding();
    if (total > max_rd_seen_) max_rd_seen_ = total;
    if (total > cfg_.rd_max_outstanding)
      fail("%u read bursts outstanding, limit %u", total, cfg_.rd_max_outstanding);
    AxiAccess a{false, c.id, c.addr, c.len + 1, cycle_};
    log_.push_back(a);
    if (on_access) on_access(a);
  }

  void accept_aw(const ChanAr& c) {
    check_attrs("AW", c, cfg_.wr_ids);
    WrBurst b{};
    b.id = c.id;
    b.addr = c.addr;
    b.beats = c.len + 1;
    b.got = 0;
    b.resp = RESP_OKAY;
    b.next_byte = -1;
    b.ended = false;
    aw_q_.push_back(b);
    wr_out_[c.id]++;
    unsigned total = wr_outstanding();
    if (total > max_wr_seen_) max_wr_seen_ = total;
    if (total > cfg_.wr_max_outstanding)
      fail("%u write bursts outstanding, limit %u", total, cfg_.wr_max_outstanding);
    AxiAccess a{true, c.id, c.addr, c.len + 1, cycle_};
    log_.push_back(a);
    if (on_access) on_access(a);
  }

  void accept_w(const ChanW& w) {
    w_early_.push_back(w);
    if (w_early_.size() > 4096) {
      fail("W beats far ahead of their write address");
      w_early_.pop_front();
    }
  }

  void match_writes() {
    while (!aw_q_.empty() && !w_early_.empty()) {
      WrBurst& b = aw_q_.front();
      ChanW w = w_early_.front();
      w_early_.pop_front();
      write_beat(b, w);
      if (b.got == b.beats) {
        unsigned lat = between(cfg_.wr_lat_min, cfg_.wr_lat_max);
        b_q_[b.id].push_back({b.id, b.resp, cycle_ + lat, false});
        aw_q_.pop_front();
      }
    }
  }

  void write_beat(WrBurst& b, const ChanW& w) {
    unsigned beat = b.got++;
    bool want_last = b.got == b.beats;
    if (w.last != want_last)
      fail("WLAST %u on beat %u of %u (id %u addr %llx)", unsigned(w.last), beat, b.beats, b.id,
           (unsigned long long)b.addr);

    uint64_t beat_addr = (b.addr & ~uint64_t(15)) + uint64_t(beat) * 16;
    unsigned strb = w.strb & 0xFFFF;
    if (strb == 0) {
      fail("WSTRB zero on beat %u (id %u addr %llx)", beat, b.id, (unsigned long long)b.addr);
    } else {
      unsigned lo = unsigned(__builtin_ctz(strb));
      unsigned run = strb >> lo;
      bool contiguous = (run & (run + 1)) == 0;
      if (!contiguous)
        fail("WSTRB %04x not contiguous (id %u beat %u addr %llx)", strb, b.id, beat,
             (unsigned long long)beat_addr);
      if (beat == 0 && lo < (b.addr & 15))
        fail("WSTRB %04x below the unaligned start address %llx", strb, (unsigned long long)b.addr);
      if (cfg_.strict_wstrb && contiguous) {
        unsigned hi = lo + unsigned(__builtin_popcount(strb));
        if (b.ended || (b.next_byte >= 0 && uint64_t(b.next_byte) != beat_addr + lo))
          fail("WSTRB %04x leaves a hole in the burst (id %u addr %llx beat %u)", strb, b.id,
               (unsigned long long)b.addr, beat);
        b.next_byte = int64_t(beat_addr + hi);
        if (hi < 16) b.ended = true;
      }
    }

    unsigned resp = resp_for(beat_addr, beat_addr + 16, true);
    if (resp != RESP_OKAY) {
      b.resp = resp;
      return;
    }
    for (unsigned i = 0; i < 16; i++)
      if (strb >> i & 1) wr8(beat_addr + i, uint8_t(w.data[i / 4] >> (8 * (i % 4))));
  }

  void retire_r() {
    RCur& c = r_cur_;
    std::deque<RdBurst>& q = c.queue < 0 ? rd_fake_ : rd_q_[c.queue];
    RdBurst& b = q.front();
    b.sent++;
    if (b.fake) fake_taken_++;
    if (b.sent == b.beats) {
      if (!b.fake) rd_out_[b.id]--;
      q.pop_front();
    }
    c = RCur();
  }

  void retire_b() {
    BCur& c = b_cur_;
    std::deque<BResp>& q = c.queue < 0 ? b_fake_ : b_q_[c.queue];
    if (q.front().fake)
      fake_taken_++;
    else
      wr_out_[c.id]--;
    q.pop_front();
    c = BCur();
  }

  void choose_r() {
    if (r_cur_.valid) return;

    // a burst already started and not interleaving must finish first
    int pick = -2;
    if (!cfg_.interleave) {
      for (unsigned id = 0; id < 16; id++)
        if (!rd_q_[id].empty() && rd_q_[id].front().sent > 0) pick = int(id);
      if (!rd_fake_.empty() && rd_fake_.front().sent > 0) pick = -1;
    }

    if (pick == -2) {
      std::vector<int> cand;
      uint64_t oldest = UINT64_MAX;
      int oldest_id = -2;
      for (unsigned id = 0; id < 16; id++) {
        if (rd_q_[id].empty()) continue;
        const RdBurst& b = rd_q_[id].front();
        if (b.seq < oldest) {
          oldest = b.seq;
          oldest_id = int(id);
        }
        if (b.ready_at <= cycle_ && !(hold_rd_ >> id & 1)) cand.push_back(int(id));
      }
      if (!cfg_.reorder) {
        cand.clear();
        if (oldest_id >= 0) {
          const RdBurst& b = rd_q_[oldest_id].front();
          if (b.ready_at <= cycle_ && !(hold_rd_ >> oldest_id & 1)) cand.push_back(oldest_id);
        }
      }
      if (!rd_fake_.empty()) cand.push_back(-1);
      if (cand.empty()) return;
      if (!chance(cfg_.r_valid_pct)) return;
      pick = cand[rng_() % cand.size()];
      if (pick >= 0 && pick != oldest_id && rd_q_[pick].front().sent == 0) reordered_++;
      if (pick >= 0 && last_r_id_ >= 0 && pick != last_r_id_ && last_r_open_) interleaved_++;
    } else if (pick >= 0 && (hold_rd_ >> pick & 1)) {
      return;
    } else if (!chance(cfg_.r_valid_pct)) {
      return;
    }

    RdBurst& b = pick < 0 ? rd_fake_.front() : rd_q_[pick].front();
    r_cur_.valid = true;
    r_cur_.queue = pick;
    r_cur_.id = b.id;
    r_cur_.last = b.sent + 1 == b.beats;
    if (b.fake) {
      for (unsigned i = 0; i < 4; i++) r_cur_.data[i] = uint32_t(rng_());
      r_cur_.resp = b.fake_resp;
    } else {
      uint64_t beat_addr = (b.addr & ~uint64_t(15)) + uint64_t(b.sent) * 16;
      for (unsigned i = 0; i < 4; i++) r_cur_.data[i] = uint32_t(rd_le(beat_addr + 4 * i, 4));
      uint64_t lo = b.sent == 0 ? b.addr : beat_addr;
      r_cur_.resp = resp_for(lo, beat_addr + 16, false);
      if (r_cur_.resp != RESP_OKAY) err_resps_++;
      last_r_id_ = pick;
      last_r_open_ = !r_cur_.last;
    }
  }

  void choose_b() {
    if (b_cur_.valid) return;
    std::vector<int> cand;
    for (unsigned id = 0; id < 16; id++)
      if (!b_q_[id].empty() && b_q_[id].front().ready_at <= cycle_ && !(hold_wr_ >> id & 1)) cand.push_back(int(id));
    if (!b_fake_.empty()) cand.push_back(-1);
    if (cand.empty() || !chance(cfg_.b_valid_pct)) return;
    int pick = cand[rng_() % cand.size()];
    BResp& r = pick < 0 ? b_fake_.front() : b_q_[pick].front();
    b_cur_.valid = true;
    b_cur_.queue = pick;
    b_cur_.id = r.id;
    b_cur_.resp = r.resp;
    if (r.resp != RESP_OKAY && !r.fake) err_resps_++;
  }

  void drive_idle() {
    top_->m_axi_arready_i = 0;
    top_->m_axi_awready_i = 0;
    top_->m_axi_wready_i = 0;
    top_->m_axi_rvalid_i = 0;
    top_->m_axi_rlast_i = 0;
    top_->m_axi_rid_i = 0;
    top_->m_axi_rresp_i = 0;
    for (unsigned i = 0; i < 4; i++) top_->m_axi_rdata_i[i] = 0;
    top_->m_axi_bvalid_i = 0;
    top_->m_axi_bid_i = 0;
    top_->m_axi_bresp_i = 0;
  }

  void drive_outputs() {
    top_->m_axi_arready_i = chance(cfg_.ar_ready_pct);
    top_->m_axi_awready_i = chance(cfg_.aw_ready_pct);
    top_->m_axi_wready_i = w_early_.size() < cfg_.w_early_max && chance(cfg_.w_ready_pct);

    top_->m_axi_rvalid_i = r_cur_.valid;
    top_->m_axi_rid_i = r_cur_.id;
    top_->m_axi_rresp_i = r_cur_.resp;
    top_->m_axi_rlast_i = r_cur_.last;
    for (unsigned i = 0; i < 4; i++) top_->m_axi_rdata_i[i] = r_cur_.data[i];

    top_->m_axi_bvalid_i = b_cur_.valid;
    top_->m_axi_bid_i = b_cur_.id;
    top_->m_axi_bresp_i = b_cur_.resp;
  }

  int last_r_id_ = -1;
  bool last_r_open_ = false;
};

}  // namespace pcp

#endif
