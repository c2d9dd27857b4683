#ifndef PCP_TB_H
#define PCP_TB_H

#include <algorithm>
#include <cerrno>
#include <csignal>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include <poll.h>
#include <sys/mman.h>
#include <sys/prctl.h>
#include <sys/wait.h>
#include <unistd.h>

#include "axi_mem.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace pcp {

// test results

struct TestAbort : std::exception {};

struct TestState {
  std::string name;
  uint64_t seed = 1;
  std::vector<std::string> failures;
  unsigned checks = 0;
  uint64_t cycles = 0;
  bool verbose = false;
  std::string context;
};

inline TestState& test_state() {
  static TestState state;
  return state;
}

// counts kept over the whole run; a parallel run adds those of its workers before its closing tests
inline std::map<std::string, unsigned>& tallies() {
  static std::map<std::string, unsigned> counts;
  return counts;
}

inline void vfail(const char* fmt, va_list ap) {
  char buf[1024];
  vsnprintf(buf, sizeof buf, fmt, ap);
  TestState& s = test_state();
  if (s.failures.size() < 100) s.failures.push_back(s.context.empty() ? std::string(buf) : s.context + ": " + buf);
  if (s.verbose) fprintf(stderr, "  fail: %s\n", buf);
}

inline void fail(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vfail(fmt, ap);
  va_end(ap);
}

[[noreturn]] inline void fatal(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vfail(fmt, ap);
  va_end(ap);
  throw TestAbort();
}

inline bool check(bool cond, const char* fmt, ...) {
  test_state().checks++;
  if (!cond) {
    va_list ap;
    va_start(ap, fmt);
    vfail(fmt, ap);
    va_end(ap);
  }
  return cond;
}

inline void note(const char* fmt, ...) {
  if (!test_state().verbose) return;
  va_list ap;
  va_start(ap, fmt);
  fprintf(stderr, "  ");
  vfprintf(stderr, fmt, ap);
  fprintf(stderr, "\n");
  va_end(ap);
}

#define PCP_CHECK_EQ(seen, expected, what)                                                                \
  pcp::check(uint64_t(seen) == uint64_t(expected), "%s: expected 0x%llx, seen 0x%llx", what,             \
             (unsigned long long)(uint64_t(expected)), (unsigned long long)(uint64_t(seen)))

// test registry

struct TestEntry {
  const char* name;
  void (*fn)();
};

inline std::vector<TestEntry>& registry() {
  static std::vector<TestEntry> tests;
  return tests;
}

struct TestRegistrar {
  TestRegistrar(const char* name, void (*fn)()) { registry().push_back({name, fn}); }
};

#define PCP_TEST(name)                                              \
  static void test_##name();                                        \
  static pcp::TestRegistrar registrar_##name(#name, test_##name);   \
  static void test_##name()

struct Options {
  uint64_t seed = 1;
  int rand_reset = 0;
  std::vector<std::string> tests;
  bool list = false;
  bool verbose = false;
  bool fail_fast = false;
  uint64_t cycle_limit = 0;
  std::vector<std::string> verilator_args;
  std::string coverage_dir;
  unsigned jobs = 1;
  std::vector<std::string> first;
  std::vector<std::string> after_all;
};

inline Options& options() {
  static Options opts;
  return opts;
}

// clock, reset and agents around one Verilated top

template <class Top>
class Tb {
 public:
  explicit Tb(const AxiMemConfig& mem_config = AxiMemConfig(), uint64_t watchdog = 200000)
      : context_(new VerilatedContext), watchdog_(watchdog) {
    std::vector<const char*> args{"tb"};
    for (auto& a : options().verilator_args) args.push_back(a.c_str());
    context_->commandArgs(int(args.size()), args.data());
    context_->fatalOnError(false);
    context_->randSeed(int(test_state().seed & 0x7FFFFFFF));
    if (options().rand_reset) context_->randReset(options().rand_reset);
    top_.reset(new Top(context_.get()));
    mem_.reset(new AxiMem<Top>(top_.get(), test_state().seed, mem_config));

    // a falling rst_ni, because an asynchronous reset that starts low has no edge to act on
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
  }

