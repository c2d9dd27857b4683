#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <tuple>
#include <vector>

#include "Vpcp_llr_fe_bench.h"
#include "pcp_model.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif
#ifndef PCP_LANES
#define PCP_LANES 64
#endif

namespace {

constexpr int kNMaxLog2 = PCP_N_MAX_LOG2;
constexpr int kNMax = 1 << kNMaxLog2;
constexpr int kLanes = PCP_LANES;
constexpr int kLlrW = 6;
constexpr int kBeat = 16;
constexpr int kFramesMax = 32;
constexpr int kPackedNMaxLog2 = 12;
constexpr int kReadLatency = 2;
constexpr int kTimeout = 200000;

using pcp::get_bits;
using pcp::put_bits;

struct Job {
  int n_log2 = 5;
  int e = 32;
  bool puncture = false;
  int frames = 1;
  int id = 0;
  bool full_rate = false;  // request and beats never wait
  int error_beat = -1;     // beat answered with an error, which ends the stream
  int abort_cycle = -1;    // cycle after the request at which the job is aborted
  std::vector<int8_t> input;
};

struct Outcome {
  bool out = false;
  int status = 0;
  bool buf_valid = false;
  int buf = 0;
  int cycles = 0;  // from the job's hand-over to its loaded token
  bool length_ok = true;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vpcp_llr_fe_bench(context)) {}
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  void reset() {
    idle_inputs();
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  void idle_inputs() {
    dut_->job_valid_i = 0;
    dut_->job_ready_i = 0;
    dut_->abort_i = 0;
    dut_->retire_valid_i = 0;
    dut_->retire_buf_i = 0;
    dut_->rd_req_ready_i = 0;
    dut_->rd_beat_valid_i = 0;
    dut_->rd_beat_last_i = 0;
    dut_->rd_beat_error_i = 0;
    dut_->rd_beat_bytes_i = 0;
    dut_->ch_rd_en_i = 0;
    dut_->ch_rd_buf_i = 0;
    dut_->ch_rd_addr_i = 0;
  }

  // inputs settle before the rising edge, so that the assertions sample them
  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    cycles_++;
  }

  // Runs one job from its hand-over to its loaded token, serving the input read as the DMA does:
  // one stream of ceil(F * E / 16) beats, the last one short, and a last beat at once after an
  // error or a cancel.
  Outcome run(const Job& job, std::mt19937& rng) {
    Outcome outcome;
    const int length = int(job.input.size());
    const int beats = (length + kBeat - 1) / kBeat;

    idle_inputs();
    dut_->job_valid_i = 1;
    dut_->job_n_log2_i = job.n_log2;
    dut_->job_e_len_i = job.e;
    dut_->job_puncture_i = job.puncture;
    dut_->job_frames_i = job.frames - 1;
    dut_->job_id_i = job.id;
    int wait = 0;
    while (true) {
      dut_->eval();
      const bool taken = dut_->job_ready_o;
      tick();
      if (taken) break;
      if (++wait > kTimeout) return outcome;
    }
    dut_->job_valid_i = 0;

    bool open = false;
    bool ended = false;
    int next_beat = 0;
    int since_request = -1;
    for (int cycle = 1; cycle < kTimeout; cycle++) {
      dut_->abort_i = (since_request >= 0 && since_request == job.abort_cycle) ? (1u << job.id) : 0;
      dut_->rd_req_ready_i = job.full_rate || (rng() % 100 < 60);
      dut_->rd_beat_valid_i = 0;
      dut_->rd_beat_last_i = 0;
      dut_->rd_beat_error_i = 0;
      dut_->job_ready_i = 1;
      dut_->eval();
      if (open && !ended && (job.full_rate || rng() % 100 < 70)) {
        const int first = next_beat * kBeat;
        const int bytes = std::min(kBeat, length - first);
        const bool error = next_beat == job.error_beat;
        for (int i = 0; i < kBeat; i++) {
          const int index = first + i;
          const uint8_t value = (i < bytes) ? uint8_t(job.input[index]) : uint8_t(rng());
          put_bits(dut_->rd_beat_data_i, i * 8, 8, value);
        }
        dut_->rd_beat_valid_i = 1;
        dut_->rd_beat_bytes_i = bytes;
        dut_->rd_beat_error_i = error;
        dut_->rd_beat_last_i = error || dut_->rd_cancel_o || next_beat + 1 == beats;
        dut_->eval();
      }
      const bool request = dut_->rd_req_valid_o && dut_->rd_req_ready_i;
      const bool beat = dut_->rd_beat_valid_i && dut_->rd_beat_ready_o;
      const bool last = dut_->rd_beat_last_i;
      const bool done = dut_->job_valid_o;
      if (done) {
        outcome.out = true;
        outcome.status = dut_->job_status_o;
        outcome.buf_valid = dut_->job_buf_valid_o;
        outcome.buf = dut_->job_buf_o;
        outcome.cycles = cycle;
      }
      if (request) {
        outcome.length_ok = int(dut_->rd_req_len_o) == length;
        open = true;
        since_request = 0;
      } else if (since_request >= 0) {
        since_request++;
      }
      if (beat) {
        next_beat++;
        ended = ended || last;
      }
      tick();
      if (done) break;
    }
    idle_inputs();
    return outcome;
  }

