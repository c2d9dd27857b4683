#include "data_env.h"

using namespace pcp;

// runs last; the main program puts it after every other test of the data suite
PCP_TEST(cover_points) {
  std::string missed;
  unsigned hit = 0;
  const std::vector<std::string> points = cover_points();
  for (const std::string& point : points) {
    if (cover_counts().count(point))
      ++hit;
    else
      missed += "\n      " + point;
  }
  std::printf("cover: %u of %zu points hit\n", hit, points.size());
  check(missed.empty(), "cover points missed:%s", missed.c_str());
}
