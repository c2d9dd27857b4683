#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "Vpcp_list_ptr.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef PCP_N_MAX_LOG2
#define PCP_N_MAX_LOG2 15
#endif

namespace {

// field widths of pcp_core_pkg at the build's N_MAX
constexpr int kStages = PCP_N_MAX_LOG2;
constexpr int kListMax = 32;
constexpr int kShortList = 8;
constexpr int kGroups = 4;
constexpr int kPathW = 5;
constexpr int kStageW = 4;
constexpr int kOpW = 3;
constexpr int kKinds = 3;
constexpr int kRowW = kKinds * kStages * kPathW;

enum Op { OP_F = 0, OP_G = 1, OP_RATE1 = 2, OP_REP = 3, OP_SPC = 4, OP_REPSPC = 5, OP_LEAF_IF = 6, OP_RATE0 = 7 };

const char* op_name(int op) {
  static const char* names[] = {"F", "G", "RATE1", "REP", "SPC", "REPSPC", "LEAF_IF", "RATE0"};
  return names[op & 7];
}

// pointer kinds, top field of ptr_row_t first
enum Kind { ALPHA = 0, BL = 1, BR = 2 };

const char* kind_name(int kind) {
  static const char* names[] = {"alpha", "bl", "br"};
  return names[kind];
}

using Origins = std::array<int, kListMax>;

struct Table {
  uint8_t slot[kListMax][kKinds][kStages];
};

// inputs of one cycle
struct Drive {
  bool start = false;
  bool set = false;
  int path = 0;
  int op = 0;
  int stage = 0;
  bool copy_row = false;
  bool copy_col = false;
  int group = 0;
  int rows = 0;
  Origins origin{};
};

std::string describe(const Drive& drive) {
  char text[96];
  if (drive.start) {
    std::snprintf(text, sizeof text, "start");
  } else if (drive.copy_row) {
    std::snprintf(text, sizeof text, "copy_row with rows_i %d", drive.rows);
  } else if (drive.copy_col) {
    std::snprintf(text, sizeof text, "copy_col of group %d with rows_i %d", drive.group, drive.rows);
  } else if (drive.set) {
    std::snprintf(text, sizeof text, "set of path %d, %s at stage %d", drive.path, op_name(drive.op), drive.stage);
  } else {
    std::snprintf(text, sizeof text, "idle");
  }
  return text;
}

// reference table from the port definitions. A copy reads each origin as it was before the
// cycle, and rows at or past rows_i never change.
class Reference {
 public:
  Table table{};

  void reset() { std::memset(&table, 0, sizeof table); }

  void step(const Drive& drive) {
    if (drive.start) {
      for (int p = 0; p < kListMax; ++p) {
        for (int k = 0; k < kKinds; ++k) {
          for (int s = 0; s < kStages; ++s) table.slot[p][k][s] = uint8_t(p);
        }
      }
    }
    if (drive.set) set(drive.path, drive.op, drive.stage);
    if (drive.copy_row || drive.copy_col) {
      const Table before = table;
      for (int r = 0; r < drive.rows; ++r) {
        for (int k = 0; k < kKinds; ++k) {
          for (int s = 0; s < kStages; ++s) {
            if (drive.copy_row || s % kGroups == drive.group) table.slot[r][k][s] = before.slot[drive.origin[r]][k][s];
          }
        }
      }
    }
  }

