#ifndef PCP_TOP_ENV_H
#define PCP_TOP_ENV_H

#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_top.h"
#include "axi_mem.h"
#include "axil.h"
#include "pcp_model.h"
#include "pcp_regs.h"
#include "rings.h"
#include "tb.h"

#ifndef PCP_LANES
#define PCP_LANES 64
#endif
#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif
#ifndef PCP_LIST_EN
#define PCP_LIST_EN 1
#endif
#ifndef PCP_COMBINE_EN
#define PCP_COMBINE_EN 1
#endif

namespace pcp {

using Top = Vpcp_top;

inline Build build() {
  Build b;
  b.lanes = PCP_LANES;
  b.n_max_log2 = PCP_N_MAX_LOG2;
  b.list_en = PCP_LIST_EN;
  b.combine_en = PCP_COMBINE_EN;
  return b;
}

// descriptors may use every feature of the build
inline Build build_accepted() { return build(); }

// CAP shows the features that descriptors may use
inline uint32_t cap_expected() {
  Build b = build_accepted();
  return uint32_t(b.lanes) | uint32_t(b.n_max_log2) << 8 | uint32_t(b.list_en ? 5 : 0) << 12 |
         uint32_t(b.list_en) << 16 | uint32_t(b.combine_en) << 17 | 1u << 18 | uint32_t(pack_decode_accepted(b)) << 19 |
         uint32_t(pack_encode_accepted(b)) << 20;
}

struct Ring {
  uint32_t regs;
  uint64_t base = 0;
  unsigned log2 = 0;
  uint16_t prod = 0;
  uint16_t cons = 0;
  unsigned size() const { return 1u << log2; }
};

struct Expect {
  bool decode = true;
  uint16_t index = 0;
  Completion record;
  std::vector<uint8_t> output;
  std::vector<std::pair<uint64_t, size_t>> out;
  bool check_output = false;
  bool status_either_ok_or_aborted = false;
  // a failure whose stage the specification leaves open may come before or after the decode
  bool any_attempts = false;
  uint64_t bound = 0;
};

class Env {
 public:
  Tb<Top> tb;
  AxiMem<Top>& mem;
  Axil<Top> axil;
  std::mt19937_64 rng;
  Ring dec{PCP_DEC_RING}, enc{PCP_ENC_RING}, cpl{PCP_CPL_RING};
  std::deque<Expect> dec_expect, enc_expect;
  std::vector<CplRecord> records;
  uint64_t heap = 0x4000'0000ULL;

  explicit Env(const AxiMemConfig& config = AxiMemConfig::stress(), uint64_t watchdog = 400000)
      : tb(config, watchdog), mem(tb.mem()), axil(tb, test_state().seed), rng(test_state().seed) {
    tb.on_before_edge([this] { reset_monitor(); });
  }

  Top* top() { return tb.top(); }

  uint32_t rd(uint32_t offset) { return axil.read(offset); }
  void wr(uint32_t offset, uint32_t value, unsigned strb = 0xF) { axil.write(offset, value, strb); }
  uint32_t rd_ring(const Ring& r, uint32_t reg) { return rd(r.regs + reg); }
  void wr_ring(const Ring& r, uint32_t reg, uint32_t v) { wr(r.regs + reg, v); }

  // reset of block and memory, then the two edges before the port takes an access
  void power_on() { tb.reset_all(4, true); }

  // buffers that start just below a 4 KB boundary
  bool straddle = false;

  uint64_t alloc(size_t bytes, unsigned align = 1, bool random_offset = true) {
    uint64_t a = (heap + align - 1) / align * align;
    if (random_offset && align == 1) a += rng() % 16;
    if (straddle) a = ((a + 0x1000) & ~uint64_t(0xFFF)) - align * (1 + rng() % (64 / align));
    heap = a + bytes + 64;
    return a;
  }

  void setup_ring(Ring& r, uint64_t base, unsigned log2) {
    r.base = base;
    r.log2 = log2;
    r.prod = r.cons = 0;
    wr_ring(r, PCP_RING_BASE_LO, uint32_t(base));
    wr_ring(r, PCP_RING_BASE_HI, uint32_t(base >> 32));
    wr_ring(r, PCP_RING_SIZE_LOG2, log2);
  }

