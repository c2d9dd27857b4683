#include "top_env.h"

using namespace pcp;

namespace {

enum Access { RO, RW, WO, W1C };

struct RegSpec {
  uint32_t offset;
  const char* name;
  Access access;
  uint32_t reset;
  uint32_t mask;
};

// register table of the interface specification
std::vector<RegSpec> reg_table() {
  return {
      {0x000, "ID", RO, 0x50435031, 0},
      {0x004, "VERSION", RO, 0x00010002, 0},
      {0x008, "CAP", RO, cap_expected(), 0},
      {0x010, "CTRL", RW, 0, 0x37},
      {0x014, "CMD", WO, 0, 0},
      {0x018, "STATUS", RO, 0x1, 0},
      {0x020, "DEC_ABORT", WO, 0, 0},
      {0x024, "ENC_ABORT", WO, 0, 0},
      {0x030, "IRQ_STATUS", W1C, 0, 0xF},
      {0x034, "IRQ_ENABLE", RW, 0, 0xF},
      {0x040, "DEC_BASE_LO", RW, 0, 0xFFFFFFC0},
      {0x044, "DEC_BASE_HI", RW, 0, 0xFFFFFFFF},
      {0x048, "DEC_SIZE_LOG2", RW, 0, 0xF},
      {0x04C, "DEC_PROD", RW, 0, 0xFFFF},
      {0x050, "DEC_CONS", RO, 0, 0},
      {0x060, "ENC_BASE_LO", RW, 0, 0xFFFFFFC0},
      {0x064, "ENC_BASE_HI", RW, 0, 0xFFFFFFFF},
      {0x068, "ENC_SIZE_LOG2", RW, 0, 0xF},
      {0x06C, "ENC_PROD", RW, 0, 0xFFFF},
      {0x070, "ENC_CONS", RO, 0, 0},
      {0x080, "CPL_BASE_LO", RW, 0, 0xFFFFFFE0},
      {0x084, "CPL_BASE_HI", RW, 0, 0xFFFFFFFF},
      {0x088, "CPL_SIZE_LOG2", RW, 0, 0xF},
      {0x08C, "CPL_PROD", RO, 0, 0},
      {0x090, "CPL_CONS", RW, 0, 0xFFFF},
  };
}

const RegSpec* find_reg(uint32_t offset) {
  static std::vector<RegSpec> table = reg_table();
  for (auto& r : table)
    if (r.offset == offset) return &r;
  return nullptr;
}

bool is_size_reg(uint32_t offset) { return offset == 0x048 || offset == 0x068 || offset == 0x088; }

uint32_t merge(uint32_t old, uint32_t data, unsigned strb) {
  uint32_t m = 0;
  for (unsigned i = 0; i < 4; i++)
    if (strb >> i & 1) m |= 0xFFu << (8 * i);
  return (old & ~m) | (data & m);
}

uint32_t stored(const RegSpec& r, uint32_t value) {
  if (is_size_reg(r.offset)) return value > 15 ? 15 : value;
  return value & r.mask;
}

// reads every register and compares with the shadow values
void check_all(Env& env, const std::map<uint32_t, uint32_t>& shadow, const char* when) {
  for (auto& r : reg_table()) {
    uint32_t expect = r.access == RW ? shadow.at(r.offset) : r.access == RO ? r.reset : 0;
    uint32_t seen = env.rd(r.offset);
    check(seen == expect, "%s: %s (0x%03x) reads 0x%08x, expected 0x%08x", when, r.name, r.offset, seen, expect);
  }
}

std::map<uint32_t, uint32_t> reset_shadow() {
  std::map<uint32_t, uint32_t> s;
  for (auto& r : reg_table())
    if (r.access == RW) s[r.offset] = r.reset;
  return s;
}

}  // namespace