  // one half word of a buffer through the decoder's port
  std::vector<int> read(int buffer, int half, int address) {
    dut_->ch_rd_en_i = 1;
    dut_->ch_rd_buf_i = buffer;
    dut_->ch_rd_addr_i = address;
    tick();
    dut_->ch_rd_en_i = 0;
    for (int i = 1; i < kReadLatency; i++) tick();
    dut_->eval();
    std::vector<int> lanes(kLanes);
    for (int lane = 0; lane < kLanes; lane++) {
      const int raw = int(get_bits(dut_->ch_rd_data_o, (half * kLanes + lane) * kLlrW, kLlrW));
      lanes[lane] = raw >= (1 << (kLlrW - 1)) ? raw - (1 << kLlrW) : raw;
    }
    return lanes;
  }

  void retire(int buffer) {
    dut_->retire_valid_i = 1;
    dut_->retire_buf_i = buffer;
    tick();
    dut_->retire_valid_i = 0;
    tick();
  }

  uint64_t cycles() const { return cycles_; }

 private:
  Vpcp_llr_fe_bench* dut_;
  uint64_t cycles_ = 0;
};

// Every frame of the buffer against the model's front end of that frame alone: frame f's
// positions below N/2 from lane f * N/2 of the low half, the rest from lane f * N/2 of the high.
bool check_buffer(Bench& bench, const Job& job, int buffer) {
  const int n = 1 << job.n_log2;
  const int half = n / 2;
  const int used = job.frames * half;
  const int words = (used + kLanes - 1) / kLanes;
  std::vector<std::vector<int>> halves(2, std::vector<int>(words * kLanes));
  for (int h = 0; h < 2; h++) {
    for (int word = 0; word < words; word++) {
      const std::vector<int> lanes = bench.read(buffer, h, word);
      std::copy(lanes.begin(), lanes.end(), halves[h].begin() + word * kLanes);
    }
  }
  int errors = 0;
  for (int f = 0; f < job.frames; f++) {
    const std::vector<int8_t> frame(job.input.begin() + f * job.e, job.input.begin() + (f + 1) * job.e);
    const std::vector<int8_t> channel = pcp::front_end(frame, job.n_log2, job.e, job.puncture);
    for (int pos = 0; pos < n; pos++) {
      const int got = halves[pos / half][f * half + pos % half];
      if (got != channel[pos]) {
        if (errors < 8) {
          std::printf("  N %d E %d F %d%s: frame %d position %d is %d, expected %d\n", n, job.e, job.frames,
                      job.puncture ? " punctured" : "", f, pos, got, int(channel[pos]));
        }
        errors++;
      }
    }
  }
  return errors == 0;
}

Job make_job(std::mt19937& rng, int n_log2, int frames, int e, bool puncture) {
  Job job;
  job.n_log2 = n_log2;
  job.frames = frames;
  job.e = e;
  job.puncture = puncture;
  job.id = int(rng() % 8);
  job.input.resize(size_t(frames) * e);
  for (auto& value : job.input) value = int8_t(rng());
  return job;
}

// frame ends that share a beat with the next frame's end, frames that start inside a beat and
// run into the next one, and a last frame that ends inside its beat
struct Boundaries {
  int shared = 0;
  int crossing = 0;
  int last_inside = 0;
};

