#ifndef PCP_MODEL_H
#define PCP_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

namespace pcp {

// node records of a compiled profile
enum Record : uint8_t {
  REC_INTERNAL = 0,
  REC_RATE0 = 1,
  REC_RATE1 = 2,
  REC_REP = 3,
  REC_SPC = 4,
  REC_REPSPC = 5,
  REC_LEAF_IF = 6
};

// completion status codes
enum Status : uint8_t {
  ST_OK = 0,
  ST_INVALID = 1,
  ST_UNSUPPORTED = 2,
  ST_DMA_ERROR = 3,
  ST_SG_ERROR = 4,
  ST_ABORTED = 5
};

enum Flag : uint16_t {
  FLAG_ADAPTIVE = 1u << 0,
  FLAG_OUT_CODEWORD = 1u << 1,
  FLAG_COMBINE = 1u << 2,
  FLAG_PUNCTURE = 1u << 3,
  FLAG_IN_SG = 1u << 4,
  FLAG_OUT_SG = 1u << 5,
  FLAG_COMB_SG = 1u << 6
};

// completion record flags
enum RecordFlag : uint8_t {
  CPL_CRC_OK = 1u << 0,
  CPL_COMB_UNDEFINED = 1u << 1,
  CPL_COMB_WRITTEN = 1u << 2
};

constexpr uint16_t FLAGS_DEC_VALID = 0xFFFF;
constexpr uint16_t FLAGS_ENC_VALID = 0x0038;

// chase fields of the descriptor flags and the record byte 0x09
constexpr int CHASE_T_SHIFT = 7;
constexpr uint16_t CHASE_T_MASK = 0x7;
constexpr int CHASE_P_SHIFT = 10;
constexpr uint16_t CHASE_P_MASK = 0x3F;
constexpr int CHASE_T_MAX = 6;
constexpr int CHASE_MAGNITUDE = 31;
constexpr int ATTEMPTS_MAX = 66;
constexpr uint8_t CPL_CHASE_RAN = 1u << 7;
constexpr uint8_t CPL_CHASE_PASSED = 1u << 6;
constexpr uint8_t CPL_CHASE_PATTERN_MASK = 0x3F;

// packed jobs: descriptor byte 0x0D holds F - 1 while CTRL.PACK_EN is set
constexpr int FRAMES_MAX = 32;
constexpr int PACK_N_MAX = 4096;

// code conventions
std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u);
std::vector<int> info_positions(const std::vector<uint8_t>& frozen);

// profile compiler
int classify(const std::vector<uint8_t>& frozen, size_t start, size_t length);
std::vector<uint8_t> compile_profile(const std::vector<uint8_t>& frozen);
std::vector<uint64_t> pack_records(const std::vector<uint8_t>& records);

// fixed point
int sat_channel(int value);
int sat_alpha(int value);
int f_min_sum(int a, int b);
int g_sum(int a, int b, int beta);

std::vector<int8_t> front_end(const std::vector<int8_t>& input, int n, int e, bool puncture);
std::vector<int8_t> combine(const std::vector<int8_t>& channel, const std::vector<int8_t>& stored);

// chase post-processing; n is log2 N as in front_end, and channel holds the N entries of the channel buffer
std::vector<int> chase_rank(const std::vector<int8_t>& channel, int n, int e, bool puncture, int t);
std::vector<int8_t> chase_apply(const std::vector<int8_t>& channel, const std::vector<int>& ranked, int j);

// decoding at L = 1 on the compiled schedule
std::vector<uint8_t> decode_l1(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n);
uint64_t bound_l1(const std::vector<uint8_t>& records, int n, int lanes);

// F frames of one schedule at L = 1; at F = 1 it equals bound_l1
uint64_t bound_packed(const std::vector<uint8_t>& records, int n, int lanes, int frames);