 private:
  void set(int path, int op, int stage) {
    auto point = [&](int kind, int s) { table.slot[path][kind][s] = uint8_t(path); };
    switch (op) {
      case OP_F:
        point(ALPHA, stage - 1);
        break;
      case OP_G:
        point(ALPHA, stage - 1);
        point(BL, stage - 1);
        break;
      case OP_RATE1:
      case OP_SPC:
        point(BL, stage - 1);
        point(BR, stage - 1);
        break;
      case OP_LEAF_IF:
        point(BL, 0);
        break;
      default:
        break;
    }
  }
};

// whole-row result of a copy
Table copied(const Table& before, int rows, const Origins& origin) {
  Table after = before;
  for (int r = 0; r < rows; ++r) std::memcpy(after.slot[r], before.slot[origin[r]], sizeof after.slot[r]);
  return after;
}

struct CaseStop {};

class Bench {
 public:
  explicit Bench(uint64_t seed) : context_(new VerilatedContext) {
    // registers start from random values, which the first reset must clear
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(int(seed % 0x7FFFFFFE) + 1);
    dut_.reset(new Vpcp_list_ptr(context_.get()));
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    put(junk());
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // port widths against the layout above
  bool layout_matches() const {
    const auto bytes = [](int bits) { return size_t((bits + 31) / 32) * sizeof(uint32_t); };
    return sizeof(dut_->ptr_o) == bytes(kListMax * kRowW) && sizeof(dut_->origin_i) == bytes(kListMax * kPathW);
  }

  void write_coverage(const char* path) {
#if VM_COVERAGE
    context_->coveragep()->write(path);
#else
    (void)path;
#endif
  }

  // each case starts from a reset
  void begin(const std::string& name, uint64_t seed, uint64_t cycle_limit) {
    uint64_t hash = 1469598103934665603ULL;
    for (char c : name) hash = (hash ^ uint8_t(c)) * 1099511628211ULL;
    rng_.seed(seed * 0x9E3779B97F4A7C15ULL ^ hash);
    failures_.clear();
    checks_ = 0;
    cycles_ = 0;
    cycle_limit_ = cycle_limit;
    reset();
  }

  const std::vector<std::string>& failures() const { return failures_; }
  uint64_t checks() const { return checks_; }
  uint64_t cycles() const { return cycles_; }

  int below(int bound) { return int(rng_() % uint64_t(bound)); }
  int range(int low, int high) { return low + below(high - low + 1); }
  bool chance(int percent) { return below(100) < percent; }

  void fail(const char* fmt, ...) {
    if (failures_.size() >= 8) return;
    char text[1024];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    failures_.push_back("cycle " + std::to_string(cycles_) + ": " + text);
  }

  void check(bool condition, const char* what) {
    ++checks_;
    if (!condition) fail("%s", what);
  }

  // asynchronous reset, held over three edges with random commands
  void reset() {
    if (first_reset_) {
      const Table seen = read();
      bool any = false;
      for (int r = 0; r < kListMax && !any; ++r) {
        for (int k = 0; k < kKinds && !any; ++k) {
          for (int s = 0; s < kStages && !any; ++s) any = seen.slot[r][k][s] != 0;
        }
      }
      check(any, "the table is all zero before the first reset, so the random start state was not applied");
      first_reset_ = false;
    }
    Drive drive = junk();
    put(drive);
    dut_->rst_ni = 0;
    dut_->eval();
    model_.reset();
    compare("asynchronous reset", nullptr);
    for (int i = 0; i < 3; ++i) {
      drive = junk();
      drive.start = chance(50);
      drive.set = chance(50);
      drive.copy_row = chance(50);
      drive.copy_col = chance(50);
      put(drive);
      dut_->eval();
      edge();
      compare("reset held over an edge", nullptr);
    }
    dut_->rst_ni = 1;
    put(junk());
    dut_->eval();
  }

  // nothing raised, junk on every other field
  Drive junk() {
    Drive drive;
    drive.path = below(kListMax);
    drive.op = below(8);
    drive.stage = below(1 << kStageW);
    drive.group = below(kGroups);
    drive.rows = below(1 << (kPathW + 1));
    for (int& origin : drive.origin) origin = below(kListMax);
    return drive;
  }

  // edge, then the whole table
  void cycle(const Drive& drive) {
    legal(drive);
    put(drive);
    dut_->eval();
    edge();
    model_.step(drive);
    compare(describe(drive).c_str(), &drive);
    if (context_->gotError()) {
      context_->gotError(false);
      fail("assertion failed in the design after %s", describe(drive).c_str());
    }
    if (cycle_limit_ != 0 && cycles_ >= cycle_limit_) {
      fail("cycle limit of %" PRIu64 " for the case expired", cycle_limit_);
      throw CaseStop();
    }
  }

  void idle() { cycle(junk()); }

  void start() {
    Drive drive = junk();
    drive.start = true;
    cycle(drive);
  }

  void set(int path, int op, int stage) {
    Drive drive = junk();
    drive.set = true;
    drive.path = path;
    drive.op = op;
    drive.stage = stage;
    cycle(drive);
  }

  // stage 1 for a leaf IF
  void random_set() {
    const int op = below(8);
    set(below(kListMax), op, op == OP_LEAF_IF ? 1 : range(1, kStages));
  }

  // whole-row copy at a short list
  void copy_rows(int rows, const Origins& origin) {
    const Table before = read();
    Drive drive = junk();
    drive.copy_row = true;
    drive.rows = rows;
    drive.origin = origin;
    cycle(drive);
    held(before, drive);
    after_copy(before, rows, origin);
  }

  // column copy, one group a cycle with the origins held
  void copy_cols(int rows, const Origins& origin, const std::vector<int>& groups) {
    const Table before = read();
    Drive drive = junk();
    drive.copy_col = true;
    drive.rows = rows;
    drive.origin = origin;
    for (int group : groups) {
      drive.group = group;
      cycle(drive);
      held(before, drive);
    }
    std::vector<int> sorted = groups;
    std::sort(sorted.begin(), sorted.end());
    if (sorted == std::vector<int>{0, 1, 2, 3}) after_copy(before, rows, origin);
  }

  std::vector<int> group_order(bool shuffled) {
    std::vector<int> order = {0, 1, 2, 3};
    if (shuffled) std::shuffle(order.begin(), order.end(), rng_);
    return order;
  }

  // rows at or past rows_i name any row in most copies, else themselves
  Origins origins(int rows, int bound) {
    Origins origin;
    const bool arbitrary = chance(75);
    for (int r = 0; r < kListMax; ++r) origin[r] = r < rows ? below(bound) : arbitrary ? below(kListMax) : r;
    return origin;
  }

  // rows trading places
  Origins swapped(int rows) {
    Origins origin = origins(rows, rows);
    std::iota(origin.begin(), origin.begin() + rows, 0);
    std::shuffle(origin.begin(), origin.begin() + rows, rng_);
    return origin;
  }

  Table read() const {
    const uint32_t* words = pcp::port_words(dut_->ptr_o);
    Table table;
    for (int r = 0; r < kListMax; ++r) {
      for (int k = 0; k < kKinds; ++k) {
        for (int s = 0; s < kStages; ++s) {
          const int lsb = r * kRowW + ((kKinds - 1 - k) * kStages + s) * kPathW;
          uint64_t bits = words[lsb / 32] >> (lsb % 32);
          if (lsb % 32 + kPathW > 32) bits |= uint64_t(words[lsb / 32 + 1]) << (32 - lsb % 32);
          table.slot[r][k][s] = uint8_t(bits & ((1u << kPathW) - 1));
        }
      }
    }
    return table;
  }

 private:
  void edge() {
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycles_;
  }

  // ptr_set_t from the top is valid, path, op and stage
  void put(const Drive& drive) {
    dut_->start_i = drive.start;
    dut_->set_i = (uint32_t(drive.set) << (kPathW + kOpW + kStageW)) | (uint32_t(drive.path) << (kOpW + kStageW)) |
                  (uint32_t(drive.op) << kStageW) | uint32_t(drive.stage);
    dut_->copy_row_i = drive.copy_row;
    dut_->copy_col_i = drive.copy_col;
    dut_->group_i = drive.group;
    dut_->rows_i = drive.rows;
    for (int r = 0; r < kListMax; ++r) pcp::put_bits(dut_->origin_i, r * kPathW, kPathW, drive.origin[r]);
  }

  // the stimulus keeps to the unit's assertions, so a design assertion is a design failure
  void legal(const Drive& drive) {
    const bool copy = drive.copy_row || drive.copy_col;
    bool ok = !(drive.copy_row && drive.copy_col) && !(copy && (drive.set || drive.start)) &&
              !(drive.start && drive.set) && (!copy || (drive.rows >= 1 && drive.rows <= kListMax));
    if (drive.copy_row) {
      ok = ok && drive.rows <= kShortList;
      for (int r = 0; r < drive.rows; ++r) ok = ok && drive.origin[r] < kShortList;
    }
    if (drive.set) ok = ok && drive.stage >= 1 && drive.stage <= kStages;
    if (!ok) {
      fail("the testbench drove %s against the unit's rules", describe(drive).c_str());
      throw CaseStop();
    }
  }

  void compare(const char* what, const Drive* drive) {
    ++checks_;
    const Table seen = read();
    const Table& expected = model_.table;
    const bool copy = drive != nullptr && (drive->copy_row || drive->copy_col);
    std::string text;
    int wrong = 0;
    for (int r = 0; r < kListMax; ++r) {
      for (int k = 0; k < kKinds; ++k) {
        for (int s = 0; s < kStages; ++s) {
          if (seen.slot[r][k][s] == expected.slot[r][k][s]) continue;
          if (++wrong > 4) continue;
          char item[128];
          std::snprintf(item, sizeof item, "; row %d%s %s[%d] %d, expected %d", r,
                        copy && r >= drive->rows ? " (at or past rows_i)" : "", kind_name(k), s,
                        seen.slot[r][k][s], expected.slot[r][k][s]);
          text += item;
        }
      }
    }
    if (wrong == 0) return;
    fail("after %s, %d pointers differ from the reference%s", what, wrong, text.c_str());

    // the reference takes the design's table, so that each wrong write is reported once
    model_.table = seen;
  }

  // inactive rows in every cycle of a copy
  void held(const Table& before, const Drive& drive) {
    const Table seen = read();
    for (int r = drive.rows; r < kListMax; ++r) {
      ++checks_;
      if (std::memcmp(seen.slot[r], before.slot[r], sizeof seen.slot[r]) == 0) continue;
      for (int k = 0; k < kKinds; ++k) {
        for (int s = 0; s < kStages; ++s) {
          if (seen.slot[r][k][s] == before.slot[r][k][s]) continue;
          fail("%s changed row %d, at or past rows_i, whose origin_i is %d: %s[%d] %d, was %d", describe(drive).c_str(),
               r, drive.origin[r], kind_name(k), s, seen.slot[r][k][s], before.slot[r][k][s]);
          k = kKinds;
          break;
        }
      }
    }
  }

  void after_copy(const Table& before, int rows, const Origins& origin) {
    const Table expected = copied(before, rows, origin);
    const Table seen = read();
    for (int r = 0; r < kListMax; ++r) {
      ++checks_;
      if (std::memcmp(seen.slot[r], expected.slot[r], sizeof seen.slot[r]) == 0) continue;
      fail("after the copy with rows_i %d, row %d does not hold the row %d had before it", rows, r,
           r < rows ? origin[r] : r);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpcp_list_ptr> dut_;
  std::mt19937_64 rng_;
  Reference model_;
  std::vector<std::string> failures_;
  uint64_t checks_ = 0;
  uint64_t cycles_ = 0;
  uint64_t cycle_limit_ = 0;
  bool first_reset_ = true;
};

// full copy from random origins
void scramble(Bench& bench) {
  bench.copy_cols(kListMax, bench.origins(kListMax, kListMax), bench.group_order(false));
}

void reset_clears(Bench& bench, bool quick) {
  for (int round = 0; round < (quick ? 4 : 12); ++round) {
    bench.start();
    scramble(bench);
    for (int i = 0; i < 20; ++i) bench.random_set();
    bench.reset();
    const Table zero{};
    const Table seen = bench.read();
    bench.check(std::memcmp(&seen, &zero, sizeof seen) == 0, "the table is not zero after the reset");
  }
}

// sets are seen only on rows that a copy has filled from other slots
void set_ops(Bench& bench, bool quick) {
  for (int round = 0; round < (quick ? 2 : 6); ++round) {
    bench.start();
    scramble(bench);
    for (int path = 0; path < kListMax; ++path) {
      for (int op = 0; op < 8; ++op) {
        for (int stage = 1; stage <= (op == OP_LEAF_IF ? 1 : kStages); ++stage) {
          if (bench.chance(50)) continue;
          bench.set(path, op, stage);
          if (bench.chance(20)) bench.idle();
        }
      }
      if (path % 8 == 7) scramble(bench);
    }
  }
  // start over a scrambled table
  bench.start();
  Table identity;
  for (int p = 0; p < kListMax; ++p) std::memset(identity.slot[p], p, sizeof identity.slot[p]);
  const Table seen = bench.read();
  bench.check(std::memcmp(&seen, &identity, sizeof seen) == 0, "a start does not point every row at its own slot");
}

void copy_row_short(Bench& bench, bool quick) {
  for (int round = 0; round < (quick ? 40 : 160); ++round) {
    if (round % 10 == 0) bench.start();
    if (bench.chance(30)) scramble(bench);
    const int rows = 1 + round % kShortList;
    const Origins origin = bench.chance(30) ? bench.swapped(rows) : bench.origins(rows, kShortList);
    bench.copy_rows(rows, origin);
    while (bench.chance(40)) bench.copy_rows(bench.range(1, kShortList), bench.origins(kShortList, kShortList));
    for (int i = bench.below(4); i > 0; --i) bench.random_set();
  }
}

// a copy stopped after one to three groups is what an abort leaves
void copy_col_groups(Bench& bench, bool quick) {
  for (int round = 0; round < (quick ? 64 : 256); ++round) {
    if (round % 16 == 0) bench.start();
    const int rows = 1 + round % kListMax;
    const int pick = bench.below(4);
    const Origins origin = pick == 0 ? bench.swapped(rows) : bench.origins(rows, pick == 1 ? kListMax : rows);
    std::vector<int> groups = bench.group_order(bench.chance(30));
    if (bench.chance(15)) groups.resize(size_t(bench.range(1, kGroups - 1)));
    bench.copy_cols(rows, origin, groups);
    for (int i = bench.below(4); i > 0; --i) bench.random_set();
    if (bench.chance(20)) bench.idle();
  }
}

// a start before each copy leaves every row distinct, so any write to an inactive row is seen
void inactive_rows_held(Bench& bench, bool quick) {
  for (int round = 0; round < (quick ? 2 : 6); ++round) {
    for (int rows = 1; rows <= kListMax; ++rows) {
      for (int kind = 0; kind < 2; ++kind) {
        if (kind == 0 && rows > kShortList) continue;
        bench.start();
        if (round % 2 == 1) bench.copy_cols(kListMax, bench.swapped(kListMax), bench.group_order(false));
        Origins origin = bench.origins(rows, kind == 0 ? kShortList : kListMax);
        for (int r = rows; r < kListMax; ++r) origin[r] = (r + bench.range(1, kListMax - 1)) % kListMax;
        if (kind == 0) {
          bench.copy_rows(rows, origin);
        } else {
          bench.copy_cols(rows, origin, bench.group_order(round >= 2));
        }
      }
    }
  }
}

void random_ops(Bench& bench, bool quick) {
  bench.start();
  const int operations = quick ? 8000 : 40000;
  for (int i = 0; i < operations; ++i) {
    const int pick = bench.below(100);
    if (pick < 3) {
      bench.start();
    } else if (pick < 45) {
      bench.random_set();
    } else if (pick < 55) {
      bench.idle();
    } else if (pick < 70) {
      const int rows = bench.range(1, kShortList);
      bench.copy_rows(rows, bench.chance(25) ? bench.swapped(rows) : bench.origins(rows, kShortList));
    } else if (pick < 90) {
      const int rows = bench.chance(20) ? kListMax : bench.range(1, kListMax);
      const Origins origin = bench.chance(25) ? bench.swapped(rows) : bench.origins(rows, kListMax);
      bench.copy_cols(rows, origin, bench.group_order(bench.chance(25)));
    } else {
      const int rows = bench.range(1, kListMax);
      bench.copy_cols(rows, bench.origins(rows, kListMax), {bench.below(kGroups)});
    }
  }
}

struct Case {
  const char* name;
  void (*run)(Bench&, bool);
};

const Case kCases[] = {
    {"reset_clears", reset_clears},
    {"set_ops", set_ops},
    {"copy_row_short", copy_row_short},
    {"copy_col_groups", copy_col_groups},
    {"inactive_rows_held", inactive_rows_held},
    {"random_ops", random_ops},
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycle_limit = 0;
  bool quick = false;
  std::vector<std::string> names;
  int passed = 0, failed = 0;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 0);
    } else if (std::strncmp(argv[i], "+cycle_limit=", 13) == 0) {
      cycle_limit = std::strtoull(argv[i] + 13, nullptr, 0);
    } else if (std::strcmp(argv[i], "+quick") == 0) {
      quick = true;
    } else if (argv[i][0] != '+' && argv[i][0] != '-') {
      names.push_back(argv[i]);
    }
  }
  std::printf("list_ptr: stages %d, seed %" PRIu64 "\n", kStages, seed);

