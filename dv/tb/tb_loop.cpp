// Loop run helpers
#include "tb_loop.h"

#include <algorithm>

namespace tb {

tic::CoefSet range_edge_set(Env& env) {
  tic::CoefSet set;
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    std::array<int, tic::kLanes> lanes{};
    for (int lane = 0; lane < tic::kLanes; ++lane) lanes[lane] = lane;
    std::shuffle(lanes.begin(), lanes.end(), env.rng);
    const int32_t edge = kRangeEdge[loop];
    for (int pair = 0; pair < tic::kLanes / 2; ++pair) {
      const int32_t value =
          pair == 0 ? edge : static_cast<int32_t>(env.uniform_signed(-edge, edge));
      set_coef(set, kKinds[loop], lanes[2 * pair], value);
      set_coef(set, kKinds[loop], lanes[2 * pair + 1], -value);
    }
  }
  return set;
}

int64_t lane_sum(const tic::CoefSet& set, tic::CoefKind kind) {
  int64_t total = 0;
  for (int lane = 0; lane < tic::kLanes; ++lane) total += coef_value(set, kind, lane);
  return total;
}

uint32_t field(uint32_t value, int lsb, int width) {
  return (value >> lsb) & ((1u << width) - 1u);
}

std::string at(const Env& env) { return "cycle " + std::to_string(env.last().number) + ": "; }

}  // namespace tb