  // rings at random 64-bit bases, sized as asked, all enabled
  void start(unsigned dec_log2 = 4, unsigned enc_log2 = 4, unsigned cpl_log2 = 5, uint32_t ctrl = 7) {
    setup_ring(dec, 0x1'0000'0000ULL + (rng() % 64) * 0x10000 + (rng() % 16) * 64, dec_log2);
    setup_ring(enc, 0x2'0000'0000ULL + (rng() % 64) * 0x10000 + (rng() % 16) * 64, enc_log2);
    setup_ring(cpl, 0x3'0000'0000ULL + (rng() % 64) * 0x10000 + (rng() % 16) * 32, cpl_log2);
    wr(PCP_CTRL, ctrl);
  }

  uint64_t entry_addr(const Ring& r, uint16_t index, unsigned bytes) const {
    return r.base + uint64_t(index & (r.size() - 1)) * bytes;
  }

  // writes the descriptor at the ring's producer index; the doorbell is a separate write
  uint16_t put(bool decode, const Descriptor& d, Expect e = Expect()) {
    Ring& r = decode ? dec : enc;
    uint16_t index = r.prod++;
    auto img = desc_image(d);
    mem.write(entry_addr(r, index, kDescBytes), img.data(), img.size());
    e.decode = decode;
    e.index = index;
    e.record.ring_index = index;
    e.record.tag = d.tag;
    e.record.type = decode ? 0 : 1;
    (decode ? dec_expect : enc_expect).push_back(e);
    return index;
  }

  void doorbell(bool decode) {
    Ring& r = decode ? dec : enc;
    wr_ring(r, PCP_RING_PROD, r.prod);
  }

  // a descriptor that fails the first check of the validation table
  Descriptor invalid_desc(uint32_t tag) {
    Descriptor d;
    d.tag = tag;
    d.n_log2 = 4;
    d.list_size = 1;
    d.k = 8;
    d.e = 16;
    d.mask_addr = 0xDEAD'0000ULL;
    d.in_addr = 0xDEAD'1000ULL;
    d.out_addr = 0xDEAD'2000ULL;
    d.comb_addr = 0xDEAD'3000ULL;
    return d;
  }

  uint16_t put_invalid(bool decode, uint32_t tag) {
    Expect e;
    e.record.status = ST_INVALID;
    return put(decode, invalid_desc(tag), e);
  }

  struct JobOpts {
    uint16_t flags = 0;
    bool in_sg = false;
    bool out_sg = false;
    unsigned pieces = 3;
    bool doorbell = true;
  };

  // places a buffer, or its pieces and their scatter list; returns the descriptor address
  uint64_t place(const std::vector<uint8_t>& bytes, size_t length, bool sg, unsigned pieces,
                 std::vector<std::pair<uint64_t, size_t>>* where = nullptr) {
    if (!sg) {
      uint64_t a = alloc(length + 32) + 16;
      mem.fill(a - 16, length + 32, 0xA5);
      if (!bytes.empty()) mem.write(a, bytes.data(), length);
      if (where) where->push_back({a, length});
      return a;
    }
    std::vector<SgEntry> list;
    size_t done = 0;
    for (unsigned i = 0; i < pieces && done < length; i++) {
      size_t n = i + 1 == pieces ? length - done : 1 + rng() % std::max<size_t>(1, (length - done) / 2);
      uint64_t a = alloc(n + 32) + 16;
      mem.fill(a - 16, n + 32, 0xA5);
      if (!bytes.empty()) mem.write(a, bytes.data() + done, n);
      if (where) where->push_back({a, n});
      // the last piece may be longer than the buffer needs
      uint32_t len = uint32_t(n);
      bool last = done + n == length;
      if (last && rng() % 2) len += uint32_t(rng() % 40);
      list.push_back({a, len, last, uint32_t(rng()) & ~1u});
      done += n;
    }
    auto img = sg_image(list);
    uint64_t at = alloc(img.size() + 16, 16);
    mem.write(at, img.data(), img.size());
    return at;
  }

