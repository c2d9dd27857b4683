#include <functional>
#include <memory>

#include "data_env.h"

using namespace pcp;

namespace pcp {

// cycles from the response that fails a transfer to the last cycle in which one of its bursts or
// list entry reads is first presented at the master port, as the interface specification gives it
constexpr uint64_t kStopCycles = 2;

// the ID that the list entry reads of every client share
constexpr unsigned kEntryReadId = 7;

// Watches a transfer that fails at the first non-OKAY response on its ID, or to an entry of its
// list, and returns the closing check. Its bursts lie in its pieces on its ID, and its entry
// reads in [list_lo, list_hi) on the list ID. An address first presented beyond the bound is
// accepted only on a channel that had held an address back and had one valid in every cycle since,
// and only right behind the address valid at the bound.
std::function<void()> watch_stop(DataEnv& env, bool write, unsigned id, const std::vector<std::pair<uint64_t, size_t>>& data,
                                 uint64_t list_lo, uint64_t list_hi, const std::string& what) {
  struct State {
    std::deque<uint64_t> entries;
    uint64_t failed = UINT64_MAX;
    bool pending[2] = {false, false}, backed[2] = {false, false}, held[2] = {false, false};
    uint64_t behind[2] = {UINT64_MAX, UINT64_MAX};
    unsigned after = 0, at_bound = 0, late = 0;
    uint64_t first_late = 0;
  };
  auto state = std::make_shared<State>();
  env.tb.on_before_edge([&env, state, write, id, data, list_lo, list_hi] {
    State& s = *state;
    Top* t = env.top();
    const uint64_t now = env.tb.cycle();
    const bool r_fire = t->m_axi_rvalid_i && t->m_axi_rready_o;
    uint64_t entry = UINT64_MAX;
    if (r_fire && t->m_axi_rid_i == kEntryReadId && !s.entries.empty()) {
      entry = s.entries.front();
      s.entries.pop_front();
    }
    if (s.failed == UINT64_MAX) {
      const bool on_data = write ? t->m_axi_bvalid_i && t->m_axi_bready_o && t->m_axi_bid_i == id &&
                                       t->m_axi_bresp_i != RESP_OKAY
                                 : r_fire && t->m_axi_rid_i == id && t->m_axi_rresp_i != RESP_OKAY;
      const bool on_list = entry >= list_lo && entry < list_hi && t->m_axi_rresp_i != RESP_OKAY;
      if (on_data || on_list) s.failed = now;
    }

    const bool valid[2] = {bool(t->m_axi_arvalid_o), bool(t->m_axi_awvalid_o)};
    const bool ready[2] = {bool(t->m_axi_arready_i), bool(t->m_axi_awready_i)};
    const unsigned ids[2] = {unsigned(t->m_axi_arid_o), unsigned(t->m_axi_awid_o)};
    const uint64_t lo[2] = {uint64_t(t->m_axi_araddr_o), uint64_t(t->m_axi_awaddr_o)};
    const uint64_t hi[2] = {lo[0] + 16 * (uint64_t(t->m_axi_arlen_o) + 1), lo[1] + 16 * (uint64_t(t->m_axi_awlen_o) + 1)};
    for (unsigned c = 0; c < 2; c++) {
      bool owned = c == 0 && ids[c] == kEntryReadId && lo[c] >= list_lo && lo[c] < list_hi;
      if (ids[c] == id && (c == 1) == write)
        for (auto& piece : data) owned = owned || (lo[c] < piece.first + piece.second && piece.first < hi[c]);
      if (s.failed != UINT64_MAX && valid[c] && !s.pending[c] && owned && now > s.failed) {
        s.after++;
        if (now == s.failed + kStopCycles) s.at_bound++;
        if (now > s.failed + kStopCycles && now != s.behind[c] && s.late++ == 0) s.first_late = now - s.failed;
      }
      if (s.failed != UINT64_MAX && now == s.failed + kStopCycles && valid[c] && s.backed[c]) s.held[c] = true;
      if (s.held[c] && valid[c] && ready[c]) {
        s.behind[c] = now + 1;
        s.held[c] = false;
      }
      s.pending[c] = valid[c] && !ready[c];
      s.backed[c] = valid[c] && (!ready[c] || s.backed[c]);
    }
    if (valid[0] && ready[0] && ids[0] == kEntryReadId) s.entries.push_back(lo[0]);
  });
  return [state, what] {
    const State& s = *state;
    check(s.failed != UINT64_MAX, "%s: no failing response seen", what.c_str());
    check(s.late == 0, "%s: %u addresses of the failed transfer first presented beyond the bound, the first %llu cycles "
          "after the failing response", what.c_str(), s.late, (unsigned long long)s.first_late);
    note("%s: %u addresses after the failing response, %u at the bound", what.c_str(), s.after, s.at_bound);
  };
}

}  // namespace pcp