// the register header, the layouts in rings.h and the reference model agree with the specification
PCP_TEST(layout) {
  struct Pair {
    const char* name;
    uint32_t header, doc;
  };
  Pair pairs[] = {
      {"ID offset", PCP_ID, 0x000},
      {"VERSION offset", PCP_VERSION, 0x004},
      {"CAP offset", PCP_CAP, 0x008},
      {"CTRL offset", PCP_CTRL, 0x010},
      {"CMD offset", PCP_CMD, 0x014},
      {"STATUS offset", PCP_STATUS, 0x018},
      {"DEC_ABORT offset", PCP_DEC_ABORT, 0x020},
      {"ENC_ABORT offset", PCP_ENC_ABORT, 0x024},
      {"IRQ_STATUS offset", PCP_IRQ_STATUS, 0x030},
      {"IRQ_ENABLE offset", PCP_IRQ_ENABLE, 0x034},
      {"DEC_BASE_LO offset", PCP_DEC_RING + PCP_RING_BASE_LO, 0x040},
      {"DEC_BASE_HI offset", PCP_DEC_RING + PCP_RING_BASE_HI, 0x044},
      {"DEC_SIZE_LOG2 offset", PCP_DEC_RING + PCP_RING_SIZE_LOG2, 0x048},
      {"DEC_PROD offset", PCP_DEC_RING + PCP_RING_PROD, 0x04C},
      {"DEC_CONS offset", PCP_DEC_RING + PCP_RING_CONS, 0x050},
      {"ENC_BASE_LO offset", PCP_ENC_RING + PCP_RING_BASE_LO, 0x060},
      {"ENC_CONS offset", PCP_ENC_RING + PCP_RING_CONS, 0x070},
      {"CPL_BASE_LO offset", PCP_CPL_RING + PCP_RING_BASE_LO, 0x080},
      {"CPL_PROD offset", PCP_CPL_RING + PCP_RING_PROD, 0x08C},
      {"CPL_CONS offset", PCP_CPL_RING + PCP_RING_CONS, 0x090},
      {"ID value", PCP_ID_VALUE, 0x50435031},
      {"VERSION value", PCP_VERSION_VALUE, 0x00010002},
      {"CAP list bit", PCP_CAP_LIST_EN, 1u << 16},
      {"CAP largest list size field", PCP_CAP_L_MAX_LOG2_MASK, 0xFu << 12},
      {"largest list size", PCP_LIST_SIZE_MAX, 32},
      {"CAP combine bit", PCP_CAP_COMBINE_EN, 1u << 17},
      {"CAP Chase bit", PCP_CAP_CHASE_EN, 1u << 18},
      {"CTRL bits", PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN << 4 | PCP_CTRL_CPL_EN << 8 | PCP_CTRL_STOP << 12,
       0x1 | 0x2 << 4 | 0x4 << 8 | 0x10 << 12},
      {"CMD bits", PCP_CMD_PROFILE_FLUSH, 1},
      {"STATUS bits", PCP_STATUS_IDLE | PCP_STATUS_DEC_HALT << 4 | PCP_STATUS_ENC_HALT << 8 | PCP_STATUS_CPL_HALT << 12,
       0x1 | 0x2 << 4 | 0x4 << 8 | 0x8 << 12},
      {"IRQ bits", PCP_IRQ_CPL | PCP_IRQ_DEC_RING_ERR << 4 | PCP_IRQ_ENC_RING_ERR << 8 | PCP_IRQ_CPL_RING_ERR << 12,
       0x1 | 0x2 << 4 | 0x4 << 8 | 0x8 << 12},
      {"descriptor bytes", PCP_DESC_BYTES, 64},
      {"descriptor TAG", PCP_DESC_TAG, 0x00},
      {"descriptor N_LOG2", PCP_DESC_N_LOG2, 0x04},
      {"descriptor LIST_SIZE", PCP_DESC_LIST_SIZE, 0x05},
      {"descriptor FLAGS", PCP_DESC_FLAGS, 0x06},
      {"descriptor K", PCP_DESC_K, 0x08},
      {"descriptor E", PCP_DESC_E, 0x0A},
      {"descriptor CRC_LEN", PCP_DESC_CRC_LEN, 0x0C},
      {"descriptor PROFILE_ID", PCP_DESC_PROFILE_ID, 0x0E},
      {"descriptor CRC_POLY", PCP_DESC_CRC_POLY, 0x10},
      {"descriptor CRC_INIT", PCP_DESC_CRC_INIT, 0x14},
      {"descriptor MASK_ADDR", PCP_DESC_MASK_ADDR, 0x18},
      {"descriptor IN_ADDR", PCP_DESC_IN_ADDR, 0x20},
      {"descriptor OUT_ADDR", PCP_DESC_OUT_ADDR, 0x28},
      {"descriptor COMB_ADDR", PCP_DESC_COMB_ADDR, 0x30},
      {"flags", PCP_FLAG_ADAPTIVE | PCP_FLAG_OUT_CODEWORD << 1 | PCP_FLAG_COMBINE << 2 | PCP_FLAG_PUNCTURE << 3 |
                    PCP_FLAG_IN_SG << 4 | PCP_FLAG_OUT_SG << 5 | PCP_FLAG_COMB_SG << 6,
       0x1 | 0x2 << 1 | 0x4 << 2 | 0x8 << 3 | 0x10 << 4 | 0x20 << 5 | 0x40 << 6},
      {"CHASE_T field", PCP_FLAG_CHASE_T_MASK | PCP_FLAG_CHASE_T_SHIFT << 16, 0x0380 | 7 << 16},
      {"CHASE_P field", PCP_FLAG_CHASE_P_MASK | PCP_FLAG_CHASE_P_SHIFT << 16, 0xFC00 | 10 << 16},
      {"decode flags", PCP_FLAGS_DEC_VALID, 0xFFFF},
      {"encode flags", PCP_FLAGS_ENC_VALID, 0x38},
      {"record bytes", PCP_CPL_BYTES, 32},
      {"record STATUS", PCP_CPL_STATUS, 0x04},
      {"record TYPE", PCP_CPL_TYPE, 0x05},
      {"record FLAGS", PCP_CPL_FLAGS, 0x06},
      {"record LIST_USED", PCP_CPL_LIST_USED, 0x07},
      {"record ATTEMPTS", PCP_CPL_ATTEMPTS, 0x08},
      {"record CHASE", PCP_CPL_CHASE, 0x09},
      {"CHASE bits", PCP_CPL_CHASE_RAN | PCP_CPL_CHASE_PASSED | PCP_CPL_CHASE_PATTERN_MASK << 8,
       0x80 | 0x40 | 0x3F << 8},
      {"largest T", PCP_CHASE_T_MAX, 6},
      {"most attempts", PCP_ATTEMPTS_MAX, 66},
      {"record RING_INDEX", PCP_CPL_RING_INDEX, 0x0A},
      {"record CYCLES", PCP_CPL_CYCLES, 0x0C},
      {"record SELECT_CYCLES", PCP_CPL_SELECT_CYCLES, 0x10},
      {"statuses", PCP_ST_OK | PCP_ST_INVALID << 4 | PCP_ST_UNSUPPORTED << 8 | PCP_ST_DMA_ERROR << 12 |
                       PCP_ST_SG_ERROR << 16 | PCP_ST_ABORTED << 20,
       0x543210},
      {"scatter entry", PCP_SG_BYTES | PCP_SG_LEN << 8 | PCP_SG_FLAGS << 16 | PCP_SG_LAST << 24,
       16 | 8 << 8 | 12 << 16 | 1 << 24},
  };
  for (auto& p : pairs) check(p.header == p.doc, "register header %s is 0x%x, specification 0x%x", p.name, p.header, p.doc);

  Descriptor d;
  d.tag = 0x11223344;
  d.n_log2 = 10;
  d.list_size = 4;
  d.flags = uint16_t(0x2A | chase_flags(5, 27));
  d.k = 0x1234;
  d.e = 0x2345;
  d.crc_len = 16;
  d.profile_id = 0xBEEF;
  d.crc_poly = 0x1021;
  d.crc_init = 0xFFFF;
  d.mask_addr = 0x0102030405060708ULL;
  d.in_addr = 0x1112131415161718ULL;
  d.out_addr = 0x2122232425262728ULL;
  d.comb_addr = 0x3132333435363738ULL;
  auto mine = desc_image(d);
  auto model = pack_descriptor(d);
  check(std::equal(mine.begin(), mine.end(), model.begin()), "descriptor image differs from the reference model's");

  Completion c;
  c.tag = 0xCAFEF00D;
  c.status = 3;
  c.type = 1;
  c.flags = 1;
  c.list_used = 8;
  c.attempts = 66;
  c.chase = 0xE5;
  c.ring_index = 0xFFFE;
  c.cycles = 0x89ABCDEF;
  c.select_cycles = 0x01234567;
  auto img = pack_completion(c);
  CplRecord r = record_from_image(img.data());
  check(r.c.tag == c.tag && r.c.status == c.status && r.c.type == c.type && r.c.flags == c.flags &&
            r.c.list_used == c.list_used && r.c.attempts == c.attempts && r.c.chase == c.chase &&
            r.c.ring_index == c.ring_index && r.c.cycles == c.cycles && r.c.select_cycles == c.select_cycles &&
            r.reserved_zero,
        "record image differs from the reference model's");
}