// list steps shared by the list decoder and the list manager testbench
constexpr uint32_t METRIC_MAX = 65535;
constexpr int RES_LAT = 12;
constexpr int CAND_CYCLES = 4;
constexpr int LIST_MAX = 32;

// a candidate step takes CAND_CYCLES at L up to 8 and 6 cycles at 16 and 32, where each list
// phase also ends with a row copy of 4 cycles
bool list_size_ok(int list_size);
int cand_cycles(int list_size);
int copy_cycles(int list_size);
int list_phase_cycles(int kind, int length, int list_size);

uint32_t metric_add(uint32_t metric, uint64_t penalty);
int list_steps(int kind, int length, int list_size);
uint32_t spc_step_penalty(int magnitude, int weakest, bool weakest_flipped);
std::vector<int> weakest_positions(const std::vector<int>& alpha, size_t count);
std::vector<int> list_survivors(const std::vector<uint32_t>& metric0, const std::vector<uint32_t>& metric1,
                                int list_size);
std::vector<int> rank_paths(const std::vector<uint32_t>& metrics);

// decoding at L = 2 to 32
struct ListResult {
  std::vector<std::vector<uint8_t>> codewords;
  std::vector<uint32_t> metrics;
  int paths = 0;
};

ListResult decode_list(const std::vector<int8_t>& channel, const std::vector<uint8_t>& records, int n, int list_size);
uint64_t bound_list(const std::vector<uint8_t>& records, int n, int lanes, int list_size);

// crc and encoder
uint32_t crc(const std::vector<uint8_t>& bits, int len, uint32_t poly, uint32_t init);
std::vector<uint8_t> attach_crc(const std::vector<uint8_t>& payload, int crc_len, uint32_t poly, uint32_t init);
std::vector<uint8_t> encode_codeword(const std::vector<uint8_t>& info, const std::vector<uint8_t>& frozen);
std::vector<uint8_t> rate_match(const std::vector<uint8_t>& codeword, int e, bool puncture);
std::vector<uint8_t> encode(const std::vector<uint8_t>& payload, const std::vector<uint8_t>& frozen, int crc_len,
                            uint32_t poly, uint32_t init, int e, bool puncture);

// construction
std::vector<double> bhattacharyya_log(int n, double design_snr_db, double rate);
std::vector<uint8_t> frozen_bhattacharyya(int n, int k, double design_snr_db);

// bit streams, packed lsb first
std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits);
std::vector<uint8_t> unpack_bits(const std::vector<uint8_t>& bytes, size_t count);

// seeded generators
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  uint32_t below(uint32_t bound);
  double uniform();
  double gaussian();

 private:
  uint64_t state_;
  bool have_spare_ = false;
  double spare_ = 0.0;
};

std::vector<double> bpsk_awgn(const std::vector<uint8_t>& bits, double ebn0_db, double rate, Rng& rng);
std::vector<int8_t> quantize(const std::vector<double>& received, double scale);
std::vector<int8_t> noiseless_llrs(const std::vector<uint8_t>& bits, int magnitude);

// descriptors and completion records
struct Descriptor {
  uint32_t tag = 0;
  uint8_t n_log2 = 0;
  uint8_t list_size = 1;
  uint16_t flags = 0;
  uint16_t k = 0;
  uint16_t e = 0;
  uint8_t crc_len = 0;
  uint16_t profile_id = 0;
  uint32_t crc_poly = 0;
  uint32_t crc_init = 0;
  uint64_t mask_addr = 0;
  uint64_t in_addr = 0;
  uint64_t out_addr = 0;
  uint64_t comb_addr = 0;
  uint8_t frames = 0;
};

// T of 0 to 7 and P of 1 to 64 as the flags encode them
int chase_t(const Descriptor& desc);
int chase_p(const Descriptor& desc);
uint16_t chase_flags(int t, int p);

std::vector<uint8_t> pack_descriptor(const Descriptor& desc);
Descriptor unpack_descriptor(const std::vector<uint8_t>& bytes);

