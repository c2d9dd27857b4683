#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vpcp_enc.h"
#include "pcp_model.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef PCP_LANES
#define PCP_LANES 64
#endif
#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace {

using pcp::get_bits;
using pcp::put_bits;

constexpr int kLanes = PCP_LANES;
constexpr int kNMaxLog2 = PCP_N_MAX_LOG2;
constexpr int kSlots = 8;

// packed struct layouts, lsb first
constexpr unsigned kJobBits = 432;
constexpr unsigned kTokenBits = kJobBits + 8;
constexpr unsigned kDoneCyclesLsb = 0;
constexpr unsigned kDoneStatusLsb = 32;
constexpr unsigned kDoneJobLsb = 40;

// job_t fields from the lsb up, with their widths
struct JobFields {
  uint64_t id, ring_index, tag, n_log2, k, e, crc_len, crc_poly, crc_init, flags, list_size, profile_id, mask_addr,
      in_addr, out_addr, comb_addr;
};

template <class W>
void put_job(W& w, unsigned lsb, const JobFields& j) {
  const std::pair<unsigned, uint64_t> fields[] = {
      {64, j.comb_addr}, {64, j.out_addr}, {64, j.in_addr}, {64, j.mask_addr}, {16, j.profile_id},
      {6, j.list_size},  {16, j.flags},    {24, j.crc_init}, {24, j.crc_poly}, {5, j.crc_len},
      {16, j.e},         {16, j.k},        {4, j.n_log2},    {32, j.tag},      {16, j.ring_index},
      {3, j.id}};
  unsigned pos = lsb;
  for (auto& f : fields) {
    put_bits(w, pos, f.first, f.second);
    pos += f.first;
  }
}

template <class W>
JobFields get_job(const W& w, unsigned lsb) {
  JobFields j{};
  uint64_t* dst[] = {&j.comb_addr, &j.out_addr, &j.in_addr, &j.mask_addr, &j.profile_id, &j.list_size,
                     &j.flags,     &j.crc_init, &j.crc_poly, &j.crc_len,  &j.e,          &j.k,
                     &j.n_log2,    &j.tag,      &j.ring_index, &j.id};
  const unsigned widths[] = {64, 64, 64, 64, 16, 6, 16, 24, 24, 5, 16, 16, 4, 32, 16, 3};
  unsigned pos = lsb;
  for (int i = 0; i < 16; i++) {
    *dst[i] = get_bits(w, pos, widths[i]);
    pos += widths[i];
  }
  return j;
}

// byte memory; unwritten bytes read as a hash of their address
struct Memory {
  std::map<uint64_t, uint8_t> bytes;
  static uint8_t background(uint64_t a) { return uint8_t((a * 0x9E3779B97F4A7C15ull) >> 56); }
  uint8_t read(uint64_t a) const {
    auto it = bytes.find(a);
    return it == bytes.end() ? background(a) : it->second;
  }
  void write(uint64_t a, uint8_t v) { bytes[a] = v; }
};

struct Piece {
  uint64_t addr;
  uint32_t len;
};

enum Fault { FAULT_NONE, FAULT_DMA, FAULT_SG };

// a buffer as the dma sees it: plain or through a scatter list
struct Buffer {
  uint64_t addr = 0;  // buffer or list address
  bool sg = false;
  std::vector<Piece> pieces;  // where the bytes really are
  Fault fault = FAULT_NONE;
  int fault_beat = 0;  // first beat that fails
  // as the dma does once nothing of the transfer is left in flight: the final beat goes out this
  // many cycles after the request, in place of the beats not yet taken; -1 to wait for the beats
  // ahead of it
  int fault_delay = -1;
};

struct Job {
  int index = 0;
  pcp::Descriptor desc;
  std::vector<uint8_t> mask;
  std::vector<uint8_t> payload;
  pcp::EncodeJob expect;
  Buffer mask_buf, pay_buf, out_buf;
  int token_status = 0;        // status handed in with the token
  int abort_after = -1;        // cycles after accept to raise the abort, -1 for none
  bool abort_before = false;   // abort raised before the token is taken
  bool abort_at_wr_req = false; // abort raised while the write request waits for ready
  int abort_after_wb = -1;      // cycles after write-back starts to raise the abort
  int abort_after_fault = -1;   // cycles after the failed read's final beat is first valid
  uint64_t fault_cycle = 0;     // that first cycle, 0 before it
  uint64_t wb_cycle = 0;
  Fault wr_fault = FAULT_NONE;
  int id = -1;
  uint64_t accept_cycle = 0;
  uint64_t abort_cycle = 0;
  bool aborted = false;
  bool wb_started = false;
  bool wrote = false;
  uint64_t wr_done_cycle = 0;
  uint64_t cancel_cycle = 0;    // first cancel of one of the job's reads, 0 for none
  uint64_t done_cycle = 0;
  bool done = false;
};