// reset value of every register
PCP_TEST(reset_values) {
  Env env;
  env.power_on();
  check_all(env, reset_shadow(), "after reset");
  check(!env.top()->irq_o, "irq_o high after reset");
}

// RW read back, RO ignore writes, WO read zero, W1C with nothing set
PCP_TEST(access_types) {
  Env env;
  env.power_on();
  auto shadow = reset_shadow();

  // CTRL while both producer indices equal the consumers, so nothing is fetched
  for (uint32_t v : {0xFFFFFFFFu, 0x00000017u, 0x00000001u, 0x00000010u, 0xFFFFFFE8u, 0u}) {
    env.wr(PCP_CTRL, v);
    shadow[PCP_CTRL] = v & 0x37;
    PCP_CHECK_EQ(env.rd(PCP_CTRL), shadow[PCP_CTRL], "CTRL read back");
  }

  for (int round = 0; round < 6; round++) {
    for (auto& r : reg_table()) {
      if (r.offset == PCP_CTRL || r.offset == PCP_CMD || r.offset == PCP_DEC_ABORT || r.offset == PCP_ENC_ABORT)
        continue;
      uint32_t v = uint32_t(env.rng());
      if (round == 0) v = 0xFFFFFFFF;
      if (round == 1) v = 0;
      if (is_size_reg(r.offset) && round >= 2) v = round == 2 ? 15 : round == 3 ? 16 : uint32_t(env.rng() % 40);
      env.wr(r.offset, v);
      if (r.access == RW) shadow[r.offset] = stored(r, v);
      uint32_t expect = r.access == RW ? shadow[r.offset] : r.access == RO ? r.reset : 0;
      uint32_t seen = env.rd(r.offset);
      check(seen == expect, "%s (0x%03x) written 0x%08x reads 0x%08x, expected 0x%08x", r.name, r.offset, v, seen,
            expect);
    }
  }

  // write-only registers, with nothing in flight to abort or flush
  for (uint32_t off : {PCP_CMD, PCP_DEC_ABORT, PCP_ENC_ABORT}) {
    env.wr(off, 0xFFFFFFFF);
    PCP_CHECK_EQ(env.rd(off), 0, find_reg(off)->name);
  }
  check_all(env, shadow, "after the access sweep");
}