struct Completion {
  uint32_t tag = 0;
  uint8_t status = 0;
  uint8_t type = 0;
  uint8_t flags = 0;
  uint8_t list_used = 0;
  uint8_t attempts = 0;
  uint8_t chase = 0;
  uint16_t ring_index = 0;
  uint32_t cycles = 0;
  uint32_t select_cycles = 0;
  uint32_t crc_pass = 0;
  bool reserved_zero = true;
};

std::vector<uint8_t> pack_completion(const Completion& record);
Completion unpack_completion(const std::vector<uint8_t>& bytes);

// the build's parameters; packed encode is not built in any configuration yet
struct Build {
  int lanes = 64;
  int n_max_log2 = 15;
  bool list_en = true;
  bool combine_en = true;
  bool pack_decode_en = true;
  bool pack_encode_en = false;
};

// CAP bits 19 and 20; packed decode needs list decoding's path slots
bool pack_decode_accepted(const Build& build);
bool pack_encode_accepted(const Build& build);

// F of a job: FRAMES + 1 while PACK_EN is set, otherwise 1 whatever byte 0x0D holds
int frame_count(const Descriptor& desc, bool pack_en);

uint8_t validate(const Descriptor& desc, bool decode, const Build& build, bool pack_en = false);
int mask_weight(const std::vector<uint8_t>& frozen);

// buffer lengths in bytes, each frame of a packed job starting on a byte
size_t mask_bytes(const Descriptor& desc);
size_t decode_in_bytes(const Descriptor& desc, int frames = 1);
size_t decode_out_bytes(const Descriptor& desc, int frames = 1);
size_t encode_in_bytes(const Descriptor& desc, int frames = 1);
size_t encode_out_bytes(const Descriptor& desc, int frames = 1);

struct DecodeJob {
  Completion record;
  bool modelled = true;
  bool reads_mask = false;
  bool reads_input = false;
  bool writes_output = false;
  bool writes_comb = false;
  std::vector<uint8_t> output;
  std::vector<int8_t> comb_after;
  // the codeword estimates of every frame, one after the other
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> records;
  uint64_t bound = 0;
  std::vector<uint64_t> attempt_bounds;
  int passing_pattern = -1;
};

struct EncodeJob {
  Completion record;
  bool reads_mask = false;
  bool reads_payload = false;
  bool output_defined = false;
  std::vector<uint8_t> output;
  std::vector<uint8_t> codeword;
};

DecodeJob decode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& input, const std::vector<uint8_t>& comb, const Build& build,
                     bool pack_en = false);
EncodeJob encode_job(const Descriptor& desc, uint16_t ring_index, const std::vector<uint8_t>& mask,
                     const std::vector<uint8_t>& payload, const Build& build, bool pack_en = false);

// how far a combining job's write-back of its sums had come when the job ended
enum class WriteBack : uint8_t { not_started, failed, completed };

// record of a job that ends with a status other than OK; the decode attempts count only when
// they ran before the failure, and of the chase byte only RAN is kept
Completion failed_record(const Completion& ok, uint8_t status, WriteBack write_back, bool decoded);

// completion ring: the responses of the record writes in flight, in write order
struct CplResponses {
  uint16_t prod = 0;
  unsigned counted = 0;
  bool failed = false;
  bool halt = false;
};

CplResponses count_responses(uint16_t prod, const std::vector<uint8_t>& responses, bool cpl_en);

// coalescing: the CPL cause at the end of a cycle
struct CoalesceState {
  unsigned waiting = 0;
  uint64_t oldest_cycle = 0;
};

bool cpl_cause(const CoalesceState& state, unsigned counted_now, uint64_t cycle, uint16_t count, uint32_t timeout,
               uint16_t prod, uint16_t cons, unsigned ring_size);

std::string status_name(uint8_t status);

}  // namespace pcp

#endif