  // a valid job, with its buffers and expected result from the reference model
  uint16_t put_job(bool decode, const Code& code, uint32_t tag, const JobOpts& o) {
    Descriptor d = code.desc;
    d.tag = tag;
    d.flags = o.flags | (o.in_sg ? PCP_FLAG_IN_SG : 0) | (o.out_sg ? PCP_FLAG_OUT_SG : 0);
    unsigned n = 1u << d.n_log2;
    d.mask_addr = place(code.mask, code.mask.size(), false, 1);
    Expect e;
    if (decode) {
      // the frame follows the mask, whatever K the descriptor claims
      std::vector<uint8_t> payload(size_t(mask_weight(code.frozen) - d.crc_len));
      for (auto& b : payload) b = rng() & 1;
      std::vector<uint8_t> cw = encode_codeword(attach_crc(payload, d.crc_len, d.crc_poly, d.crc_init), code.frozen);
      std::vector<int8_t> llr(n);
      for (unsigned i = 0; i < n; i++) {
        int mag = 1 + int(rng() % 40);
        if (rng() % 16 == 0) mag = -int(rng() % 8);
        llr[i] = int8_t(cw[i] ? -mag : mag);
      }
      bool punct = d.flags & PCP_FLAG_PUNCTURE;
      std::vector<uint8_t> input(d.e);
      for (unsigned i = 0; i < d.e; i++) input[i] = uint8_t(llr[punct ? n - d.e + i : i]);
      d.in_addr = place(input, input.size(), o.in_sg, o.pieces);
      DecodeJob job = decode_job(d, 0, code.mask, input, {}, build());
      e.record = job.record;
      e.output = job.output;
      e.bound = job.bound;
    } else {
      std::vector<uint8_t> payload((d.k - d.crc_len + 7) / 8);
      for (auto& b : payload) b = uint8_t(rng());
      d.in_addr = place(payload, payload.size(), o.in_sg, o.pieces);
      EncodeJob job = encode_job(d, 0, code.mask, payload, build());
      e.record = job.record;
      e.output = job.output;
    }
    d.out_addr = place({}, e.output.size(), o.out_sg, o.pieces, &e.out);
    e.check_output = e.record.status == ST_OK;
    uint16_t index = put(decode, d, e);
    if (o.doorbell) doorbell(decode);
    return index;
  }

  uint16_t put_job(bool decode, const Code& code, uint32_t tag) { return put_job(decode, code, tag, JobOpts()); }

  // polls CPL_PROD, reads and checks the new records and advances CPL_CONS
  unsigned drain(bool advance = true) {
    uint16_t prod = uint16_t(rd_ring(cpl, PCP_RING_PROD));
    unsigned got = 0;
    while (cpl.cons != prod) {
      if (uint16_t(prod - cpl.cons) > cpl.size()) {
        fail("CPL_PROD %u runs more than the ring size ahead of CPL_CONS %u", prod, cpl.cons);
        cpl.cons = prod;
        break;
      }
      uint8_t img[kCplBytes];
      mem.read(entry_addr(cpl, cpl.cons, kCplBytes), img, kCplBytes);
      check_record(record_from_image(img));
      cpl.cons++;
      got++;
    }
    if (advance && got) wr_ring(cpl, PCP_RING_CONS, cpl.cons);
    return got;
  }

  // waits for count records, failing after limit cycles
  void collect(unsigned count, uint64_t limit = 200000) {
    uint64_t end = tb.cycle() + limit;
    unsigned got = 0;
    while (got < count) {
      if (tb.cycle() > end)
        fatal("%u of %u completion records after %llu cycles (CPL_PROD %u, DEC_CONS %u, ENC_CONS %u, STATUS 0x%x,"
              " %u reads and %u writes outstanding)", got, count, (unsigned long long)limit,
              rd_ring(cpl, PCP_RING_PROD), rd_ring(dec, PCP_RING_CONS), rd_ring(enc, PCP_RING_CONS), rd(PCP_STATUS),
              mem.rd_outstanding(), mem.wr_outstanding());
      got += drain();
      if (got < count) tb.step(8);
    }
  }