struct Knobs {
  int rd_gap = 2;       // one in rd_gap cycles has no read beat, 0 for none
  int wr_stall = 3;     // one in wr_stall cycles stalls the write beats, 0 for none
  int req_stall = 2;    // request ready withheld one in req_stall cycles
  int resp_lat_min = 4;
  int resp_lat_max = 40;
  int token_gap = 3;    // one in token_gap cycles has no token
  int done_stall = 3;
  int wr_open = 4;      // write transfers the dma holds open at once
  int cancel_hold = -1; // cycles without a beat from a cancel to the transfer's final beat, -1 for 0 to 5
                        // cycles of beats going on
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), dut_(new Vpcp_enc) {}

  std::mt19937_64 rng_;
  std::unique_ptr<Vpcp_enc> dut_;
  Memory mem_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  uint64_t next_addr_ = 0x10000;
  int failures_ = 0;
  std::vector<std::unique_ptr<Job>> jobs_;
  std::deque<Job*> pending_;     // tokens not yet taken
  std::deque<Job*> inflight_;    // taken, in completion order
  int last_writer_ = -1;
  bool wr_req_waiting_ = false;
  struct Stats {
    int cancels = 0;
    int window_aborts = 0;
    int aborted = 0;
    int completed_after_abort = 0;
    int status[6] = {};
  } stats_;
  bool verbose_ = getenv("ENC_VERBOSE") != nullptr;
  Job* by_id_[kSlots] = {};
  uint32_t abort_level_ = 0;
  uint16_t ring_index_ = 0;
  std::set<uint64_t> forbidden_;  // buffer addresses that must not be read or written

  unsigned rnd(unsigned n) { return n ? unsigned(rng_() % n) : 0; }
  bool chance(int one_in) { return one_in > 0 && rnd(one_in) == 0; }

  void fail(const std::string& what) {
    failures_++;
    if (failures_ <= 20) printf("  cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  uint64_t alloc(size_t bytes, unsigned align) {
    uint64_t a = (next_addr_ + align - 1) / align * align;
    next_addr_ = a + bytes + 64 + rnd(64);
    return a;
  }

  // place a buffer, optionally behind a scatter list of random pieces
  Buffer place(const std::vector<uint8_t>& data, size_t len, bool sg, bool fill) {
    Buffer b;
    b.sg = sg;
    if (!sg) {
      b.addr = alloc(len, 1) + rnd(16);
      next_addr_ = b.addr + len + 64;
      b.pieces.push_back({b.addr, uint32_t(len)});
    } else {
      size_t left = len;
      while (left) {
        size_t n = std::min(left, size_t(1 + rnd(left < 40 ? left : 200)));
        uint64_t a = alloc(n, 1) + rnd(16);
        next_addr_ = a + n + 64;
        b.pieces.push_back({a, uint32_t(n)});
        left -= n;
      }
      b.addr = alloc(16 * b.pieces.size(), 16);
      for (size_t i = 0; i < b.pieces.size(); i++) {
        uint64_t e = b.addr + 16 * i;
        for (int k = 0; k < 8; k++) mem_.write(e + k, uint8_t(b.pieces[i].addr >> (8 * k)));
        for (int k = 0; k < 4; k++) mem_.write(e + 8 + k, uint8_t(b.pieces[i].len >> (8 * k)));
        for (int k = 0; k < 4; k++) mem_.write(e + 12 + k, i + 1 == b.pieces.size() ? (k == 0) : 0);
      }
    }
    if (fill) {
      size_t pos = 0;
      for (auto& p : b.pieces)
        for (uint32_t i = 0; i < p.len; i++, pos++) mem_.write(p.addr + i, data[pos]);
    }
    return b;
  }

  // read clients
  struct ReadClient {
    bool busy = false;
    std::vector<uint8_t> data;
    size_t beats = 0;        // data beats to send
    size_t sent = 0;
    int final_status = 0;    // status of the final beat
    bool final_separate = false;
    bool ended = false;
    int cancel_wait = -1;
    bool hold = false;       // no beat until the cancel wait ends
    Job* job = nullptr;
    int presented = 0;       // 0 none, 1 data beat, 2 final beat
    uint64_t fail_at = 0;    // cycle from which the final beat replaces the others, 0 for none
  };
  ReadClient mask_rd_, pay_rd_;
  int rd_turn_ = 0;

  Job* find_by_addr(uint64_t addr, bool mask) {
    for (auto& j : jobs_) {
      const Buffer& b = mask ? j->mask_buf : j->pay_buf;
      if (b.addr == addr && !j->done && j->id >= 0) return j.get();
    }
    return nullptr;
  }

  void start_read(ReadClient& c, uint64_t addr, uint32_t len, bool sg, bool mask) {
    Job* j = find_by_addr(addr, mask);
    if (!j) {
      fail("read request for an unknown buffer");
      return;
    }
    if (forbidden_.count(addr)) fail("read of a buffer whose job must not access memory");
    const Buffer& b = mask ? j->mask_buf : j->pay_buf;
    size_t want = mask ? pcp::mask_bytes(j->desc) : pcp::encode_in_bytes(j->desc);
    if (len != want) fail("read length " + std::to_string(len) + " expected " + std::to_string(want));
    if (sg != b.sg) fail("read scatter flag differs");
    c = ReadClient();
    c.busy = true;
    c.job = j;
    c.data.resize(len);
    size_t pos = 0;
    for (auto& p : b.pieces)
      for (uint32_t i = 0; i < p.len && pos < len; i++, pos++) c.data[pos] = mem_.read(p.addr + i);
    c.beats = (len + 15) / 16;
    c.final_status = 0;
    if (b.fault != FAULT_NONE) {
      c.beats = std::min<size_t>(b.fault_beat, c.beats);
      c.final_status = b.fault == FAULT_DMA ? pcp::ST_DMA_ERROR : pcp::ST_SG_ERROR;
      c.final_separate = true;
      if (b.fault_delay >= 0) c.fail_at = cycle_ + 1 + uint64_t(b.fault_delay);
    }
  }

  template <class W>
  void present(ReadClient& c, W& beat, bool allow, bool& valid) {
    valid = false;
    c.presented = 0;
    // a failure with nothing left in flight is held at the port until it is taken, whatever the
    // shared data path does
    if (c.busy && c.fail_at) {
      if (cycle_ < c.fail_at && c.sent >= c.beats) return;
      if (cycle_ >= c.fail_at) {
        c.ended = true;
        c.beats = c.sent;
        allow = true;
        if (!c.job->fault_cycle) c.job->fault_cycle = cycle_;
      }
    }
    if (!c.busy || !allow) return;
    if (c.hold && c.cancel_wait > 0) return;
    if (c.cancel_wait == 0 && !c.ended) {
      c.final_status = pcp::ST_ABORTED;
      c.final_separate = true;
      c.beats = c.sent;
    }
    size_t len = c.data.size();
    for (int w = 0; w < 5; w++) beat[w] = 0;
    if (c.sent < c.beats) {
      for (int i = 0; i < 16; i++) {
        size_t pos = c.sent * 16 + i;
        put_bits(beat, 14 + 8 * i, 8, pos < len ? c.data[pos] : rnd(256));
      }
      bool last = !c.final_separate && c.sent + 1 == c.beats;
      size_t bytes = last ? len - c.sent * 16 : 16;
      put_bits(beat, 9, 5, bytes == 16 && last ? 16 : bytes);
      put_bits(beat, 8, 1, last);
      put_bits(beat, 0, 8, 0);
      c.presented = 1;
    } else {
      put_bits(beat, 9, 5, 0);
      put_bits(beat, 8, 1, 1);
      put_bits(beat, 0, 8, c.final_status);
      c.presented = 2;
    }
    valid = true;
  }

  void taken(ReadClient& c) {
    if (c.presented == 1) {
      c.sent++;
      if (!c.final_separate && c.sent == c.beats) c.busy = false;
    } else if (c.presented == 2) {
      c.busy = false;
    }
  }

  // write client: the next request is taken once the previous transfer's last beat is in, with
  // up to wr_open transfers open and their done reports in request order
  struct WriteXfer {
    Job* job = nullptr;
    uint32_t len = 0;
    size_t beats = 0;
    size_t got = 0;
    int resp_wait = -1;
    int status = 0;
    std::vector<uint8_t> data;
  };
  std::deque<WriteXfer> wr_;
  size_t wr_open_seen_ = 0;

  bool wr_receiving() const { return !wr_.empty() && wr_.back().got < wr_.back().beats; }
  bool wr_takes_request() const { return !wr_receiving() && int(wr_.size()) < knobs_.wr_open; }

  void start_write(uint64_t addr, uint32_t len, bool sg) {
    Job* j = nullptr;
    for (auto& p : jobs_)
      if (p->out_buf.addr == addr && !p->done && p->id >= 0) j = p.get();
    if (!j) {
      fail("write request for an unknown buffer");
      return;
    }
    if (forbidden_.count(addr)) fail("write of a buffer whose job must not access memory");
    if (j->index <= last_writer_) fail("write requests out of job order");
    last_writer_ = j->index;
    if (len != pcp::encode_out_bytes(j->desc)) fail("write length differs");
    if (sg != j->out_buf.sg) fail("write scatter flag differs");
    WriteXfer x;
    x.job = j;
    x.len = len;
    x.beats = (len + 15) / 16;
    wr_.push_back(std::move(x));
    wr_open_seen_ = std::max(wr_open_seen_, wr_.size());
    j->wrote = true;
  }

  void write_beat(const uint32_t* beat) {
    WriteXfer& x = wr_.back();
    for (int i = 0; i < 16; i++) x.data.push_back(uint8_t(get_bits(beat, 1 + 8 * i, 8)));
    bool last = get_bits(beat, 0, 1);
    x.got++;
    if (last != (x.got == x.beats)) fail("write beat last flag misplaced");
    if (x.got == x.beats) {
      Job* j = x.job;
      x.status = j->wr_fault == FAULT_NONE ? 0 : (j->wr_fault == FAULT_DMA ? pcp::ST_DMA_ERROR : pcp::ST_SG_ERROR);
      size_t pos = 0;
      for (auto& p : j->out_buf.pieces)
        for (uint32_t i = 0; i < p.len && pos < x.len; i++, pos++)
          if (x.status == 0) mem_.write(p.addr + i, x.data[pos]);
      x.resp_wait = knobs_.resp_lat_min + rnd(knobs_.resp_lat_max - knobs_.resp_lat_min + 1);
    }
  }

  // jobs
  Job* add_job(const pcp::Descriptor& d, const std::vector<uint8_t>& mask, const std::vector<uint8_t>& payload) {
    auto j = std::make_unique<Job>();
    j->index = int(jobs_.size());
    j->desc = d;
    j->desc.tag = 0x1000 + j->index;
    j->mask = mask;
    j->payload = payload;
    pcp::Build build;
    build.lanes = kLanes;
    build.n_max_log2 = kNMaxLog2;
    j->expect = pcp::encode_job(j->desc, 0, mask, payload, build);
    j->mask_buf = place(mask, mask.size(), false, true);
    j->pay_buf = place(payload, payload.size(), d.flags & pcp::FLAG_IN_SG, true);
    size_t out_len = pcp::encode_out_bytes(d);
    j->out_buf = place(std::vector<uint8_t>(), out_len, d.flags & pcp::FLAG_OUT_SG, false);
    j->desc.mask_addr = j->mask_buf.addr;
    j->desc.in_addr = j->pay_buf.addr;
    j->desc.out_addr = j->out_buf.addr;
    Job* raw = j.get();
    jobs_.push_back(std::move(j));
    pending_.push_back(raw);
    return raw;
  }

  int expected_status(const Job* j) const {
    if (j->token_status) return j->token_status;
    if (j->abort_before) return pcp::ST_ABORTED;
    if (j->mask_buf.fault != FAULT_NONE) return j->mask_buf.fault == FAULT_DMA ? pcp::ST_DMA_ERROR : pcp::ST_SG_ERROR;
    if (j->pay_buf.fault != FAULT_NONE) return j->pay_buf.fault == FAULT_DMA ? pcp::ST_DMA_ERROR : pcp::ST_SG_ERROR;
    // an abort in the cycle write-back starts, or later, has no effect
    if (j->aborted && !(j->wb_started && j->abort_cycle >= j->wb_cycle)) return pcp::ST_ABORTED;
    if (j->expect.record.status != pcp::ST_OK) return j->expect.record.status;
    if (j->wr_fault != FAULT_NONE) return j->wr_fault == FAULT_DMA ? pcp::ST_DMA_ERROR : pcp::ST_SG_ERROR;
    return pcp::ST_OK;
  }

  void check_done(Job* j, const Vpcp_enc& d) {
    uint32_t status = uint32_t(get_bits(d.done_o, kDoneStatusLsb, 8));
    uint32_t cycles = uint32_t(get_bits(d.done_o, kDoneCyclesLsb, 32));
    JobFields f = get_job(d.done_o, kDoneJobLsb);
    std::string name = "job " + std::to_string(j->index) + " (N=" + std::to_string(1 << j->desc.n_log2) +
                       " K=" + std::to_string(j->desc.k) + " E=" + std::to_string(j->desc.e) + ")";
    if (f.tag != j->desc.tag || f.id != uint64_t(j->id)) fail(name + ": record is not the job's");
    int want = expected_status(j);
    if (status < 6) stats_.status[status]++;
    if (j->aborted && status == pcp::ST_ABORTED) stats_.aborted++;
    if (j->aborted && status == pcp::ST_OK) stats_.completed_after_abort++;
    if (int(status) != want) {
      fail(name + ": status " + pcp::status_name(status) + " expected " + pcp::status_name(want));
      return;
    }
    if (j->token_status || j->abort_before) {
      if (cycles != 0) fail(name + ": a job that did no work counted cycles");
    }
    if (status == pcp::ST_OK) {
      if (!j->wrote) fail(name + ": no output written");
      if (cycles != j->wr_done_cycle - j->accept_cycle) {
        fail(name + ": cycles " + std::to_string(cycles) + " expected " +
             std::to_string(j->wr_done_cycle - j->accept_cycle));
      }
      size_t pos = 0;
      int bad = 0;
      for (auto& p : j->out_buf.pieces) {
        for (uint32_t i = 0; i < p.len; i++, pos++) {
          if (mem_.read(p.addr + i) != j->expect.output[pos]) bad++;
        }
        // bytes either side of every piece stay untouched
        if (mem_.read(p.addr - 1) != Memory::background(p.addr - 1) ||
            mem_.read(p.addr + p.len) != Memory::background(p.addr + p.len))
          bad++;
      }
      if (bad) fail(name + ": " + std::to_string(bad) + " output bytes differ from the model");
    } else if (status == pcp::ST_ABORTED) {
      if (j->wrote) fail(name + ": an aborted job issued its output write");
    } else if (status != pcp::ST_DMA_ERROR && status != pcp::ST_SG_ERROR) {
      if (j->wrote) fail(name + ": a failed job wrote output");
    } else if (j->mask_buf.fault != FAULT_NONE || j->pay_buf.fault != FAULT_NONE) {
      if (j->wrote) fail(name + ": a job whose read failed wrote output");
    }
  }

  // one clock
  void step() {
    Vpcp_enc& d = *dut_;
    // queue side
    bool token_valid = false;
    Job* token = nullptr;
    if (!pending_.empty() && !chance(knobs_.token_gap)) {
      token = pending_.front();
      if (token->id < 0) {
        std::vector<int> free_ids;
        for (int i = 0; i < kSlots; i++)
          if (!by_id_[i]) free_ids.push_back(i);
        if (!free_ids.empty()) {
          token->id = free_ids[rnd(free_ids.size())];
          by_id_[token->id] = token;
          if (token->abort_before) abort_level_ |= 1u << token->id;
        }
      }
      token_valid = token->id >= 0;
    }
    if (token_valid) {
      JobFields f{};
      const pcp::Descriptor& x = token->desc;
      f.id = token->id;
      f.ring_index = ring_index_;
      f.tag = x.tag;
      f.n_log2 = x.n_log2;
      f.k = x.k;
      f.e = x.e;
      f.crc_len = x.crc_len;
      f.crc_poly = x.crc_poly & 0xffffff;
      f.crc_init = x.crc_init & 0xffffff;
      f.flags = x.flags;
      f.list_size = 1;
      f.profile_id = 0;
      f.mask_addr = x.mask_addr;
      f.in_addr = x.in_addr;
      f.out_addr = x.out_addr;
      f.comb_addr = 0xdead0000;
      put_job(d.job_i, 8, f);
      put_bits(d.job_i, 0, 8, token->token_status);
    }
    d.job_valid_i = token_valid;
    d.done_ready_i = !chance(knobs_.done_stall);

    // aborts after a delay
    for (Job* j : inflight_) {
      bool late = !j->aborted && j->abort_after_wb >= 0 && j->wb_started && cycle_ >= j->wb_cycle + uint64_t(j->abort_after_wb);
      late = late || (!j->aborted && j->abort_after_fault >= 0 && j->fault_cycle &&
                      cycle_ >= j->fault_cycle + uint64_t(j->abort_after_fault));
      if (late || (j->abort_after >= 0 && !j->aborted && cycle_ >= j->accept_cycle + uint64_t(j->abort_after))) {
        j->aborted = true;
        j->abort_cycle = cycle_;
        abort_level_ |= 1u << j->id;
      }
    }
    d.abort_i = abort_level_;

    // read clients share one data path, a beat a cycle
    bool rd_allow = !chance(knobs_.rd_gap);
    bool mask_first = (rd_turn_ ^= 1);
    bool mv = false, pv = false;
    present(mask_rd_, d.mask_beat_i, rd_allow && (mask_first || !pay_rd_.busy), mv);
    present(pay_rd_, d.pay_beat_i, rd_allow && (!mv || (mask_rd_.presented == 2 && mask_rd_.fail_at)), pv);
    d.mask_beat_valid_i = mv;
    d.pay_beat_valid_i = pv;
    d.mask_req_ready_i = !mask_rd_.busy && !chance(knobs_.req_stall);
    d.pay_req_ready_i = !pay_rd_.busy && !chance(knobs_.req_stall);

    d.wr_req_ready_i = wr_takes_request() && !chance(knobs_.req_stall);
    if (d.wr_req_valid_o && wr_takes_request()) {
      uint64_t addr = get_bits(d.wr_req_o, 33, 64);
      for (Job* j : inflight_) {
        if (j->out_buf.addr != addr || !j->abort_at_wr_req) continue;
        if (!j->aborted) {
          j->aborted = true;
          j->abort_cycle = cycle_;
          abort_level_ |= 1u << j->id;
          d.abort_i = abort_level_;
          stats_.window_aborts++;
        }
        if (cycle_ < j->abort_cycle + 3) d.wr_req_ready_i = 0;
      }
    }
    d.wr_beat_ready_i = wr_receiving() && !chance(knobs_.wr_stall);
    d.wr_done_valid_i = !wr_.empty() && wr_.front().got == wr_.front().beats && wr_.front().resp_wait == 0;
    d.wr_done_status_i = wr_.empty() ? 0 : wr_.front().status;

    d.clk_i = 0;
    d.eval();

    // handshakes of this edge
    bool job_fire = d.job_valid_i && d.job_ready_o;
    bool done_fire = d.done_valid_o && d.done_ready_i;
    bool mreq = d.mask_req_valid_o && d.mask_req_ready_i;
    bool preq = d.pay_req_valid_o && d.pay_req_ready_i;
    bool mbeat = d.mask_beat_valid_i && d.mask_beat_ready_o;
    bool pbeat = d.pay_beat_valid_i && d.pay_beat_ready_o;
    bool wreq = d.wr_req_valid_o && d.wr_req_ready_i;
    bool wbeat = d.wr_beat_valid_o && d.wr_beat_ready_i;
    bool wdone = d.wr_done_valid_i && d.wr_done_ready_o;
    if (verbose_ && (job_fire || done_fire || mreq || preq || mbeat || pbeat || wreq || wbeat || wdone))
      printf("%6llu job%d done%d mreq%d preq%d mbeat%d pbeat%d wreq%d wbeat%d wdone%d\n",
             (unsigned long long)cycle_, job_fire, done_fire, mreq, preq, mbeat, pbeat, wreq, wbeat, wdone);

    // write-back starts in the first cycle of each write request, and only then
    bool wreq_first = d.wr_req_valid_o && !wr_req_waiting_;
    if (d.wb_start_valid_o) {
      Job* j = by_id_[d.wb_start_id_o & 7];
      if (!j || !wreq_first || j->out_buf.addr != get_bits(d.wr_req_o, 33, 64))
        fail("write-back start not in the first cycle of the job's write request");
      if (j) {
        if (j->wb_started) fail("second write-back start");
        if (j->aborted && j->abort_cycle < cycle_) fail("write-back started after the job's abort");
        j->wb_started = true;
        j->wb_cycle = cycle_;
      }
    } else if (wreq_first) {
      fail("write request without a write-back start");
    }
    wr_req_waiting_ = d.wr_req_valid_o && !d.wr_req_ready_i;
    if (mreq) start_read(mask_rd_, get_bits(d.mask_req_o, 33, 64), uint32_t(get_bits(d.mask_req_o, 1, 32)),
                         get_bits(d.mask_req_o, 0, 1), true);
    if (preq) start_read(pay_rd_, get_bits(d.pay_req_o, 33, 64), uint32_t(get_bits(d.pay_req_o, 1, 32)),
                         get_bits(d.pay_req_o, 0, 1), false);
    for (ReadClient* c : {&mask_rd_, &pay_rd_}) {
      bool cancel = c == &mask_rd_ ? d.mask_cancel_o : d.pay_cancel_o;
      if (c->busy && cancel && c->cancel_wait < 0) {
        c->hold = knobs_.cancel_hold >= 0;
        c->cancel_wait = c->hold ? knobs_.cancel_hold : int(rnd(6));
        if (c->job && !c->job->cancel_cycle) c->job->cancel_cycle = cycle_;
        stats_.cancels++;
      }
    }
    uint32_t wbeat_copy[5];
    for (int w = 0; w < 5; w++) wbeat_copy[w] = d.wr_beat_o[w];
    uint64_t wreq_addr = get_bits(d.wr_req_o, 33, 64);
    uint32_t wreq_len = uint32_t(get_bits(d.wr_req_o, 1, 32));
    bool wreq_sg = get_bits(d.wr_req_o, 0, 1);

    JobFields done_job{};
    if (done_fire) done_job = get_job(d.done_o, kDoneJobLsb);
    if (done_fire) {
      if (inflight_.empty()) {
        fail("completion with no job in flight");
      } else {
        Job* j = inflight_.front();
        inflight_.pop_front();
        check_done(j, d);
        j->done = true;
        j->done_cycle = cycle_;
        by_id_[j->id] = nullptr;
        abort_level_ &= ~(1u << j->id);
      }
    }

    d.clk_i = 1;
    d.eval();
    cycle_++;

    if (job_fire) {
      pending_.pop_front();
      token->accept_cycle = cycle_ - 1;
      inflight_.push_back(token);
      ring_index_++;
      bool works = !token->token_status && !token->abort_before;
      if (!works) {
        forbidden_.insert(token->mask_buf.addr);
        forbidden_.insert(token->pay_buf.addr);
        forbidden_.insert(token->out_buf.addr);
      }
    }
    if (mbeat) taken(mask_rd_);
    if (pbeat) taken(pay_rd_);
    if (mask_rd_.cancel_wait > 0) mask_rd_.cancel_wait--;
    if (pay_rd_.cancel_wait > 0) pay_rd_.cancel_wait--;
    if (wreq) start_write(wreq_addr, wreq_len, wreq_sg);
    if (wbeat) write_beat(wbeat_copy);
    for (auto& x : wr_)
      if (x.got == x.beats && x.resp_wait > 0) x.resp_wait--;
    if (wdone) {
      wr_.front().job->wr_done_cycle = cycle_ - 1;
      wr_.pop_front();
    }
  }

  void reset() {
    Vpcp_enc& d = *dut_;
    d.rst_ni = 0;
    d.clk_i = 0;
    d.job_valid_i = 0;
    d.done_ready_i = 0;
    d.abort_i = 0;
    d.mask_req_ready_i = 0;
    d.pay_req_ready_i = 0;
    d.mask_beat_valid_i = 0;
    d.pay_beat_valid_i = 0;
    d.wr_req_ready_i = 0;
    d.wr_beat_ready_i = 0;
    d.wr_done_valid_i = 0;
    for (int i = 0; i < 3; i++) {
      d.clk_i = 0;
      d.eval();
      d.clk_i = 1;
      d.eval();
    }
    d.rst_ni = 1;
  }

  // every input handshake offered while reset is held, where no port may take or offer a transfer
  void check_reset_ports() {
    Vpcp_enc& d = *dut_;
    d.rst_ni = 0;
    d.job_valid_i = 1;
    d.done_ready_i = 1;
    d.mask_req_ready_i = 1;
    d.pay_req_ready_i = 1;
    d.mask_beat_valid_i = 1;
    d.pay_beat_valid_i = 1;
    d.wr_req_ready_i = 1;
    d.wr_beat_ready_i = 1;
    d.wr_done_valid_i = 1;
    for (int i = 0; i < 2; i++) {
      d.clk_i = 0;
      d.eval();
      if (d.job_ready_o || d.mask_beat_ready_o || d.pay_beat_ready_o || d.wr_done_ready_o)
        fail("ready in reset: job " + std::to_string(d.job_ready_o) + ", mask beat " +
             std::to_string(d.mask_beat_ready_o) + ", payload beat " + std::to_string(d.pay_beat_ready_o) +
             ", write done " + std::to_string(d.wr_done_ready_o));
      if (d.done_valid_o || d.mask_req_valid_o || d.pay_req_valid_o || d.wr_req_valid_o || d.wr_beat_valid_o ||
          d.wb_start_valid_o || d.mask_cancel_o || d.pay_cancel_o)
        fail("valid or cancel in reset");
      d.clk_i = 1;
      d.eval();
    }
  }

  // reset in the middle of traffic: every job in flight is dropped along with the memory side's transfers
  void reset_in_flight() {
    for (auto& j : jobs_) j->done = true;
    pending_.clear();
    inflight_.clear();
    for (auto& p : by_id_) p = nullptr;
    mask_rd_ = ReadClient();
    pay_rd_ = ReadClient();
    wr_.clear();
    abort_level_ = 0;
    wr_req_waiting_ = false;
    check_reset_ports();
    reset();
  }

  // run until every job has completed or the watchdog fires
  bool run(uint64_t limit) {
    uint64_t start = cycle_;
    while (!pending_.empty() || !inflight_.empty()) {
      step();
      if (Verilated::threadContextp()->gotError()) {
        Verilated::threadContextp()->gotError(false);
        fail("assertion or $error in the design");
        return false;
      }
      if (cycle_ - start > limit) {
        fail("watchdog: " + std::to_string(pending_.size()) + " jobs not taken, " +
             std::to_string(inflight_.size()) + " not completed");
        return false;
      }
    }
    for (int i = 0; i < 50; i++) step();
    return true;
  }
};