  // a named case that does not exist fails
  for (const std::string& name : names) {
    if (std::none_of(std::begin(kCases), std::end(kCases), [&](const Case& c) { return name == c.name; })) {
      std::printf("[FAIL] %s: no such case\n", name.c_str());
      ++failed;
    }
  }

  Bench bench(seed);
  if (!bench.layout_matches()) {
    std::printf("list_ptr: port widths differ from the package layout the testbench assumes\n");
    std::printf("list_ptr: 0 passed, 1 failed\n");
    return 1;
  }
  for (const Case& entry : kCases) {
    if (!names.empty() && std::find(names.begin(), names.end(), entry.name) == names.end()) continue;
    bench.begin(entry.name, seed, cycle_limit);
    try {
      entry.run(bench, quick);
    } catch (const CaseStop&) {
    }
    if (bench.checks() == 0 && bench.failures().empty()) bench.fail("the case made no checks");
    if (bench.failures().empty()) {
      ++passed;
      std::printf("[PASS] %s (%" PRIu64 " checks, %" PRIu64 " cycles)\n", entry.name, bench.checks(), bench.cycles());
    } else {
      ++failed;
      std::printf("[FAIL] %s (seed %" PRIu64 ")\n", entry.name, seed);
      for (const std::string& text : bench.failures()) std::printf("    %s\n", text.c_str());
    }
    std::fflush(stdout);
  }
  bench.write_coverage("coverage.dat");
  std::printf("list_ptr: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