  ~Tb() {
    top_->final();
    drain_errors();
#if VM_COVERAGE
    // a run without +coverage_dir keeps no data, so that make test leaves nothing in the working folder
    static unsigned instance = 0;
    if (!options().coverage_dir.empty()) {
      std::string path = options().coverage_dir + "/" + test_state().name + "_" + std::to_string(instance++) + ".dat";
      context_->coveragep()->write(path.c_str());
    }
#endif
  }

  Top* top() { return top_.get(); }
  AxiMem<Top>& mem() { return *mem_; }
  VerilatedContext* context() { return context_.get(); }
  uint64_t cycle() const { return cycle_; }
  bool rst_ni() const { return rst_ni_; }
  unsigned edges_high() const { return edges_high_; }

  // a test that provokes a design assertion on purpose counts it instead of failing
  void expect_design_errors(bool on) { expect_errors_ = on; }
  uint64_t design_errors() const { return design_errors_; }

  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  void add_watchdog(uint64_t cycles) { watchdog_ += cycles; }

  // hooks run before each rising edge (sample) and after it (drive)
  void on_before_edge(std::function<void()> fn) { before_.push_back(std::move(fn)); }
  void on_after_edge(std::function<void()> fn) { after_.push_back(std::move(fn)); }

  void step(unsigned n = 1) {
    for (unsigned i = 0; i < n; i++) step_one();
  }