// stimulus
std::vector<uint8_t> random_bits(std::mt19937_64& rng, size_t n) {
  std::vector<uint8_t> b(n);
  for (auto& x : b) x = rng() & 1;
  return b;
}

struct Shape {
  int n_log2, k, crc, e;
  bool puncture;
};

pcp::Descriptor make_desc(const Shape& s, std::mt19937_64& rng) {
  pcp::Descriptor d;
  d.n_log2 = s.n_log2;
  d.k = s.k;
  d.e = s.e;
  d.crc_len = s.crc;
  d.crc_poly = uint32_t(rng()) & 0xffffff;
  d.crc_init = uint32_t(rng()) & 0xffffff;
  d.flags = s.puncture ? pcp::FLAG_PUNCTURE : 0;
  return d;
}

// frozen set: reliability order, or random clear positions, with the shortened tail frozen
std::vector<uint8_t> make_frozen(const Shape& s, bool random_set, std::mt19937_64& rng) {
  int n = 1 << s.n_log2;
  std::vector<uint8_t> frozen;
  if (!random_set) {
    frozen = pcp::frozen_bhattacharyya(s.n_log2, s.k, 2.0);
    if (!s.puncture && s.e < n) {
      // move clear positions out of the shortened tail, keeping K
      int moved = 0;
      for (int i = s.e; i < n; i++)
        if (!frozen[i]) {
          frozen[i] = 1;
          moved++;
        }
      for (int i = s.e - 1; i >= 0 && moved; i--)
        if (frozen[i]) {
          frozen[i] = 0;
          moved--;
        }
    }
  } else {
    int limit = (!s.puncture && s.e < n) ? s.e : n;
    frozen.assign(n, 1);
    std::vector<int> pos(limit);
    for (int i = 0; i < limit; i++) pos[i] = i;
    for (int i = 0; i < s.k; i++) {
      int r = i + int(rng() % (limit - i));
      std::swap(pos[i], pos[r]);
      frozen[pos[i]] = 0;
    }
  }
  return frozen;
}