// base and size writes are ignored while the ring is enabled
PCP_TEST(ring_config_locked) {
  Env env;
  env.power_on();
  auto shadow = reset_shadow();
  for (uint32_t ring : {PCP_DEC_RING, PCP_ENC_RING, PCP_CPL_RING}) {
    env.wr(ring + PCP_RING_BASE_LO, 0x12345680);
    env.wr(ring + PCP_RING_BASE_HI, 0x9);
    env.wr(ring + PCP_RING_SIZE_LOG2, 3);
    shadow[ring + PCP_RING_BASE_LO] = 0x12345680 & find_reg(ring)->mask;
    shadow[ring + PCP_RING_BASE_HI] = 0x9;
    shadow[ring + PCP_RING_SIZE_LOG2] = 3;
  }
  env.wr(PCP_CTRL, 0x7);
  shadow[PCP_CTRL] = 0x7;
  for (uint32_t ring : {PCP_DEC_RING, PCP_ENC_RING, PCP_CPL_RING}) {
    env.wr(ring + PCP_RING_BASE_LO, 0xFFFFFFFF);
    env.wr(ring + PCP_RING_BASE_HI, 0xFFFFFFFF);
    env.wr(ring + PCP_RING_SIZE_LOG2, 7);
  }
  check_all(env, shadow, "after base and size writes with the rings enabled");

  // one ring enabled at a time
  for (uint32_t bit : {PCP_CTRL_DEC_EN, PCP_CTRL_ENC_EN, PCP_CTRL_CPL_EN}) {
    env.wr(PCP_CTRL, bit);
    shadow[PCP_CTRL] = bit;
    for (uint32_t ring : {PCP_DEC_RING, PCP_ENC_RING, PCP_CPL_RING}) {
      uint32_t own = ring == PCP_DEC_RING ? PCP_CTRL_DEC_EN : ring == PCP_ENC_RING ? PCP_CTRL_ENC_EN : PCP_CTRL_CPL_EN;
      uint32_t v = uint32_t(env.rng());
      env.wr(ring + PCP_RING_BASE_LO, v);
      env.wr(ring + PCP_RING_SIZE_LOG2, v >> 28);
      if (own != bit) {
        shadow[ring + PCP_RING_BASE_LO] = v & find_reg(ring)->mask;
        shadow[ring + PCP_RING_SIZE_LOG2] = v >> 28 > 15 ? 15 : v >> 28;
      }
    }
    check_all(env, shadow, bit == 1 ? "DEC_EN alone" : bit == 2 ? "ENC_EN alone" : "CPL_EN alone");
  }
}