  bool pending() const { return !dec_expect.empty() || !enc_expect.empty(); }

  void check_record(const CplRecord& r) {
    records.push_back(r);
    const Completion& c = r.c;
    std::deque<Expect>* q = c.type == 0 ? &dec_expect : c.type == 1 ? &enc_expect : nullptr;
    if (!q) {
      fail("record with TYPE %u (tag %08x)", c.type, c.tag);
      return;
    }
    const char* kind = c.type ? "encode" : "decode";
    note("record: %s tag %08x index %u status %s flags %x cycles %u select %u", kind, c.tag, c.ring_index,
         status_name(c.status).c_str(), c.flags, c.cycles, c.select_cycles);
    if (q->empty()) {
      fail("%s record (tag %08x index %u status %u) with no job outstanding", kind, c.tag, c.ring_index, c.status);
      return;
    }
    Expect e = q->front();
    q->pop_front();
    const Completion& x = e.record;
    char what[160];
    snprintf(what, sizeof what, "%s record of ring index %u tag %08x", kind, e.index, x.tag);
    check(c.tag == x.tag, "%s: TAG %08x, expected in fetch order", what, c.tag);
    check(c.ring_index == e.index, "%s: RING_INDEX %u", what, c.ring_index);
    check(r.reserved_zero, "%s: reserved bytes not zero", what);
    if (e.status_either_ok_or_aborted && c.status == ST_ABORTED) {
      check(!(c.flags & 1), "%s: CRC_OK set on an ABORTED job", what);
      return;
    }
    if (!check(c.status == x.status, "%s: STATUS %s, expected %s", what, status_name(c.status).c_str(),
               status_name(x.status).c_str()))
      return;
    check(c.flags == x.flags, "%s: FLAGS %02x, expected %02x", what, c.flags, x.flags);
    check(c.crc_pass == x.crc_pass, "%s: CRC_PASS %08x, expected %08x", what, c.crc_pass, x.crc_pass);
    if (c.type == 0 && e.any_attempts) {
      check(c.list_used == c.attempts && c.attempts <= 1, "%s: LIST_USED %u ATTEMPTS %u", what, c.list_used,
            c.attempts);
      check(c.chase == 0, "%s: CHASE %02x", what, c.chase);
    } else if (c.type == 0) {
      check(c.list_used == x.list_used, "%s: LIST_USED %u, expected %u", what, c.list_used, x.list_used);
      check(c.attempts == x.attempts, "%s: ATTEMPTS %u, expected %u", what, c.attempts, x.attempts);
      check(c.chase == x.chase, "%s: CHASE %02x, expected %02x", what, c.chase, x.chase);
    } else {
      check(c.list_used == 0 && c.attempts == 0 && c.chase == 0,
            "%s: LIST_USED %u ATTEMPTS %u CHASE %02x on an encode job", what, c.list_used, c.attempts, c.chase);
      check(c.select_cycles == 0, "%s: SELECT_CYCLES %u on an encode job", what, c.select_cycles);
    }
    if (x.status == ST_INVALID || x.status == ST_UNSUPPORTED) {
      if (c.type == 0) check(c.cycles == 0 && c.select_cycles == 0, "%s: cycle counts %u %u on a job that never ran", what,
                             c.cycles, c.select_cycles);
    }
    if (x.status == ST_OK) {
      check(c.cycles > 0, "%s: CYCLES zero on an OK job", what);
      if (c.type == 0) check(c.select_cycles > 0, "%s: SELECT_CYCLES zero on an OK decode job", what);
      note("%s cycles %u bound %llu select %u", what, c.cycles, (unsigned long long)e.bound, c.select_cycles);
    }
    if (e.check_output && c.status == ST_OK) {
      size_t at = 0;
      bool guards = true;
      for (auto& piece : e.out) {
        std::vector<uint8_t> seen = mem.bytes(piece.first, piece.second);
        for (size_t i = 0; i < seen.size(); i++, at++)
          if (seen[i] != e.output[at]) {
            fail("%s: output byte %zu is %02x, expected %02x", what, at, seen[i], e.output[at]);
            return;
          }
        for (unsigned i = 0; i < 16; i++)
          guards = guards && mem.rd8(piece.first - 16 + i) == 0xA5 && mem.rd8(piece.first + piece.second + i) == 0xA5;
      }
      check(at == e.output.size(), "%s: output pieces hold %zu of %zu bytes", what, at, e.output.size());
      check(guards, "%s: bytes next to the output buffer were written", what);
    }
  }