Job* add_shape(Bench& b, const Shape& s, bool random_set, uint16_t extra_flags = 0) {
  pcp::Descriptor d = make_desc(s, b.rng_);
  d.flags |= extra_flags;
  std::vector<uint8_t> frozen = make_frozen(s, random_set, b.rng_);
  std::vector<uint8_t> payload = pcp::pack_bits(random_bits(b.rng_, s.k - s.crc));
  // unused high bits of the last payload byte are ignored
  if ((s.k - s.crc) % 8) payload.back() |= uint8_t(0xff << ((s.k - s.crc) % 8)) & uint8_t(b.rng_());
  return b.add_job(d, pcp::pack_bits(frozen), payload);
}

Shape random_shape(std::mt19937_64& rng, int max_log2) {
  Shape s;
  s.n_log2 = 5 + int(rng() % (max_log2 - 4));
  int n = 1 << s.n_log2;
  s.k = 1 + int(rng() % n);
  s.crc = int(rng() % std::min(25, s.k));
  s.e = s.k + int(rng() % (n - s.k + 1));
  s.puncture = rng() & 1;
  return s;
}

struct Result {
  int passed = 0;
  int failed = 0;
};

void report(Result& r, const std::string& name, Bench& b, bool ok) {
  ok = ok && b.failures_ == 0;
  printf("%-44s %s\n", name.c_str(), ok ? "pass" : "FAIL");
  (ok ? r.passed : r.failed)++;
}