  // step until pred() holds, failing after limit cycles
  template <class Pred>
  void wait_until(Pred pred, uint64_t limit, const char* what) {
    uint64_t end = cycle_ + limit;
    while (!pred()) {
      if (cycle_ >= end) fatal("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
      step_one();
    }
  }

  // reset the block alone; the memory keeps every burst in flight
  void reset_block(unsigned cycles = 4, bool wait_out = true) {
    assert_reset();
    step(cycles);
    release_reset();
    if (wait_out) step(2);
  }

  // reset block and interconnect together
  void reset_all(unsigned cycles = 4, bool wait_out = true) {
    assert_reset();
    mem_->reset();
    step(cycles);
    release_reset();
    if (wait_out) step(2);
  }

  // rst_ni changes between edges, and asserts asynchronously
  void assert_reset() {
    rst_ni_ = false;
    edges_high_ = 0;
    top_->rst_ni = 0;
    top_->eval();
  }

  void release_reset() {
    rst_ni_ = true;
    top_->rst_ni = 1;
    top_->eval();
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  std::unique_ptr<AxiMem<Top>> mem_;
  std::vector<std::function<void()>> before_, after_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_;
  bool expect_errors_ = false;
  uint64_t design_errors_ = 0;
  bool rst_ni_ = false;
  unsigned edges_high_ = 0;

  void drain_errors() {
    for (auto& e : mem_->errors()) fail("%s", e.c_str());
    mem_->clear_error_list();
  }

  void step_one() {
    mem_->before_edge(rst_ni_);
    for (auto& fn : before_) fn();

    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    if (rst_ni_) edges_high_++;

    mem_->after_edge();
    for (auto& fn : after_) fn();

    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
    test_state().cycles++;

    if (!mem_->errors().empty()) drain_errors();
    if (context_->gotError()) {
      if (!expect_errors_) fatal("assertion or $error in the design at cycle %llu", (unsigned long long)cycle_);
      design_errors_++;
      context_->gotError(false);
    }
    if (cycle_ >= watchdog_) fatal("watchdog expired at cycle %llu", (unsigned long long)cycle_);
    const uint64_t limit = options().cycle_limit;
    if (limit != 0 && test_state().cycles >= limit) fatal("cycle limit of %llu for the test expired", (unsigned long long)limit);
  }
};

// main

inline bool run_test(const TestEntry& t) {
  const Options& opts = options();
  TestState& s = test_state();
  s = TestState();
  s.name = t.name;
  s.verbose = opts.verbose;
  uint64_t h = 1469598103934665603ULL;
  for (const char* p = t.name; *p; p++) h = (h ^ uint8_t(*p)) * 1099511628211ULL;
  s.seed = opts.seed * 0x9E3779B97F4A7C15ULL ^ h;
  if (opts.verbose) fprintf(stderr, "[RUN ] %s seed %llu\n", t.name, (unsigned long long)opts.seed);
  try {
    t.fn();
  } catch (TestAbort&) {
  } catch (std::exception& e) {
    fail("exception: %s", e.what());
  }
  if (s.checks == 0 && s.failures.empty()) fail("test made no checks");
  if (s.failures.empty()) {
    printf("[PASS] %s (%u checks, %llu cycles)\n", t.name, s.checks, (unsigned long long)s.cycles);
  } else {
    printf("[FAIL] %s (seed %llu)\n", t.name, (unsigned long long)opts.seed);
    for (auto& f : s.failures) printf("    %s\n", f.c_str());
  }
  fflush(stdout);
  return s.failures.empty();
}

// +jobs=N runs the tests in N worker processes, each taking the next test that no worker has
// started, those named by +first= ahead of the rest so that the longest start at once. The tests
// named by +after_all= run afterwards in this process, with the tallies of every worker added to its
// own. A worker that ends during a test fails that test.
enum TestProgress : int { kPending, kRunning, kPassed, kFailed };

struct ParallelResult {
  unsigned passed = 0;
  unsigned failed = 0;
  std::vector<TestEntry> after_all;
};

struct WorkBoard {
  int next;
  int stop;
};

inline void work(const std::vector<TestEntry>& tests, WorkBoard* board, int worker, int tally_fd) {
  int* progress = reinterpret_cast<int*>(board + 1);
  int* owner = progress + tests.size();
  tallies().clear();
  prctl(PR_SET_PDEATHSIG, SIGKILL);

  // a large buffer, so that the lines of one test reach the log in one write
  static char buffer[1 << 20];
  setvbuf(stdout, buffer, _IOFBF, sizeof buffer);

  for (;;) {
    if (options().fail_fast && __atomic_load_n(&board->stop, __ATOMIC_SEQ_CST)) break;
    const int index = __atomic_fetch_add(&board->next, 1, __ATOMIC_SEQ_CST);
    if (index >= int(tests.size())) break;
    __atomic_store_n(&owner[index], worker, __ATOMIC_SEQ_CST);
    __atomic_store_n(&progress[index], int(kRunning), __ATOMIC_SEQ_CST);
    const bool passed = run_test(tests[index]);

    // the tallies of each finished test go back as lines of count and name
    std::string text;
    for (auto& tally : tallies()) text += std::to_string(tally.second) + " " + tally.first + "\n";
    tallies().clear();
    for (size_t done = 0; done < text.size();) {
      const ssize_t written = write(tally_fd, text.data() + done, text.size() - done);
      if (written <= 0) _exit(3);
      done += size_t(written);
    }

    __atomic_store_n(&progress[index], int(passed ? kPassed : kFailed), __ATOMIC_SEQ_CST);
    if (!passed) __atomic_store_n(&board->stop, 1, __ATOMIC_SEQ_CST);
  }
  close(tally_fd);
  fflush(stdout);
  _exit(0);
}

inline std::string exit_text(int status) {
  if (WIFSIGNALED(status)) return "signal " + std::to_string(WTERMSIG(status));
  return "exit status " + std::to_string(WEXITSTATUS(status));
}

inline ParallelResult run_parallel(const std::vector<TestEntry>& selected) {
  const Options& opts = options();
  ParallelResult result;
  auto named = [](const std::vector<std::string>& names, const TestEntry& t) {
    return std::find(names.begin(), names.end(), std::string(t.name)) != names.end();
  };
  std::vector<TestEntry> tests;
  for (auto& t : selected) (named(opts.after_all, t) ? result.after_all : tests).push_back(t);
  auto rank = [&](const TestEntry& t) {
    return std::find(opts.first.begin(), opts.first.end(), std::string(t.name)) - opts.first.begin();
  };
  std::stable_sort(tests.begin(), tests.end(), [&](const TestEntry& a, const TestEntry& b) { return rank(a) < rank(b); });
  const int count = int(tests.size());
  if (count == 0) return result;
  const int jobs = std::min(int(opts.jobs), count);

  // the board: next test, stop flag, then the progress and worker of every test
  const size_t bytes = sizeof(WorkBoard) + 2 * sizeof(int) * size_t(count);
  void* memory = mmap(nullptr, bytes, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  if (memory == MAP_FAILED) {
    printf("[FAIL] parallel run: no shared memory for the workers (%s)\n", strerror(errno));
    result.failed = unsigned(count);
    return result;
  }
  auto* board = static_cast<WorkBoard*>(memory);
  int* progress = reinterpret_cast<int*>(board + 1);
  int* owner = progress + count;
  memset(memory, 0, bytes);
  for (int i = 0; i < count; i++) owner[i] = -1;

  // start the workers
  std::vector<pid_t> pids;
  std::vector<int> pipes;
  std::vector<std::string> returned;
  fflush(stdout);
  fflush(stderr);
  for (int worker = 0; worker < jobs; worker++) {
    int fds[2];
    if (pipe(fds) != 0) break;
    const pid_t pid = fork();
    if (pid < 0) {
      close(fds[0]);
      close(fds[1]);
      break;
    }
    if (pid == 0) {
      for (int fd : pipes) close(fd);
      close(fds[0]);
      work(tests, board, worker, fds[1]);
    }
    close(fds[1]);
    pids.push_back(pid);
    pipes.push_back(fds[0]);
    returned.emplace_back();
  }
  if (pids.empty()) {
    printf("[FAIL] parallel run: no worker started (%s)\n", strerror(errno));
    result.failed = unsigned(count);
    munmap(memory, bytes);
    return result;
  }

  // read the tallies until every worker has closed its pipe
  std::vector<pollfd> waiting;
  for (int fd : pipes) waiting.push_back({fd, POLLIN, 0});
  size_t open_pipes = waiting.size();
  while (open_pipes > 0) {
    if (poll(waiting.data(), waiting.size(), -1) < 0) {
      if (errno == EINTR) continue;
      break;
    }
    for (size_t w = 0; w < waiting.size(); w++) {
      if (waiting[w].fd < 0 || waiting[w].revents == 0) continue;
      char chunk[4096];
      const ssize_t got = read(waiting[w].fd, chunk, sizeof chunk);
      if (got > 0) {
        returned[w].append(chunk, size_t(got));
      } else if (got == 0 || errno != EINTR) {
        close(waiting[w].fd);
        waiting[w].fd = -1;
        open_pipes--;
      }
    }
  }
  std::vector<int> statuses(pids.size(), 0);
  for (size_t w = 0; w < pids.size(); w++) {
    while (waitpid(pids[w], &statuses[w], 0) < 0 && errno == EINTR) {
    }
  }

  // the tallies of every finished test, those of a worker that ended early included
  for (size_t w = 0; w < pids.size(); w++) {
    size_t start = 0;
    for (;;) {
      const size_t end = returned[w].find('\n', start);
      if (end == std::string::npos) break;
      const std::string line = returned[w].substr(start, end - start);
      const size_t space = line.find(' ');
      if (space != std::string::npos)
        tallies()[line.substr(space + 1)] += unsigned(strtoul(line.c_str(), nullptr, 10));
      start = end + 1;
    }
  }

  // every test passed, failed, was cut off by its worker's end, or was never started
  const bool stopped = opts.fail_fast && board->stop;
  std::vector<bool> blamed(pids.size(), false);
  for (int i = 0; i < count; i++) {
    switch (progress[i]) {
      case kPassed:
        result.passed++;
        break;
      case kFailed:
        result.failed++;
        break;
      case kRunning:
        printf("[FAIL] %s (seed %llu)\n    worker %d ended during the test, %s\n", tests[i].name,
               (unsigned long long)opts.seed, owner[i], exit_text(statuses[owner[i]]).c_str());
        blamed[owner[i]] = true;
        result.failed++;
        break;
      default:
        if (stopped) break;
        printf("[FAIL] %s: not started, every worker had ended\n", tests[i].name);
        result.failed++;
    }
  }
  for (size_t w = 0; w < pids.size(); w++) {
    const bool clean = WIFEXITED(statuses[w]) && WEXITSTATUS(statuses[w]) == 0;
    if (clean || blamed[w]) continue;
    printf("[FAIL] worker %zu ended between tests, %s\n", w, exit_text(statuses[w]).c_str());
    result.failed++;
  }
  if (int(pids.size()) < jobs) printf("parallel run: %zu of %d workers started\n", pids.size(), jobs);
  fflush(stdout);
  munmap(memory, bytes);
  return result;
}

inline int run_tests(const char* suite, int argc, char** argv) {
  Options& opts = options();
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) {
      opts.seed = strtoull(a.c_str() + 6, nullptr, 0);
    } else if (a == "--seed" && i + 1 < argc) {
      opts.seed = strtoull(argv[++i], nullptr, 0);
    } else if (a.rfind("+test=", 0) == 0) {
      opts.tests.push_back(a.substr(6));
    } else if (a == "--test" && i + 1 < argc) {
      opts.tests.push_back(argv[++i]);
    } else if (a.rfind("+coverage_dir=", 0) == 0) {
      opts.coverage_dir = a.substr(14);
    } else if (a == "--list") {
      opts.list = true;
    } else if (a == "+fail_fast") {
      opts.fail_fast = true;
    } else if (a.rfind("+cycle_limit=", 0) == 0) {
      opts.cycle_limit = strtoull(a.c_str() + 13, nullptr, 0);
    } else if (a.rfind("+jobs=", 0) == 0) {
      opts.jobs = unsigned(strtoul(a.c_str() + 6, nullptr, 0));
      if (opts.jobs == 0) opts.jobs = 1;
    } else if (a.rfind("+first=", 0) == 0) {
      opts.first.push_back(a.substr(7));
    } else if (a.rfind("+after_all=", 0) == 0) {
      opts.after_all.push_back(a.substr(11));
    } else if (a == "-v" || a == "--verbose") {
      opts.verbose = true;
    } else if (a.rfind("+verilator+rand+reset+", 0) == 0) {
      opts.rand_reset = atoi(a.c_str() + 22);
      opts.verilator_args.push_back(a);
    } else if (a.rfind("+verilator+", 0) == 0) {
      opts.verilator_args.push_back(a);
    } else if (a[0] != '-' && a[0] != '+') {
      opts.tests.push_back(a);
    } else {
      fprintf(stderr, "unknown option %s\n", a.c_str());
      return 2;
    }
  }

  if (opts.list) {
    for (auto& t : registry()) printf("%s\n", t.name);
    return 0;
  }

  unsigned passed = 0, failed = 0;
  std::vector<TestEntry> selected;
  for (auto& t : registry()) {
    bool take = opts.tests.empty();
    for (auto& n : opts.tests)
      if (n == t.name || n == "all") take = true;
    if (take) selected.push_back(t);
  }
  for (auto& n : opts.tests) {
    bool known = n == "all";
    for (auto& t : registry())
      if (n == t.name) known = true;
    if (!known) {
      printf("[FAIL] %s: no such test\n", n.c_str());
      failed++;
    }
  }

  if (opts.jobs > 1) {
    const ParallelResult result = run_parallel(selected);
    passed += result.passed;
    failed += result.failed;
    selected = result.after_all;
    if (opts.fail_fast && result.failed) selected.clear();
  }

  for (auto& t : selected) {
    if (run_test(t))
      passed++;
    else
      failed++;
    if (opts.fail_fast && failed) break;
  }

  printf("%s: %u passed, %u failed\n", suite, passed, failed);
  return failed ? 1 : 0;
}

}  // namespace pcp

#endif