namespace {

// cycles from the last burst of the failed transfer at the master port to the job's error
constexpr uint64_t kErrorBound = 4 + 8;

// the failing beat lies in the second or third burst of its buffer
constexpr uint64_t kFaultOffset = 272;

constexpr unsigned kRecordId = 0;

enum class Client { encode_mask, encode_payload, decode_mask, llr, combining, input_list };

using Pieces = std::vector<std::pair<uint64_t, size_t>>;

struct Placed {
  uint16_t index = 0;
  uint64_t fault_address = 0;
  uint32_t read_ids = 0;
  // the failing transfer: its ID, its pieces and its list entries
  unsigned data_id = 0;
  Pieces source;
  uint64_t list_lo = 0, list_hi = 0;
  Pieces output;
  Pieces comb;
  std::vector<uint8_t> comb_before;
};

// The failed read beat reaches the client port within 4 cycles of the last burst of its transfer
// in flight ending at the master port, and the error is raised within 8 cycles of that beat, so
// the bound is counted from the edge at which that last burst ends.
struct TransferWatch {
  uint32_t read_ids = 0;
  bool armed = false;
  uint64_t error_edge = UINT64_MAX;
  uint64_t last_end = 0;

  bool drained(DataEnv& env) const {
    if (error_edge == UINT64_MAX) return false;
    Top* top = env.top();
    if (top->m_axi_arvalid_o && (read_ids >> top->m_axi_arid_o & 1)) return false;
    for (unsigned id = 0; id < 16; ++id)
      if ((read_ids >> id & 1) && env.mem.rd_outstanding(int(id)) > 0) return false;
    return true;
  }

  uint64_t reference() const { return std::max(error_edge, last_end); }
};

bool touches(const AxiAccess& access, const Pieces& pieces) {
  const uint64_t lo = access.addr & ~uint64_t(15);
  const uint64_t hi = lo + 16ull * access.beats;
  for (auto& piece : pieces)
    if (lo < piece.first + piece.second && piece.first < hi) return true;
  return false;
}

Placed encode_job_of(DataEnv& env, Client client) {
  const int n = 15, k = 29492, crc_len = 24;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 4.5);
  Descriptor d = code_desc(n, k, 1 << n, crc_len);
  d.tag = env.next_tag++;
  const std::vector<uint8_t> mask = pack_bits(frozen);
  const std::vector<uint8_t> payload = pack_bits(random_bits(size_t(k - crc_len), env.rng));
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  d.in_addr = env.place(payload, payload.size(), false, 1);
  const EncodeJob model = encode_job(d, 0, mask, payload, build());
  check(model.record.status == ST_OK, "the model does not encode the (32768, %d) job", k);

  Placed placed;
  Expect e;
  e.record = failed_record(model.record, ST_DMA_ERROR, WriteBack::not_started, false);
  d.out_addr = env.place({}, model.output.size(), false, 1, &placed.output);
  const bool on_mask = client == Client::encode_mask;
  placed.fault_address = (on_mask ? d.mask_addr : d.in_addr) + kFaultOffset;
  placed.read_ids = 1u << (on_mask ? 4 : 5);
  placed.data_id = on_mask ? 4 : 5;
  placed.source = {on_mask ? std::make_pair(d.mask_addr, mask.size()) : std::make_pair(d.in_addr, payload.size())};
  placed.index = env.put(false, d, e);
  return placed;
}