// tests
void test_shapes(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  int nmax = kNMaxLog2;
  const Shape shapes[] = {
      {5, 1, 0, 32, false},      {5, 32, 0, 32, false},     {5, 31, 8, 32, false},    {5, 16, 6, 17, false},
      {6, 40, 11, 50, true},     {7, 64, 16, 100, false},   {8, 128, 24, 255, true},  {10, 512, 0, 1024, false},
      {10, 860, 24, 1024, false}, {11, 1723, 11, 2048, false}, {11, 1024, 16, 1500, true},
      {10, 1023, 24, 1024, false}, {12, 3000, 24, 3001, false}};
  for (const Shape& s : shapes)
    if (s.n_log2 <= nmax) add_shape(b, s, false);
  if (nmax >= 15) {
    add_shape(b, {14, 14746, 24, 16384, false}, false);
    add_shape(b, {15, 27568, 24, 32768, false}, false);
    add_shape(b, {15, 29492, 24, 30000, true}, false);
  }
  bool ok = b.run(400000);
  report(r, "standard codes and rate matching", b, ok);
}

void test_random(Result& r, uint64_t seed, int count, bool random_set, const std::string& name) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < count; i++) {
    Shape s = random_shape(b.rng_, i % 10 == 0 ? kNMaxLog2 : std::min(kNMaxLog2, 12));
    uint16_t flags = 0;
    if (b.chance(3)) flags |= pcp::FLAG_IN_SG;
    if (b.chance(3)) flags |= pcp::FLAG_OUT_SG;
    add_shape(b, s, random_set, flags);
  }
  bool ok = b.run(4000000);
  report(r, name, b, ok);
}

void test_invalid(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 60; i++) {
    Shape s = random_shape(b.rng_, std::min(kNMaxLog2, 11));
    if (s.k < 4) s.k = 4;
    if (s.e < s.k) s.e = s.k;
    if (s.crc >= s.k) s.crc = 0;
    Job* j = add_shape(b, s, true);
    if (i % 2) {
      // mask with more or fewer clear positions than K
      std::vector<uint8_t> frozen = pcp::unpack_bits(j->mask, 1u << s.n_log2);
      int n = 1 << s.n_log2;
      int flip = int(b.rng_() % n);
      frozen[flip] ^= 1;
      if (b.chance(2)) frozen[(flip + 1) % n] ^= 1;
      std::vector<uint8_t> mask = pcp::pack_bits(frozen);
      for (size_t k = 0; k < mask.size(); k++) b.mem_.write(j->mask_buf.addr + k, mask[k]);
      j->mask = mask;
      pcp::Build build;
      build.lanes = kLanes;
      build.n_max_log2 = kNMaxLog2;
      j->expect = pcp::encode_job(j->desc, 0, mask, j->payload, build);
    }
  }
  bool ok = b.run(1000000);
  printf("  %d INVALID, %d OK\n", b.stats_.status[pcp::ST_INVALID], b.stats_.status[pcp::ST_OK]);
  if (b.stats_.status[pcp::ST_INVALID] == 0) b.fail("no INVALID job");
  report(r, "mask weight differing from K", b, ok);
}

void test_errors(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 120; i++) {
    Shape s = random_shape(b.rng_, std::min(kNMaxLog2, 11));
    int kind = i % 6;
    uint16_t flags = 0;
    if (kind == 2) flags |= pcp::FLAG_IN_SG;
    if (kind == 4) flags |= pcp::FLAG_OUT_SG;
    Job* j = add_shape(b, s, false, flags);
    size_t mask_beats = (pcp::mask_bytes(j->desc) + 15) / 16;
    size_t pay_beats = (pcp::encode_in_bytes(j->desc) + 15) / 16;
    switch (kind) {
      case 0:
        j->mask_buf.fault = FAULT_DMA;
        j->mask_buf.fault_beat = int(b.rnd(mask_beats));
        break;
      case 1:
        j->pay_buf.fault = FAULT_DMA;
        j->pay_buf.fault_beat = int(b.rnd(pay_beats));
        break;
      case 2:
        j->pay_buf.fault = FAULT_SG;
        j->pay_buf.fault_beat = int(b.rnd(pay_beats));
        break;
      case 3:
        j->wr_fault = FAULT_DMA;
        break;
      case 4:
        j->wr_fault = FAULT_SG;
        break;
      default:
        break;
    }
  }
  bool ok = b.run(4000000);
  printf("  %d DMA_ERROR, %d SG_ERROR, %d OK\n", b.stats_.status[pcp::ST_DMA_ERROR], b.stats_.status[pcp::ST_SG_ERROR],
         b.stats_.status[pcp::ST_OK]);
  report(r, "read and write errors", b, ok);
}

void test_tokens_and_aborts(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 144; i++) {
    Shape s = random_shape(b.rng_, std::min(kNMaxLog2, 11));
    Job* j = add_shape(b, s, false);
    switch (i % 6) {
      case 0:
        j->token_status = (i % 12) ? pcp::ST_INVALID : pcp::ST_UNSUPPORTED;
        break;
      case 1:
        j->abort_before = true;
        break;
      case 2:
        j->abort_after = int(b.rnd(40));
        break;
      case 3:
        j->abort_after = int(b.rnd(3000));
        break;
      case 4:
        j->abort_at_wr_req = true;
        break;
      case 5:
        j->abort_after_wb = int(b.rnd(20));
        break;
      default:
        break;
    }
  }
  bool ok = b.run(4000000);
  printf("  %d read cancels, %d aborts at the write request, %d ended ABORTED, %d finished before their abort\n",
         b.stats_.cancels, b.stats_.window_aborts, b.stats_.aborted, b.stats_.completed_after_abort);
  if (b.stats_.cancels == 0 || b.stats_.window_aborts == 0 || b.stats_.completed_after_abort == 0) {
    b.fail("an abort case was not reached");
  }
  report(r, "failed tokens and aborts", b, ok);
}

