// Loop updates in TRACK with the host's checks after each
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>

#include "tb_bench.h"
#include "tic_loop_model.h"
#include "tic_regs.h"
#include "tic_stats_model.h"

namespace tb {

constexpr tic::CoefKind kKinds[tic::kLoops] = {tic::kOffset, tic::kGain, tic::kSkew};
const char* const kLoopNames[tic::kLoops] = {"offset", "gain", "skew"};
const uint32_t kHealthRegs[tic::kLoops] = {TIC_REG_HEALTH_OFFSET, TIC_REG_HEALTH_GAIN,
                                           TIC_REG_HEALTH_SKEW};

// Edges of the specified correction range: 32 LSB, 3 % and 1 ps
constexpr int32_t kRangeEdge[tic::kLoops] = {2048, 1966, 1510};

// The engine may hold a coefficient read for its bank reads, for up to the
// length of an update
constexpr int kLoopWaitLimit = 1100;

// Monitors that the model does not build yet are kept from firing: no step
// is below a threshold of zero, and no run reaches 255
constexpr uint32_t kConvOff = 0x00FF0000u;
constexpr uint32_t kDivOff = 0x00FFFFFFu;
constexpr uint32_t kStarveOff = 0x00FFFFFFu;

// Lane pattern with lane mean zero: eight random values and their negatives
// on a random pairing of the lanes, one pair at the range edge
tic::CoefSet range_edge_set(Env& env);

int64_t lane_sum(const tic::CoefSet& set, tic::CoefKind kind);
uint32_t field(uint32_t value, int lsb, int width);
std::string at(const Env& env);

// What the test knows of each loop without the model
struct LoopView {
  uint32_t learned_updates = 0;
};

// Updates in TRACK from a loaded set, with the host's checks after each
class LoopRun {
 public:
  explicit LoopRun(Bench& bench_in)
      : bench(bench_in), env(bench_in.env), host(bench_in.host), apb(bench_in.apb) {
    apb.wait_limit = kLoopWaitLimit;
  }

  Bench& bench;
  Env& env;
  Host& host;
  Apb& apb;

  uint32_t log_windows = 12;
  uint32_t loop_enable = 7;
  uint32_t update_cfg() const {
    return log_windows | (loop_enable << TIC_UPDATE_CFG_LOOP_ENABLE_LSB);
  }

  // After a successful RESTORE every loop sits in its final gear
  bool restored = false;

  tic::CoefSet active;  // as the host last read it
  std::array<LoopView, tic::kLoops> loops{};
  uint32_t updates = 0;
  uint64_t bounded_reads = 0;

  const tic::LoopEngine& engine() const { return env.model.loop(); }
  const tic::Statistics& stats() const { return env.model.statistics(); }

  // Loads `set` in FOREGROUND, commits it and enters TRACK
  void start(const tic::CoefSet& set) {
    host.write(TIC_REG_UPDATE_CFG, update_cfg());
    host.write(TIC_REG_CONV_CFG, kConvOff);
    host.write(TIC_REG_DIV_CFG, kDivOff);
    host.write(TIC_REG_STARVE_LIMIT, kStarveOff);
    host.write(TIC_REG_IRQ_ENABLE, TIC_IRQ_UPDATE_DONE);
    host.set_mode(TIC_MODE_FOREGROUND);
    host.load_shadow(set);
    host.command(TIC_CMD_COMMIT);
    env.step(8);
    host.expect_bank(true, set, "loaded set");
    active = set;
    host.set_mode(TIC_MODE_TRACK);
  }

  // Steps until the last window of the accumulation in progress
  uint64_t run_to_last_window() {
    const uint64_t limit = env.cycle() + 400'000;
    while (!stats().ended()) {
      if (env.cycle() > limit) fail(at(env) + "no accumulation ended in 400000 cycles");
      env.step();
    }
    return stats().last_window();
  }

  // Random SHADOW, HEALTH and GEAR reads while the engine runs, which may
  // show either value
  void read_during_update(uint64_t until) {
    while (env.cycle() + 4 < until) {
      const uint64_t pick = env.uniform(0, 3);
      if (pick == 0) {
        host.read(kHealthRegs[env.uniform(0, 2)]);
      } else if (pick == 1) {
        host.read(TIC_REG_GEAR);
      } else {
        host.read(coef_addr(false, kKinds[env.uniform(0, 2)],
                            static_cast<int>(env.uniform(0, tic::kLanes - 1))));
      }
      env.step(env.uniform(0, 120));
    }
  }

  // Steps through the commit of the update in progress and its window
  void finish_update() {
    const uint64_t limit = env.cycle() + 400'000;
    while (engine().update_count() <= updates || engine().busy()) {
      if (env.cycle() > limit) fail(at(env) + "no loop commit in 400000 cycles");
      env.step();
    }
  }