Placed decode_job_of(DataEnv& env, Client client) {
  const int n = 15, k = 16384;
  const std::vector<uint8_t> frozen = frozen_bhattacharyya(n, k, 2.0);
  const uint16_t flags = client == Client::combining    ? PCP_FLAG_COMBINE
                         : client == Client::input_list ? PCP_FLAG_IN_SG
                                                        : 0;
  Descriptor d = code_desc(n, k, 1 << n, 0, flags);
  d.tag = env.next_tag++;
  d.profile_id = env.profile_for(frozen);
  const std::vector<uint8_t> mask = pack_bits(frozen);
  const std::vector<uint8_t> codeword = encode_codeword(random_bits(size_t(k), env.rng), frozen);
  const std::vector<int8_t> llrs = noiseless(codeword, env.rng, 40);
  const std::vector<uint8_t> input(llrs.begin(), llrs.end());
  Placed placed;
  d.mask_addr = env.place(mask, mask.size(), false, 1);
  Pieces input_pieces;
  d.in_addr = env.place(input, input.size(), client == Client::input_list, 8, &input_pieces);

  std::vector<uint8_t> stored;
  if (client == Client::combining) {
    stored.resize(size_t(1) << n);
    for (auto& byte : stored) byte = uint8_t(int(env.rng() % 41) - 20);
    d.comb_addr = env.place(stored, stored.size(), false, 1, &placed.comb);
    placed.comb_before = stored;
  }
  const DecodeJob model = decode_job(d, 0, mask, input, stored, build());
  check(model.record.status == ST_OK, "the model does not decode the (32768, %d) job", k);

  Expect e;
  e.record = failed_record(model.record, ST_DMA_ERROR, WriteBack::not_started, false);
  d.out_addr = env.place({}, model.output.size(), false, 1, &placed.output);
  switch (client) {
    case Client::decode_mask:
      placed.fault_address = d.mask_addr + kFaultOffset;
      placed.read_ids = 1u << 1;
      placed.data_id = 1;
      placed.source = {{d.mask_addr, mask.size()}};
      break;
    case Client::combining:
      placed.fault_address = d.comb_addr + kFaultOffset;
      placed.read_ids = 1u << 3;
      placed.data_id = 3;
      placed.source = placed.comb;
      break;
    case Client::input_list:
      // the second entry, read as soon as the first has arrived; the LLR bursts belong to the same transfer
      placed.fault_address = d.in_addr + kSgBytes;
      placed.read_ids = 1u << 7 | 1u << 2;
      placed.data_id = 2;
      placed.source = input_pieces;
      placed.list_lo = d.in_addr;
      placed.list_hi = d.in_addr + kSgBytes * input_pieces.size();
      break;
    default:
      placed.fault_address = d.in_addr + kFaultOffset;
      placed.read_ids = 1u << 2;
      placed.data_id = 2;
      placed.source = input_pieces;
  }
  placed.index = env.put(true, d, e);
  return placed;
}

