#include <algorithm>
#include <string>
#include <vector>

#include "tb.h"

// the data suite runs every test but the performance runs, which form their own suite
int main(int argc, char** argv) {
  auto& tests = pcp::registry();
  std::stable_partition(tests.begin(), tests.end(),
                        [](const pcp::TestEntry& test) { return std::string(test.name) != "cover_points"; });
  bool perf = false;
  bool named = false;
  std::vector<std::string> args{argv[0]};
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--perf") {
      perf = true;
      continue;
    }
    if (arg[0] != '-' && arg[0] != '+') named = true;
    args.push_back(arg);
  }
  if (!named) {
    for (auto& test : pcp::registry()) {
      const std::string test_name = test.name;
      const bool perf_test = test_name.rfind("perf_", 0) == 0;
      if (perf_test == perf && test_name != "cover_points") args.push_back(test_name);
    }
    if (!perf) args.push_back("cover_points");
  }
  std::vector<char*> pointers;
  for (auto& arg : args) pointers.push_back(&arg[0]);
  return pcp::run_tests(perf ? "perf" : "data", int(pointers.size()), pointers.data());
}