void count_boundaries(const Job& job, Boundaries& counts) {
  for (int f = 1; f < job.frames; f++) {
    const int end = (f + 1) * job.e - 1;
    if ((f * job.e - 1) / kBeat == end / kBeat) counts.shared++;
    if ((f * job.e) % kBeat != 0 && (f * job.e) / kBeat != end / kBeat) counts.crossing++;
  }
  if (job.frames > 1 && (job.frames * job.e) % kBeat != 0) counts.last_inside++;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint32_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 0));
  }
  const bool quick = context->commandArgsPlusMatch("quick")[0] != 0;
  std::mt19937 rng(seed);

  int passed = 0;
  int failed = 0;
  auto record = [&](bool ok) { ok ? passed++ : failed++; };
  Boundaries boundaries;

  {
    Bench bench(context.get());
    bench.reset();

    // cycles of a job of one frame at full rate, for each shape
    std::map<std::tuple<int, int, bool>, int> single_cycles;
    const int packed_max_log2 = std::min(kNMaxLog2, kPackedNMaxLog2);

    // each shape at full rate, one frame first, then every frame count that fits
    std::vector<std::tuple<int, int, bool>> shapes;
    for (int n_log2 = 5; n_log2 <= packed_max_log2; n_log2++) {
      const int n = 1 << n_log2;
      for (int e : {n, n - 1, n / 2 + 3, 1 + int(rng() % n)}) {
        for (bool puncture : {false, true}) shapes.emplace_back(n_log2, e, puncture);
      }
    }
    for (int e = 1; e <= 17; e++) shapes.emplace_back(5, e, bool(e % 2));
    for (const auto& [n_log2, e, puncture] : shapes) {
      const int fit = std::min(kFramesMax, kNMax >> n_log2);
      std::vector<int> counts = {1, 2, 3, fit};
      if (!quick) counts.push_back(1 + int(rng() % fit));
      for (int frames : counts) {
        if (frames > fit) continue;
        Job job = make_job(rng, n_log2, frames, e, puncture);
        job.full_rate = true;
        const Outcome outcome = bench.run(job, rng);
        bool ok = outcome.out && outcome.status == pcp::ST_OK && outcome.buf_valid && outcome.length_ok;
        if (!ok) {
          std::printf("  N %d E %d F %d: no clean token (status %d, length %s)\n", 1 << n_log2, e, frames,
                      outcome.status, outcome.length_ok ? "right" : "wrong");
        } else {
          ok = check_buffer(bench, job, outcome.buf);
          const auto key = std::make_tuple(n_log2, e, puncture);
          if (frames == 1) single_cycles[key] = outcome.cycles;
          // the split may cost one cycle per frame beyond the chunks of the frames themselves
          const int bound = single_cycles[key] + (frames - 1) * ((1 << n_log2) / kBeat + 1);
          if (outcome.cycles > bound) {
            std::printf("  N %d E %d F %d: %d cycles to load, bound %d\n", 1 << n_log2, e, frames, outcome.cycles,
                        bound);
            ok = false;
          }
          bench.retire(outcome.buf);
        }
        count_boundaries(job, boundaries);
        record(ok);
      }
    }

    // random jobs under backpressure, some failing or aborted
    const int jobs = quick ? 150 : 600;
    int failures = 0;
    int aborts = 0;
    for (int i = 0; i < jobs; i++) {
      const int n_log2 = 5 + int(rng() % (packed_max_log2 - 4));
      const int n = 1 << n_log2;
      const int fit = std::min(kFramesMax, kNMax >> n_log2);
      const int frames = (rng() % 4 == 0) ? 1 : 1 + int(rng() % fit);
      const int e = (rng() % 3 == 0) ? 1 + int(rng() % std::min(n, 20)) : 1 + int(rng() % n);
      Job job = make_job(rng, n_log2, frames, e, rng() & 1);
      const int beats = (frames * e + kBeat - 1) / kBeat;
      const int fault = int(rng() % 16);
      if (fault == 0) job.error_beat = int(rng() % beats);
      if (fault == 1) job.abort_cycle = int(rng() % (2 * beats + 4));
      const Outcome outcome = bench.run(job, rng);
      bool ok = outcome.out && outcome.length_ok;
      if (ok && job.error_beat >= 0) {
        ok = outcome.status == pcp::ST_DMA_ERROR;
        failures++;
      } else if (ok && job.abort_cycle >= 0 && outcome.status != pcp::ST_OK) {
        ok = outcome.status == pcp::ST_ABORTED;
        aborts++;
      } else if (ok) {
        ok = outcome.status == pcp::ST_OK && outcome.buf_valid && check_buffer(bench, job, outcome.buf);
      }
      if (!ok) {
        std::printf("  random job %d: N %d E %d F %d ends with status %d\n", i, n, e, frames, outcome.status);
      }
      if (outcome.out && outcome.buf_valid) bench.retire(outcome.buf);
      count_boundaries(job, boundaries);
      record(ok);
    }

    const bool reached = boundaries.shared > 0 && boundaries.crossing > 0 && boundaries.last_inside > 0 &&
                         failures > 0 && aborts > 0;
    if (!reached) std::printf("  a frame boundary case, a failed read or an abort was never run\n");
    record(reached);
    std::printf(
        "fe: %d cycles, seed %u, N_MAX %d with %d lanes, %d frame ends sharing a beat, %d frames crossing a "
        "beat, %d last frames ending inside a beat, %d failed reads, %d aborted loads\n",
        int(bench.cycles()), seed, kNMax, kLanes, boundaries.shared, boundaries.crossing, boundaries.last_inside,
        failures, aborts);
  }

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  if (context->gotError()) failed++;
  std::printf("fe: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
