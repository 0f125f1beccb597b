// Tone source and update runner shared by the loop and monitor tests
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"
#include "tic_loop_model.h"
#include "tic_regs.h"
#include "tic_stats_model.h"

namespace tb {

constexpr tic::CoefKind kLoopKinds[tic::kLoops] = {tic::kOffset, tic::kGain, tic::kSkew};
extern const char* const kLoopNames[tic::kLoops];
extern const uint32_t kHealthRegs[tic::kLoops];

// The engine may hold a coefficient read for its bank reads, for up to the
// length of an update
constexpr int kLoopWaitLimit = 1100;

// A tone near 0.13 fs with a little noise, and the receive window held open.
// Each lane may carry an offset (in input LSB) and a gain error of its own,
// which a test can change at any time.
class ToneSource {
 public:
  explicit ToneSource(Bench& bench);
  ~ToneSource();
  ToneSource(const ToneSource&) = delete;
  ToneSource& operator=(const ToneSource&) = delete;

  double amplitude = 0.89 * 2047.0;  // -1 dBFS
  double frequency = 0.13 + 1.4e-5;
  std::array<double, tic::kLanes> lane_offset{};
  std::array<double, tic::kLanes> lane_gain{};
  std::array<double, tic::kLanes> lane_delay{};  // in sample periods
  bool rx_open = true;

  // A test that drives the ports itself turns the tone off
  bool enabled = true;

 private:
  void next();

  Env& env_;
  int id_;
  uint64_t sample_ = 0;
  double phase_ = 0.0;
};

// Lane pattern with lane mean zero: eight random values and their negatives
// on a random pairing of the lanes, one pair at `edge` of each loop
using LoopEdges = std::array<int32_t, tic::kLoops>;
extern const LoopEdges kRangeEdge;
tic::CoefSet paired_set(Env& env, const LoopEdges& edge);
tic::CoefSet range_edge_set(Env& env);

int64_t lane_sum(const tic::CoefSet& set, tic::CoefKind kind);
uint32_t field(uint32_t value, int lsb, int width);
std::string at(const Env& env);

// What the test knows of each loop without the model
struct LoopView {
  uint32_t learned_updates = 0;
  uint32_t converged_run = 0;
  uint32_t diverged_run = 0;
  bool converged = false;
  bool diverged = false;
};

// Thresholds and counts of the monitors, as the test wrote them
struct MonitorConfig {
  uint32_t conv = TIC_RESET_CONV_CFG;
  uint32_t div = TIC_RESET_DIV_CFG;
};

// Updates in TRACK from a loaded set, with the host's checks after each
class LoopRun {
 public:
  explicit LoopRun(Bench& bench_in);

  Bench& bench;
  Env& env;
  Host& host;
  Apb& apb;
  ToneSource source;

  uint32_t log_windows = 12;
  uint32_t loop_enable = 7;
  uint32_t update_cfg() const {
    return log_windows | (loop_enable << TIC_UPDATE_CFG_LOOP_ENABLE_LSB);
  }
  uint32_t irq_enable = TIC_IRQ_UPDATE_DONE;

  // Gear schedule the checks expect: the reset schedule, or every loop in
  // its final gear from the start (GEAR_UPDATES = 0)
  bool final_gear_only = false;
  std::array<uint32_t, tic::kLoops> final_gear{{5, 6, 6}};

  // A successful RESTORE put every loop in its final gear
  bool restored = false;

  // The monitor bits of IRQ_STATUS are checked and cleared after every
  // update unless a test handles them itself
  bool check_irq = true;

  tic::CoefSet active;  // as the host last read it
  std::array<LoopView, tic::kLoops> loops{};
  uint32_t updates = 0;
  std::array<uint32_t, tic::kLoops> rises{};  // IRQ bits set by the last update
  uint32_t irq_status = 0;                     // IRQ_STATUS read after it
  std::array<uint32_t, tic::kLoops> last_health{};

  const tic::LoopEngine& engine() const { return env.model.loop(); }
  const tic::Statistics& stats() const { return env.model.statistics(); }

  // CONV_CFG and DIV_CFG writes, with the cycle each takes effect
  void write_monitors(uint32_t conv, uint32_t div);
  MonitorConfig monitors_at(uint64_t cycle) const;

  // Loads `set` in FOREGROUND, commits it and enters TRACK
  void start(const tic::CoefSet& set);

  // Steps until the last window of the accumulation in progress
  uint64_t run_to_last_window();

  // Random SHADOW, HEALTH and GEAR reads while the engine runs
  void read_during_update(uint64_t until);

  // Steps through the commit of the update in progress and its window
  void finish_update();

  // The host's view after an update, checked against rules that need no
  // model. Returns the three HEALTH registers.
  std::array<uint32_t, tic::kLoops> check_update(const std::string& what);

  // One update from the end of the accumulation in progress to its checks
  std::array<uint32_t, tic::kLoops> update(const std::string& what, bool reads = true);

  // After a soft reset clears the calibration state, and after rst_n, which
  // also returns CONV_CFG and DIV_CFG to their reset values
  void forget();
  void forget_all();

  void report(const char* name) const;

 private:
  std::vector<std::pair<uint64_t, MonitorConfig>> monitor_writes_;
};

}  // namespace tb