  // no access by any client but the descriptor fetch and the record writes
  void check_ring_accesses_only(const char* what) {
    for (auto& a : mem.log()) {
      bool ok = false;
      if (!a.write && a.id == 0)
        ok = (a.addr >= dec.base && a.addr < dec.base + dec.size() * kDescBytes) ||
             (a.addr >= enc.base && a.addr < enc.base + enc.size() * kDescBytes);
      if (a.write && a.id == 0) ok = a.addr >= cpl.base && a.addr < cpl.base + cpl.size() * kCplBytes;
      if (!ok) {
        fail("%s: %s id %u at %llx, only descriptor reads and record writes expected", what, a.write ? "write" : "read",
             a.id, (unsigned long long)a.addr);
        return;
      }
    }
    check(true, "");
  }

  void wait_idle(uint64_t limit = 100000) {
    uint64_t end = tb.cycle() + limit;
    while (!(rd(PCP_STATUS) & PCP_STATUS_IDLE)) {
      if (tb.cycle() > end) fatal("STATUS.IDLE not set after %llu cycles", (unsigned long long)limit);
      tb.step(4);
    }
  }

 private:
  // interface specification, section Reset
  void reset_monitor() {
    Top* t = tb.top();
    if (tb.rst_ni() && tb.edges_high() >= 2) return;
    // before the first edge, a flop whose reset saw no falling edge still holds its start value
    if (tb.cycle() == 0) return;
    bool low = !t->s_axil_awready_o && !t->s_axil_wready_o && !t->s_axil_arready_o && !t->s_axil_bvalid_o &&
               !t->s_axil_rvalid_o && !t->irq_o;
    if (!low)
      fail("cycle %llu: AXI4-Lite ready or valid, or irq_o, high while rst_ni low or within two edges of its release"
           " (awready %u wready %u arready %u bvalid %u rvalid %u irq %u)",
           (unsigned long long)tb.cycle(), t->s_axil_awready_o, t->s_axil_wready_o, t->s_axil_arready_o,
           t->s_axil_bvalid_o, t->s_axil_rvalid_o, t->irq_o);
  }
};

// drives an access in the cycle after the first rising edge with rst_ni high, which the port must
// take at the second edge
inline void first_access(Env& env, bool write, uint32_t offset, uint32_t data, const char* what) {
  check(env.tb.rst_ni() && env.tb.edges_high() == 0, "%s: not in the release cycle", what);
  env.axil.random_delays = false;
  if (write)
    env.axil.start_write(offset, data);
  else
    env.axil.start_read(offset);
  env.tb.step(2);
  uint64_t expected = env.tb.cycle();
  env.tb.wait_until([&] { return write ? env.axil.write_done() : env.axil.read_done(); }, 100, what);
  if (write) {
    check(env.axil.aw_cycle() == expected && env.axil.w_cycle() == expected,
          "%s: write taken at cycles %llu/%llu, expected %llu, the first with rst_ni high at two edges", what,
          (unsigned long long)env.axil.aw_cycle(), (unsigned long long)env.axil.w_cycle(),
          (unsigned long long)expected);
  } else {
    check(env.axil.ar_cycle() == expected,
          "%s: read taken at cycle %llu, expected %llu, the first with rst_ni high at two edges", what,
          (unsigned long long)env.axil.ar_cycle(), (unsigned long long)expected);
  }
  env.axil.random_delays = true;
}

inline void enter_release(Env& env, bool with_memory, unsigned low_cycles) {
  env.tb.assert_reset();
  if (with_memory) env.mem.reset();
  env.tb.step(low_cycles);
  env.tb.release_reset();
}

}  // namespace pcp

#endif