// back-to-back frames of the largest lengths, masks alternating; the memory answers quickly
void test_throughput(Result& r, uint64_t seed, int rd_gap, bool mixed, double& bits_per_cycle) {
  Bench b(seed);
  b.knobs_ = Knobs{rd_gap, 0, 0, 20, 40, 0, 0};
  b.reset();
  const int frames = 12;
  std::vector<Job*> list;
  uint64_t bits = 0;
  for (int i = 0; i < frames; i++) {
    int n_log2 = kNMaxLog2 - (mixed ? i % 3 : 0);
    int n = 1 << n_log2;
    int k = n_log2 == 15 ? 29492 : (n * 9) / 10;
    Shape s{n_log2, k, 24, n, false};
    list.push_back(add_shape(b, s, i % 2 == 1));
    if (i >= 2) bits += n;
  }
  bool ok = b.run(200000);
  uint64_t first = list[1]->wr_done_cycle;
  uint64_t last = list[frames - 1]->wr_done_cycle;
  bits_per_cycle = double(bits) / double(last - first);
  char name[96];
  snprintf(name, sizeof name, "back-to-back N=%d%s%s: %.1f coded bits/cycle", 1 << kNMaxLog2,
           mixed ? " mixed with N/2, N/4" : "", rd_gap ? ", shared reads" : "", bits_per_cycle);
  // 32 coded bits a cycle is the target of the default build; other builds must stream at 90 % of LANES
  double floor = kLanes >= 64 ? 32.0 : 0.9 * kLanes;
  if (rd_gap) floor = kLanes >= 64 ? 32.0 : 0.5 * kLanes;
  ok = ok && bits_per_cycle >= floor;
  report(r, name, b, ok);
}

// a shape for length 2^n_log2 with about nine tenths of the positions clear
Shape dense_shape(std::mt19937_64& rng, int n_log2) {
  int n = 1 << n_log2;
  Shape s;
  s.n_log2 = n_log2;
  s.k = std::max(2, n * 9 / 10 - int(rng() % 3));
  s.crc = n >= 1024 ? 24 : (n >= 128 ? 11 : 6);
  s.e = n;
  s.puncture = false;
  return s;
}

// shapes of one length with random K, CRC, E and rate matching
Shape shape_of_length(std::mt19937_64& rng, int n_log2) {
  Shape s = random_shape(rng, n_log2);
  while (s.n_log2 != n_log2) s = random_shape(rng, n_log2);
  return s;
}

// frames of four lengths in turn, the longest between the two shortest, back to back
void test_alternating(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 20, 40, 0, 0};
  b.reset();
  const int lengths[] = {5, 10, kNMaxLog2, 6};
  for (int i = 0; i < 48; i++) add_shape(b, shape_of_length(b.rng_, lengths[i % 4]), i % 8 >= 4);
  bool ok = b.run(1000000);
  report(r, "back-to-back N=32, 1024, " + std::to_string(1 << kNMaxLog2) + ", 64 in turn", b, ok);
}

// random lengths back to back, so that frames ride behind longer ones or wait for the passes to drain
void test_random_lengths(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 2, 6, 0, 0};
  b.reset();
  for (int i = 0; i < 300; i++) {
    int n_log2 = 5 + int(b.rnd(kNMaxLog2 - 4));
    if (b.chance(3)) n_log2 = kNMaxLog2 - int(b.rnd(3));
    add_shape(b, shape_of_length(b.rng_, n_log2), b.chance(2));
  }
  bool ok = b.run(4000000);
  report(r, "random lengths back to back", b, ok);
}

// a long run of the shortest frames
void test_short_run(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 2, 6, 0, 0};
  b.reset();
  for (int i = 0; i < 1500; i++) {
    uint16_t flags = 0;
    if (b.chance(4)) flags |= pcp::FLAG_IN_SG;
    if (b.chance(4)) flags |= pcp::FLAG_OUT_SG;
    add_shape(b, shape_of_length(b.rng_, 5), i % 2 == 1, flags);
  }
  bool ok = b.run(1000000);
  report(r, "1500 frames of N=32", b, ok);
}

// an abort in each cycle around the write request: before it the job writes nothing, from it on
// the abort has no effect
void test_abort_edge(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 10, 10, 0, 0};
  b.reset();
  int aborted = 0, kept = 0, boundary = 0;
  for (int n_log2 : {5, 10, kNMaxLog2}) {
    Shape s = dense_shape(b.rng_, n_log2);
    Job* probe = add_shape(b, s, false);
    b.run(200000);
    int w = int(probe->wb_cycle - probe->accept_cycle);
    for (int d = w - 3; d <= w + 2; d++) {
      Job* j = add_shape(b, s, false);
      j->abort_after = std::max(0, d);
      b.run(200000);
      if (j->wb_started) {
        kept++;
        if (j->abort_cycle == j->wb_cycle) boundary++;
      } else {
        aborted++;
      }
    }
  }
  printf("  %d aborted without a write, %d written in full, %d aborts in the write-back start cycle\n", aborted, kept,
         boundary);
  if (aborted == 0 || kept == 0 || boundary == 0) b.fail("the abort sweep missed the write-back start");
  report(r, "abort around the write request", b, b.failures_ == 0);
}

// a lone frame with memory that answers at once: the write request follows within
// LANES / 4 + 2 * max(1, N / LANES) + 32 cycles of the job being taken
void test_latency(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 4, 4, 0, 0};
  b.reset();
  for (int n_log2 = 5; n_log2 <= kNMaxLog2; n_log2++) {
    Job* j = add_shape(b, dense_shape(b.rng_, n_log2), false);
    b.run(200000);
    int words = std::max(1, (1 << n_log2) / kLanes);
    int bound = kLanes / 4 + 2 * words + 32;
    int w = int(j->wb_cycle - j->accept_cycle);
    printf("  N=%d: write request %d cycles after the job was taken, bound %d\n", 1 << n_log2, w, bound);
    if (!j->wb_started || w > bound) b.fail("lone frame latency above its bound");
  }
  report(r, "latency of a lone frame", b, b.failures_ == 0);
}

// sustained coded bits a cycle on back-to-back frames of one length
double measure_rate(Result& r, uint64_t seed, int n_log2, const Knobs& knobs, const std::string& what, double floor,
                    double* job_cycles = nullptr) {
  Bench b(seed);
  b.knobs_ = knobs;
  b.reset();
  int frames = std::max(12, std::min(400, 4 * (1 << kNMaxLog2) / (1 << n_log2)));
  std::vector<Job*> list;
  uint64_t bits = 0;
  for (int i = 0; i < frames; i++) {
    list.push_back(add_shape(b, dense_shape(b.rng_, n_log2), i % 2 == 1));
    if (i >= 2) bits += 1u << n_log2;
  }
  bool ok = b.run(4000000);
  double rate = double(bits) / double(list[frames - 1]->wr_done_cycle - list[1]->wr_done_cycle);
  if (job_cycles) {
    double sum = 0;
    for (Job* j : list) sum += double(j->wr_done_cycle - j->accept_cycle);
    *job_cycles = sum / double(frames);
  }
  char name[96];
  snprintf(name, sizeof name, "N=%d%s: %.2f coded bits/cycle", 1 << n_log2, what.c_str(), rate);
  report(r, name, b, ok && rate >= floor);
  return rate;
}