  // The host's view after an update: every register the update changes,
  // read through the bus and compared with the model by the harness, then
  // checked against rules that need no model
  std::array<uint32_t, tic::kLoops> check_update(const std::string& what) {
    ++updates;
    const tic::CoefSet before = active;
    const uint32_t count = host.read(TIC_REG_UPDATE_COUNT);
    const uint32_t gear = host.read(TIC_REG_GEAR);
    const uint32_t status = host.read(TIC_REG_STATUS);
    std::array<uint32_t, tic::kLoops> health{};
    for (int loop = 0; loop < tic::kLoops; ++loop) health[loop] = host.read(kHealthRegs[loop]);
    active = host.read_bank(true);
    host.expect_bank(false, active, what + ": shadow after the commit");

    if (count != updates) {
      fail(at(env) + what + ": UPDATE_COUNT " + std::to_string(count) + ", expected " +
           std::to_string(updates));
    }
    if (status & (TIC_STATUS_UPDATE_BUSY | TIC_STATUS_COMMIT_BUSY)) {
      fail(at(env) + what + ": STATUS " + hex(status) + " still busy");
    }

    std::string report = what + ":";
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      const tic::CoefKind kind = kKinds[loop];
      const bool learned = health[loop] & TIC_HEALTH_LEARNED;
      const uint32_t reason = field(health[loop], TIC_HEALTH_REASON_LSB, 4);
      const bool clamped = health[loop] & TIC_HEALTH_CLAMPED;
      const uint32_t last_step = field(health[loop], TIC_HEALTH_LAST_STEP_LSB, 16);
      const bool enabled = (loop_enable >> loop) & 1u;
      if (learned != (reason == 0)) fail(at(env) + what + ": LEARNED and REASON disagree");
      if (!enabled && reason != tic::kReasonDisabled) {
        fail(at(env) + what + ": disabled " + kLoopNames[loop] + " loop shows REASON " +
             std::to_string(reason));
      }

      if (learned) {
        ++loops[loop].learned_updates;
        if (last_step > 1024) fail(at(env) + what + ": LAST_STEP above STEP_MAX");

        // Zero-sum rule, unless a lane sits at its clamp
        if (!clamped && lane_sum(active, kind) != 0) {
          fail(at(env) + what + ": " + kLoopNames[loop] + " lane sum " +
               std::to_string(lane_sum(active, kind)) + " after a learned update");
        }
        for (int lane = 0; lane < tic::kLanes; ++lane) {
          const int64_t moved = coef_value(active, kind, lane) - coef_value(before, kind, lane);
          if (std::llabs(moved) > 2 * static_cast<int64_t>(last_step) + 1) {
            fail(at(env) + what + ": " + kLoopNames[loop] + " lane " + std::to_string(lane) +
                 " moved by " + std::to_string(moved) + " with LAST_STEP " +
                 std::to_string(last_step));
          }
        }
      } else {
        for (int lane = 0; lane < tic::kLanes; ++lane) {
          if (coef_value(active, kind, lane) != coef_value(before, kind, lane)) {
            fail(at(env) + what + ": frozen " + kLoopNames[loop] + " loop moved lane " +
                 std::to_string(lane));
          }
        }
      }

      // UPDATES counts learned updates, and the reset schedule changes gear
      // every four of them up to its final gear
      const uint32_t learned_updates = loops[loop].learned_updates;
      if (field(health[loop], TIC_HEALTH_UPDATES_LSB, 8) != std::min(learned_updates, 255u)) {
        fail(at(env) + what + ": " + kLoopNames[loop] + " UPDATES is not the learned count " +
             std::to_string(learned_updates));
      }
      const uint32_t final_gear = loop == 0 ? 5 : 6;
      const uint32_t expected_gear =
          restored ? final_gear : std::min(learned_updates / 4, final_gear);
      if (field(gear, 8 * loop, 5) != expected_gear) {
        fail(at(env) + what + ": GEAR " + hex(gear) + " after " +
             std::to_string(learned_updates) + " learned " + kLoopNames[loop] + " updates");
      }
      char text[96];
      std::snprintf(text, sizeof text, " %s reason %u step %u%s", kLoopNames[loop], reason,
                    last_step, clamped ? " clamped" : "");
      report += text;
    }
    std::printf("%s\n", report.c_str());
    std::fflush(stdout);
    return health;
  }

  // One update from the end of the accumulation in progress to its checks
  void update(const std::string& what, bool reads = true) {
    const uint64_t n_last = run_to_last_window();
    if (reads) read_during_update(n_last + tic::kLoopCommitDelay);
    finish_update();
    check_update(what);
  }

  void report(const char* name) const {
    std::printf("%s: %u updates, learned %u/%u/%u, %llu reads inside an update bounded\n", name,
                updates, loops[0].learned_updates, loops[1].learned_updates,
                loops[2].learned_updates,
                static_cast<unsigned long long>(env.loop_bounded_reads()));
    std::fflush(stdout);
  }
};

}  // namespace tb