// A long job gets an error response on an early burst of one read client, and its abort is written
// one cycle after the bound has passed. The error must win, and the job behind it must run normally.
void error_then_late_abort(Client client, const char* what) {
  test_state().context = what;
  DataEnv env;
  env.power_on();
  env.start(3, 3, 4);

  TransferWatch watch;
  env.tb.on_before_edge([&] {
    Top* top = env.top();
    if (!watch.armed || !top->m_axi_rvalid_i || !top->m_axi_rready_o || !(watch.read_ids >> top->m_axi_rid_i & 1))
      return;
    if (top->m_axi_rresp_i != RESP_OKAY && watch.error_edge == UINT64_MAX) watch.error_edge = env.tb.cycle();
    if (top->m_axi_rlast_i) watch.last_end = env.tb.cycle();
  });

  // the record waits with CPL_EN clear, so that the abort finds the job in flight
  env.wr(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN);
  const size_t log_start = env.mem.log().size();
  const bool decode = client != Client::encode_mask && client != Client::encode_payload;
  const Placed job = decode ? decode_job_of(env, client) : encode_job_of(env, client);
  const int fault = env.mem.add_error(job.fault_address, 16, RESP_SLVERR, true, false);
  watch.read_ids = job.read_ids;
  watch.armed = true;
  const std::function<void()> check_stop =
      watch_stop(env, false, job.data_id, job.source, job.list_lo, job.list_hi, std::string(what) + ", failed transfer");
  env.doorbell(decode);
  env.tb.wait_until([&] { return watch.drained(env); }, 400000, "the failed transfer to drain");

  // abort one cycle after the bound, with the register port taking the write at once
  const uint64_t reference = watch.reference();
  const uint64_t target = reference + kErrorBound + 1;
  env.tb.wait_until([&] { return env.tb.cycle() + 1 >= target; }, kErrorBound + 2, "the abort cycle");
  env.axil.random_delays = false;
  env.axil.start_write(decode ? PCP_DEC_ABORT : PCP_ENC_ABORT, job.index);
  env.tb.wait_until([&] { return env.axil.write_done(); }, 1000, "the abort write");
  env.axil.random_delays = true;
  const uint64_t taken = std::max(env.axil.aw_cycle(), env.axil.w_cycle());
  check(taken == target, "abort taken %llu cycles after the failed transfer drained, not %llu",
        (unsigned long long)(taken - reference), (unsigned long long)(kErrorBound + 1));
  note("error response at edge %llu, transfer drained at %llu, abort at %llu", (unsigned long long)watch.error_edge,
       (unsigned long long)reference, (unsigned long long)taken);

  env.tb.step(200);
  env.wr(PCP_CTRL, PCP_CTRL_DEC_EN | PCP_CTRL_ENC_EN | PCP_CTRL_CPL_EN);
  env.finish(2000000);
  env.mem.remove_error(fault);

  // no burst of the transfer after it drained, and nothing written into the job's buffers
  unsigned late = 0, writes = 0;
  for (size_t i = log_start; i < env.mem.log().size(); ++i) {
    const AxiAccess& access = env.mem.log()[i];
    if (!access.write && (job.read_ids >> access.id & 1) && access.cycle > reference) ++late;
    if (access.write && access.id != kRecordId && (touches(access, job.output) || touches(access, job.comb))) ++writes;
  }
  PCP_CHECK_EQ(late, 0, "read bursts of the failed transfer's clients after it drained");
  check_stop();
  PCP_CHECK_EQ(writes, 0, "write bursts into the failed job's buffers");
  bool guards = true;
  for (auto& piece : job.output)
    for (size_t i = 0; i < piece.second + 32; ++i) guards = guards && env.mem.rd8(piece.first - 16 + i) == 0xA5;
  check(guards, "the failed job's output buffer was written");
  if (!job.comb.empty())
    check(env.mem.bytes(job.comb[0].first, job.comb[0].second) == job.comb_before,
          "the failed job's combining buffer changed");

  if (decode) {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 512, 2.5);
    decode_frame(env, frozen, code_desc(10, 512, 1024, 8), -1.0, std::string("job behind the failed one"));
  } else {
    const std::vector<uint8_t> frozen = frozen_bhattacharyya(10, 600, 3.0);
    env.encode(frozen, code_desc(10, 600, 1024, 16), random_bits(600 - 16, env.rng), true,
               "job behind the failed one");
  }
  env.finish(2000000);
  test_state().context.clear();
}

}  // namespace

PCP_TEST(error_bound_encode_mask) { error_then_late_abort(Client::encode_mask, "encoder frozen mask read"); }
PCP_TEST(error_bound_encode_payload) { error_then_late_abort(Client::encode_payload, "encoder payload read"); }
PCP_TEST(error_bound_decode_mask) { error_then_late_abort(Client::decode_mask, "decoder frozen mask read"); }
PCP_TEST(error_bound_llr) { error_then_late_abort(Client::llr, "LLR read"); }
PCP_TEST(error_bound_combining) { error_then_late_abort(Client::combining, "combining buffer read"); }
PCP_TEST(error_bound_input_list) { error_then_late_abort(Client::input_list, "LLR scatter-list entry read"); }