// a write error on frame n while frame n + 1 streams: frame n + 1 raises its write request before
// frame n's response returns, frame n ends with the error's status and the frames behind it are
// written in full
void test_write_error_overlap(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 60, 90, 0, 0};
  b.reset();
  std::vector<Job*> bad;
  std::vector<Job*> next;
  for (int round = 0; round < 12; round++) {
    int n_log2 = std::min(kNMaxLog2, 5 + round % 6);
    Job* first = nullptr;
    for (int i = 0; i < 5; i++) {
      uint16_t flags = (round % 4 == 3 && i == 2) ? pcp::FLAG_OUT_SG : 0;
      Job* j = add_shape(b, dense_shape(b.rng_, i == 2 ? 5 : n_log2), false, flags);
      if (i == 1) first = j;
      if (i == 2) next.push_back(j);
    }
    first->wr_fault = round % 3 == 2 ? FAULT_SG : FAULT_DMA;
    bad.push_back(first);
  }
  bool ok = b.run(2000000);
  int overlapped = 0;
  for (size_t i = 0; i < bad.size(); i++)
    if (next[i]->wb_started && next[i]->wb_cycle < bad[i]->wr_done_cycle) overlapped++;
  printf("  %d of %zu failed frames had the next frame's request out before their response, %zu writes open at most\n",
         overlapped, bad.size(), b.wr_open_seen_);
  if (overlapped != int(bad.size())) b.fail("a frame waited for the write response of the frame ahead");
  if (b.wr_open_seen_ < 3) b.fail("fewer than three writes open at once");
  report(r, "write error on frame n while frame n + 1 streams", b, ok);
}

// short frames keep their rate when each write response takes up to about four frame periods,
// because four writes stay open, unless eight jobs no longer cover the longer job latency
void test_short_hidden_response(Result& r, uint64_t seed) {
  double fast = measure_rate(r, seed, 5, Knobs{0, 0, 0, 2, 4, 0, 0}, ", write response 2-4", 0);
  int period = int(32.0 / fast);
  int lat_max = std::max(8, 4 * period - 8);
  char what[64];
  snprintf(what, sizeof what, ", write response %d-%d", lat_max / 2, lat_max);
  double job_cycles = 0;
  double slow = measure_rate(r, seed, 5, Knobs{0, 0, 0, lat_max / 2, lat_max, 0, 0}, what, 0, &job_cycles);
  double expect = std::min(fast, 8 * 32.0 / job_cycles);
  bool ok = slow >= 0.9 * expect;
  printf("  %.2f coded bits/cycle expected from %.2f at fast responses and %.1f cycles a job\n", expect, fast,
         job_cycles);
  printf("%-44s %s\n", "N=32 rate kept behind slow write responses", ok ? "pass" : "FAIL");
  (ok ? r.passed : r.failed)++;
}

// lengths that ride behind longer frames through stages they do not need, with read gaps and write stalls
void test_padded_stalls(Result& r, uint64_t seed) {
  Bench b(seed);
  b.knobs_ = Knobs{3, 3, 3, 2, 30, 4, 4};
  b.reset();
  const int lengths[] = {kNMaxLog2, kNMaxLog2 - 1, kNMaxLog2 - 2, kNMaxLog2 - 3, 10, 6, 5};
  for (int i = 0; i < 80; i++) {
    uint16_t flags = 0;
    if (b.chance(3)) flags |= pcp::FLAG_IN_SG;
    if (b.chance(3)) flags |= pcp::FLAG_OUT_SG;
    add_shape(b, shape_of_length(b.rng_, lengths[b.rnd(7)]), b.chance(2), flags);
  }
  bool ok = b.run(4000000);
  report(r, "long frames mixed, read gaps and write stalls", b, ok);
}

// read errors, write errors and aborts on the longest frames, some with K = N
void test_long_faults(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 48; i++) {
    int n_log2 = b.chance(4) ? 5 + int(b.rnd(3)) : kNMaxLog2 - int(b.rnd(3));
    Shape s = shape_of_length(b.rng_, n_log2);
    if (b.chance(3)) {
      s.k = 1 << n_log2;
      s.e = s.k;
      s.crc = int(b.rnd(25));
    }
    uint16_t flags = 0;
    if (b.chance(3)) flags |= pcp::FLAG_IN_SG;
    if (b.chance(3)) flags |= pcp::FLAG_OUT_SG;
    Job* j = add_shape(b, s, b.chance(2), flags);
    size_t mask_beats = (pcp::mask_bytes(j->desc) + 15) / 16;
    size_t pay_beats = (pcp::encode_in_bytes(j->desc) + 15) / 16;
    switch (i % 8) {
      case 0:
        j->mask_buf.fault = FAULT_DMA;
        j->mask_buf.fault_beat = int(b.rnd(mask_beats));
        break;
      case 1:
        j->pay_buf.fault = FAULT_DMA;
        j->pay_buf.fault_beat = int(b.rnd(pay_beats));
        break;
      case 2:
        j->abort_after = int(b.rnd(2000));
        break;
      case 3:
        j->wr_fault = FAULT_DMA;
        break;
      case 4:
        j->abort_at_wr_req = true;
        break;
      case 5:
        j->abort_after = int(b.rnd(200));
        break;
      default:
        break;
    }
  }
  bool ok = b.run(4000000);
  printf("  %d DMA_ERROR, %d ABORTED, %d OK\n", b.stats_.status[pcp::ST_DMA_ERROR],
         b.stats_.status[pcp::ST_ABORTED], b.stats_.status[pcp::ST_OK]);
  report(r, "faults and aborts on long frames, K = N", b, ok);
}

// reset with frames in every stage, every input offered during it, then a job offered in the first
// cycle after reset
void test_reset_in_flight(Result& r, uint64_t seed) {
  Bench b(seed);
  b.reset();
  const int lengths[] = {kNMaxLog2, kNMaxLog2 - 2, 10, 5};
  for (int round = 0; round < 6 && b.failures_ == 0; round++) {
    b.knobs_ = Knobs{};
    for (int i = 0; i < 12; i++) add_shape(b, shape_of_length(b.rng_, lengths[b.rnd(4)]), b.chance(2));
    int cycles = 50 + int(b.rnd(3000));
    for (int c = 0; c < cycles && (b.pending_.size() + b.inflight_.size() > 2); c++) b.step();
    if (b.inflight_.empty()) b.fail("no job in flight at the reset");
    b.reset_in_flight();
    b.knobs_.token_gap = 0;
    uint64_t release = b.cycle_;
    Job* first = add_shape(b, shape_of_length(b.rng_, lengths[b.rnd(4)]), b.chance(2));
    for (int i = 0; i < 15; i++) add_shape(b, shape_of_length(b.rng_, lengths[b.rnd(4)]), b.chance(2));
    bool ok = b.run(2000000);
    if (ok && first->accept_cycle != release) b.fail("job not taken in the first cycle after reset");
  }
  report(r, "reset with frames in flight", b, b.failures_ == 0);
}

// frames whose input ends early, between frames that must encode exactly
enum EarlyEnd { END_PAYLOAD, END_MASK, END_ABORT, END_INVALID };

const char* early_end_name(EarlyEnd cause) {
  switch (cause) {
    case END_PAYLOAD:
      return "payload read error";
    case END_MASK:
      return "mask read error";
    case END_ABORT:
      return "abort";
    default:
      return "mask weight not K";
  }
}

// dense codes of the given lengths, the victim with an arbitrary mask and the others reliability-ordered
std::vector<Job*> add_sequence(Bench& b, const std::vector<int>& lengths, int victim) {
  std::vector<Job*> list;
  for (size_t i = 0; i < lengths.size(); i++)
    list.push_back(add_shape(b, dense_shape(b.rng_, lengths[i]), int(i) == victim));
  return list;
}

// end the job's input at fraction `at` of its reads, of its mask or of its latency
void end_early(Bench& b, Job* j, EarlyEnd cause, double at, int latency) {
  size_t mask_beats = (pcp::mask_bytes(j->desc) + 15) / 16;
  size_t pay_beats = (pcp::encode_in_bytes(j->desc) + 15) / 16;
  int n = 1 << j->desc.n_log2;
  switch (cause) {
    case END_PAYLOAD:
      j->pay_buf.fault = FAULT_DMA;
      j->pay_buf.fault_beat = int(at * double(pay_beats));
      break;
    case END_MASK:
      j->mask_buf.fault = FAULT_DMA;
      j->mask_buf.fault_beat = int(at * double(mask_beats));
      break;
    case END_ABORT:
      j->abort_after = int(at * double(latency));
      break;
    case END_INVALID: {
      std::vector<uint8_t> frozen = pcp::unpack_bits(j->mask, unsigned(n));
      frozen[std::min(n - 1, int(at * double(n)))] ^= 1;
      j->mask = pcp::pack_bits(frozen);
      for (size_t k = 0; k < j->mask.size(); k++) b.mem_.write(j->mask_buf.addr + k, j->mask[k]);
      pcp::Build build;
      build.lanes = kLanes;
      build.n_max_log2 = kNMaxLog2;
      j->expect = pcp::encode_job(j->desc, 0, j->mask, j->payload, build);
      if (j->expect.record.status != pcp::ST_INVALID) b.fail("model does not mark the mask INVALID");
      break;
    }
  }
}