// byte strobes on every read-write register
PCP_TEST(byte_strobes) {
  Env env;
  env.power_on();
  auto shadow = reset_shadow();
  for (auto& r : reg_table()) {
    if (r.access != RW || r.offset == PCP_CTRL) continue;
    for (int i = 0; i < 24; i++) {
      uint32_t v = uint32_t(env.rng());
      unsigned strb = i < 16 ? unsigned(i) : unsigned(env.rng() % 16);
      if (is_size_reg(r.offset) && i % 2) v = uint32_t(env.rng() % 24) << (8 * (env.rng() % 4));
      env.wr(r.offset, v, strb);
      uint32_t before = shadow[r.offset];
      shadow[r.offset] = stored(r, merge(before, v, strb));
      uint32_t seen = env.rd(r.offset);
      check(seen == shadow[r.offset], "%s: 0x%08x written with strobes %x over 0x%08x reads 0x%08x, expected 0x%08x",
            r.name, v, strb, before, seen, shadow[r.offset]);
    }
  }

  // CTRL with producers equal to consumers
  env.wr(PCP_DEC_RING + PCP_RING_PROD, 0);
  env.wr(PCP_ENC_RING + PCP_RING_PROD, 0);
  shadow[PCP_DEC_RING + PCP_RING_PROD] = 0;
  shadow[PCP_ENC_RING + PCP_RING_PROD] = 0;
  for (unsigned strb = 0; strb < 16; strb++) {
    uint32_t v = uint32_t(env.rng());
    env.wr(PCP_CTRL, v, strb);
    shadow[PCP_CTRL] = merge(shadow[PCP_CTRL], v, strb) & 0x37;
    PCP_CHECK_EQ(env.rd(PCP_CTRL), shadow[PCP_CTRL], "CTRL after a strobed write");
  }
  env.wr(PCP_CTRL, 0);
  shadow[PCP_CTRL] = 0;
  check_all(env, shadow, "after the strobe sweep");
}

