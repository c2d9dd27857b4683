#include "top_env.h"

using namespace pcp;

namespace {

constexpr uint32_t kCtrlBits = 0x37;

}  // namespace

// PACK_EN resets to zero, reads back and takes its byte strobe; CAP shows no packed job kind
PCP_TEST(pack_en_regs) {
  PCP_CHECK_EQ(PCP_CTRL_PACK_EN, 1u << 5, "register header PACK_EN");
  PCP_CHECK_EQ(PCP_CAP_PACK_DEC_EN | PCP_CAP_PACK_ENC_EN, 3u << 19, "register header CAP packed bits");
  PCP_CHECK_EQ(PCP_DESC_FRAMES, 0x0D, "register header descriptor FRAMES");
  PCP_CHECK_EQ(PCP_CPL_CRC_PASS, 0x14, "register header record CRC_PASS");
  PCP_CHECK_EQ(PCP_FRAMES_MAX, uint32_t(FRAMES_MAX), "register header most frames");

  Env env;
  env.power_on();
  PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after reset");

  // CAP bit 19 set in the builds with list decoding, bit 20 clear in every build of this release,
  // and every other field as before
  const uint32_t cap = env.rd(PCP_CAP);
  PCP_CHECK_EQ(cap & (PCP_CAP_PACK_DEC_EN | PCP_CAP_PACK_ENC_EN), build().list_en ? PCP_CAP_PACK_DEC_EN : 0u,
               "CAP packed decode and encode bits");
  PCP_CHECK_EQ(cap, cap_expected(), "CAP");
  check(pack_decode_accepted(build()) == build().list_en && !pack_encode_accepted(build()),
        "the build description of packed jobs");
  env.wr(PCP_CAP, 0xFFFFFFFF);
  PCP_CHECK_EQ(env.rd(PCP_CAP), cap, "CAP after a write");
  PCP_CHECK_EQ(env.rd(PCP_VERSION), 0x00010002, "VERSION");

  // PACK_EN alone, beside the other bits, and under each strobe
  uint32_t shadow = 0;
  const uint32_t values[] = {PCP_CTRL_PACK_EN, PCP_CTRL_PACK_EN | PCP_CTRL_STOP, 0xFFFFFFFFu, 0u,
                             PCP_CTRL_PACK_EN | 0xFFFFFF00u, 0xFFFFFFDFu, PCP_CTRL_PACK_EN};
  for (uint32_t value : values) {
    env.wr(PCP_CTRL, value);
    shadow = value & kCtrlBits;
    PCP_CHECK_EQ(env.rd(PCP_CTRL), shadow, "CTRL read back");
  }
  for (unsigned strb = 0; strb < 16; ++strb) {
    const uint32_t value = (strb & 1) ? (shadow ^ PCP_CTRL_PACK_EN) : uint32_t(env.rng()) | PCP_CTRL_PACK_EN;
    env.wr(PCP_CTRL, value, strb);
    if (strb & 1) shadow = (shadow & ~0xFFu) | (value & 0xFF & kCtrlBits);
    PCP_CHECK_EQ(env.rd(PCP_CTRL), shadow, "CTRL after a strobed write");
  }

  // reset clears PACK_EN
  env.wr(PCP_CTRL, PCP_CTRL_PACK_EN);
  PCP_CHECK_EQ(env.rd(PCP_CTRL), PCP_CTRL_PACK_EN, "CTRL with PACK_EN before reset");
  env.power_on();
  PCP_CHECK_EQ(env.rd(PCP_CTRL), 0, "CTRL after a second reset");
  PCP_CHECK_EQ(env.rd(PCP_CAP), cap, "CAP after a second reset");
}

// with PACK_EN set the rings fetch and run as before, and a job of FRAMES 1 completes with this
// build's status; a decode of two frames is left to the packed decode tests where the build
// accepts it
PCP_TEST(pack_en_jobs) {
  Env env;
  env.power_on();
  env.start(3, 3, 4, 0x7 | PCP_CTRL_PACK_EN);
  PCP_CHECK_EQ(env.rd(PCP_CTRL), 0x7 | PCP_CTRL_PACK_EN, "CTRL with the rings and PACK_EN");
  const Code code = make_code(6, 32, 64, 0, 7);
  env.put_job(true, code, 0x51);
  env.put_job(false, code, 0x52);
  Descriptor two = code.desc;
  two.tag = 0x53;
  two.frames = 1;
  Expect e;
  e.record.status = validate(two, true, build(), true);
  PCP_CHECK_EQ(e.record.status, pack_decode_accepted(build()) ? ST_OK : ST_UNSUPPORTED,
               "model status of a decode of two frames");
  if (!pack_decode_accepted(build())) {
    const uint16_t index = env.put(true, two, e);
    env.mem.wr8(env.entry_addr(env.dec, index, kDescBytes) + PCP_DESC_FRAMES, 1);
  }
  Expect encode_expect;
  encode_expect.record.status = validate(two, false, build(), true);
  PCP_CHECK_EQ(encode_expect.record.status, ST_UNSUPPORTED, "model status of an encode of two frames");
  two.tag = 0x54;
  const uint16_t encode_index = env.put(false, two, encode_expect);
  env.mem.wr8(env.entry_addr(env.enc, encode_index, kDescBytes) + PCP_DESC_FRAMES, 1);
  env.doorbell(true);
  env.doorbell(false);
  env.collect(pack_decode_accepted(build()) ? 3 : 4);
  for (const CplRecord& r : env.records)
    check(r.c.crc_pass == 0, "record tag %x: CRC_PASS %08x", r.c.tag, r.c.crc_pass);
}