// the job's input ends part way through its frame while the frame ahead is still in the passes, and
// the other client's read, once cancelled, returns no beat for cancel_wait cycles before it ends.
// The frames around it must be exact, it must end with its own status and write nothing, and the
// frame ahead must leave the passes without waiting for the cancelled read
void test_early_end(Result& r, uint64_t seed, EarlyEnd cause, const std::string& setup,
                    const std::vector<int>& lengths, const std::vector<int>& victims) {
  const int cancel_wait = 3000;
  Bench b(seed);
  b.knobs_ = Knobs{2, 0, 0, 4, 12, 0, 0};
  b.knobs_.cancel_hold = cancel_wait;
  b.reset();
  // short frames need the end at many points to land part way through one of them
  bool short_frames = *std::max_element(lengths.begin(), lengths.end()) <= 10;
  int rounds = 0, ended = 0, cancelled = 0;
  for (int v : victims) {
    int latency = 0;
    std::vector<double> points = {0.6};
    if (short_frames && cause != END_INVALID) points = {0.0, 0.3, 0.6, 0.9};
    if (cause == END_ABORT) {
      std::vector<Job*> probe = add_sequence(b, lengths, v);
      if (!b.run(400000)) break;
      latency = int(probe[v]->wb_cycle - probe[v]->accept_cycle);
      points = {0.1, 0.3, 0.5, 0.7, 0.9};
      if (short_frames) {
        points.clear();
        for (int k = 1; k < 40; k++) points.push_back(k / 40.0);
      }
    } else if (cause == END_INVALID) {
      points = {0.0, 0.6};
    }
    for (double at : points) {
      std::vector<Job*> list = add_sequence(b, lengths, v);
      Job* victim = list[v];
      end_early(b, victim, cause, at, latency);
      bool ok = b.run(400000);
      rounds++;
      if (!ok) break;
      if (b.expected_status(victim) != pcp::ST_OK) ended++;
      if (victim->cancel_cycle && v > 0) {
        cancelled++;
        Job* ahead = list[v - 1];
        if (ahead->done_cycle >= victim->cancel_cycle + uint64_t(cancel_wait))
          b.fail("job " + std::to_string(ahead->index) + " ahead of job " + std::to_string(victim->index) +
                 " completed " + std::to_string(ahead->done_cycle - victim->cancel_cycle) +
                 " cycles after the cancel, behind the cancelled read");
      }
    }
    if (b.failures_) break;
  }
  printf("  %d rounds, %d ended early, %d with a cancelled read\n", rounds, ended, cancelled);
  if (ended == 0) b.fail("no job ended early");
  report(r, std::string("early end, ") + early_end_name(cause) + ", " + setup, b, b.failures_ == 0);
}

// a read of the longest frame fails on an early burst, reported as the dma does once nothing of the
// transfer is left in flight, while the frame ahead streams normally or is still being filled after
// its own read failed at once. An abort raised 8 cycles after the final beat is first valid meets the
// bound of the interface, where the error must already have been raised, and the frames either side
// must encode exactly.
void test_drained_fault(Result& r, uint64_t seed, bool mask) {
  const int bound = 8;
  const int m = kNMaxLog2;
  Bench b(seed);
  b.knobs_ = Knobs{0, 0, 0, 20, 40, 0, 0};
  b.reset();
  int rounds = 0, raced = 0;
  for (bool ahead_failed : {false, true}) {
    for (int delay : {10, 60, 150}) {
      std::vector<Job*> list = add_sequence(b, {m, m, m, m}, -1);
      Job* ahead = list[1];
      Job* victim = list[2];
      if (ahead_failed) {
        Buffer& buf = mask ? ahead->mask_buf : ahead->pay_buf;
        buf.fault = FAULT_DMA;
        buf.fault_beat = 0;
      }
      Buffer& buf = mask ? victim->mask_buf : victim->pay_buf;
      buf.fault = FAULT_DMA;
      buf.fault_beat = int(b.rnd(3));
      buf.fault_delay = delay;
      victim->abort_after_fault = bound;
      bool ok = b.run(400000);
      rounds++;
      if (!ok) break;
      if (!victim->fault_cycle) {
        b.fail("job " + std::to_string(victim->index) + ": failed read never reached the port");
      } else if (victim->aborted && victim->abort_cycle < victim->done_cycle) {
        raced++;
      }
    }
  }
  printf("  %d rounds, %d with the abort raised while the failed job was in flight\n", rounds, raced);
  if (raced != rounds) b.fail("a failed job completed before the abort after the bound");
  report(r, std::string("error at the port within 8 cycles, ") + (mask ? "mask" : "payload") + ", N=" +
                std::to_string(1 << m),
         b, b.failures_ == 0);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // a design assertion fails the test in hand and the run goes on to its closing line
  Verilated::threadContextp()->fatalOnError(false);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  bool fail_fast = false;
  for (int i = 1; i < argc; i++)
    if (!strcmp(argv[i], "+fail_fast")) fail_fast = true;
  Result r;
  double bpc = 0;
  std::vector<std::function<void()>> tests = {
      [&] { test_shapes(r, seed); },
      [&] { test_random(r, seed + 1, 240, false, "random codes, reliability-ordered masks"); },
      [&] { test_random(r, seed + 2, 240, true, "random codes, arbitrary masks"); },
      [&] { test_invalid(r, seed + 3); },
      [&] { test_errors(r, seed + 4); },
      [&] { test_tokens_and_aborts(r, seed + 5); },
      [&] { test_throughput(r, seed + 6, 0, false, bpc); },
      [&] { test_throughput(r, seed + 7, 0, true, bpc); },
      [&] { test_throughput(r, seed + 8, 3, false, bpc); },
      [&] { test_alternating(r, seed + 9); },
      [&] { test_short_run(r, seed + 10); },
      [&] { test_random_lengths(r, seed + 14); },
      [&] { test_abort_edge(r, seed + 11); },
      [&] { test_latency(r, seed + 15); },
      [&] { test_padded_stalls(r, seed + 16); },
      [&] { test_long_faults(r, seed + 17); },
      [&] { test_reset_in_flight(r, seed + 18); },
      [&] { test_write_error_overlap(r, seed + 19); },
      [&] { test_short_hidden_response(r, seed + 20); },
      [&] { test_drained_fault(r, seed + 21, true); },
      [&] { test_drained_fault(r, seed + 22, false); },
  };
  {
    const int m = kNMaxLog2;
    const std::vector<int> mixed = {m, m - 1, 5, m, 10, m - 2, 6, 8};
    for (EarlyEnd cause : {END_PAYLOAD, END_MASK, END_ABORT, END_INVALID}) {
      uint64_t base = seed + 30 + 4 * uint64_t(cause);
      tests.push_back([&, cause, base] {
        test_early_end(r, base, cause, "N=" + std::to_string(1 << m), {m, m, m, m}, {1});
      });
      tests.push_back([&, cause, base] { test_early_end(r, base + 1, cause, "N=256", std::vector<int>(8, 8), {3}); });
      tests.push_back([&, cause, base] { test_early_end(r, base + 2, cause, "N=32", std::vector<int>(8, 5), {3}); });
      tests.push_back([&, cause, base, mixed] { test_early_end(r, base + 3, cause, "mixed lengths", mixed, {2, 3, 5}); });
    }
  }
  for (int n_log2 : {5, 8, 10, 12, 15}) {
    if (n_log2 > kNMaxLog2) continue;
    tests.push_back([&, n_log2] {
      measure_rate(r, seed + 12, n_log2, Knobs{0, 0, 0, 20, 40, 0, 0}, ", write response 20-40", 0);
    });
    tests.push_back([&, n_log2] {
      measure_rate(r, seed + 13, n_log2, Knobs{0, 0, 0, 2, 4, 0, 0}, ", write response 2-4", 0);
    });
  }
  // a mutant run stops at the first failing test
  for (auto& test : tests) {
    test();
    if (fail_fast && r.failed) break;
  }
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  printf("enc lanes %d: %d passed, %d failed\n", kLanes, r.passed, r.failed);
  return r.failed ? 1 : 0;
}