// every offset without a register reads zero and ignores writes
PCP_TEST(unmapped_offsets) {
  Env env;
  env.power_on();
  env.axil.max_delay = 1;
  auto shadow = reset_shadow();
  for (auto& r : reg_table())
    if (r.access == RW && r.offset != PCP_CTRL && !is_size_reg(r.offset)) {
      uint32_t v = uint32_t(env.rng());
      env.wr(r.offset, v);
      shadow[r.offset] = stored(r, v);
    }
  for (uint32_t off = 0; off < 0x1000; off += 4) {
    if (find_reg(off)) continue;
    uint32_t seen = env.rd(off);
    check(seen == 0, "unmapped offset 0x%03x reads 0x%08x", off, seen);
    env.wr(off, off == 0x0C ? 0xFFFFFFFF : uint32_t(env.rng()));
  }
  check_all(env, shadow, "after writes to unmapped offsets");
}

namespace {

// runs a few jobs that need no decoder, leaving the block busy unless told to wait
void some_traffic(Env& env, unsigned jobs) {
  for (unsigned i = 0; i < jobs; i++) env.put_invalid(i % 2 == 0, 0x7000 + i);
  env.doorbell(true);
  env.doorbell(false);
}

}  // namespace

// an access in the first cycle after each kind of reset
PCP_TEST(first_access_after_reset) {
  Env env(AxiMemConfig::stress());

  // power-on reset, read
  enter_release(env, true, 5);
  first_access(env, false, PCP_ID, 0, "read after power-on reset");
  PCP_CHECK_EQ(env.axil.read_data(), 0x50435031, "ID in the first read after power-on reset");

  // power-on reset again, write then read back
  enter_release(env, true, 3);
  first_access(env, true, PCP_IRQ_ENABLE, 0x5, "write after reset");
  PCP_CHECK_EQ(env.rd(PCP_IRQ_ENABLE), 0x5, "IRQ_ENABLE written in the first cycle");

  // block alone, from idle after STOP
  env.power_on();
  env.start(3, 3, 4);
  env.wr(PCP_IRQ_ENABLE, 0xF);
  some_traffic(env, 6);
  env.collect(6);
  env.wr(PCP_CTRL, 0x17);
  env.wait_idle();
  enter_release(env, false, 2);
  first_access(env, false, PCP_IRQ_ENABLE, 0, "read after a reset of the block alone");
  PCP_CHECK_EQ(env.axil.read_data(), 0, "IRQ_ENABLE in the first read after a reset of the block alone");
  PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after a reset of the block alone");
  PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_CONS), 0, "DEC_CONS after a reset of the block alone");
  PCP_CHECK_EQ(env.rd(PCP_CPL_RING + PCP_RING_PROD), 0, "CPL_PROD after a reset of the block alone");

  // block and memory together, in mid-traffic
  env.dec_expect.clear();
  env.enc_expect.clear();
  env.start(3, 3, 4);
  env.wr(PCP_CTRL, 0x7);
  some_traffic(env, 8);
  env.tb.step(30 + env.rng() % 60);
  enter_release(env, true, 1);
  first_access(env, true, PCP_DEC_RING + PCP_RING_BASE_LO, 0x40, "write after a reset in mid-traffic");
  PCP_CHECK_EQ(env.rd(PCP_DEC_RING + PCP_RING_BASE_LO), 0x40, "DEC_BASE_LO written in the first cycle");
  PCP_CHECK_EQ(env.rd(PCP_STATUS), 0x1, "STATUS after a reset in mid-traffic");

  enter_release(env, true, 1);
  env.mem.clear_log();
  first_access(env, false, PCP_CPL_RING + PCP_RING_PROD, 0, "read after a second reset");
  PCP_CHECK_EQ(env.axil.read_data(), 0, "CPL_PROD in the first read after reset");
  env.tb.step(50);
  check(env.mem.log().empty(), "%zu bursts issued after reset with the rings disabled", env.mem.log().size());
}
