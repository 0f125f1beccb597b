#include "tb_loop.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace tb {

namespace {

constexpr double kTwoPi = 6.283185307179586;
constexpr uint32_t kMonitorIrqs = 0x077u;
constexpr uint32_t kLastStepMax = 65535;

struct MonitorFields {
  uint32_t threshold;
  uint32_t count;
};

MonitorFields monitor_fields(uint32_t value) {
  return {field(value, TIC_MONITOR_THRESHOLD_LSB, 16), field(value, TIC_MONITOR_COUNT_LSB, 8)};
}

// One learned update as the monitor rule has it. Returns true on a rise.
bool advance_monitor(uint32_t& run, bool& flag, bool hit, uint32_t count) {
  const bool before = flag;
  run = hit ? std::min(run + 1, 255u) : 0u;
  flag = run >= count;
  return flag && !before;
}

}  // namespace

const char* const kLoopNames[tic::kLoops] = {"offset", "gain", "skew"};
const uint32_t kHealthRegs[tic::kLoops] = {TIC_REG_HEALTH_OFFSET, TIC_REG_HEALTH_GAIN,
                                           TIC_REG_HEALTH_SKEW};

// Edges of the specified correction range: 32 LSB, 3 % and 1 ps
const LoopEdges kRangeEdge = {{2048, 1966, 1510}};

ToneSource::ToneSource(Bench& bench) : env_(bench.env) {
  bench.adc.enabled = false;
  phase_ = kTwoPi * std::uniform_real_distribution<double>(0.0, 1.0)(env_.rng);
  id_ = env_.add_driver([this](Env&) { next(); });
}

ToneSource::~ToneSource() { env_.remove(id_); }

void ToneSource::next() {
  if (!enabled) return;
  tic::PortIn& in = env_.in;
  in.adc_valid = true;
  in.rx_window = rx_open;
  in.agc_step = false;
  for (int k = 0; k < tic::kLanes; ++k) {
    const double m = static_cast<double>(sample_++);
    const double x = amplitude * (1.0 + lane_gain[k]) *
                         std::sin(kTwoPi * frequency * (m + lane_delay[k]) + phase_) +
                     lane_offset[k] + static_cast<double>(env_.uniform_signed(-3, 3));
    in.adc[k] =
        static_cast<int32_t>(std::clamp(std::lround(x), long{kSampleMin}, long{kSampleMax}));
  }
}

tic::CoefSet paired_set(Env& env, const LoopEdges& edge) {
  tic::CoefSet set;
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    std::array<int, tic::kLanes> lanes{};
    for (int lane = 0; lane < tic::kLanes; ++lane) lanes[lane] = lane;
    std::shuffle(lanes.begin(), lanes.end(), env.rng);
    for (int pair = 0; pair < tic::kLanes / 2; ++pair) {
      const int32_t value = pair == 0 ? edge[loop]
                                      : static_cast<int32_t>(
                                            env.uniform_signed(-edge[loop], edge[loop]));
      set_coef(set, kLoopKinds[loop], lanes[2 * pair], value);
      set_coef(set, kLoopKinds[loop], lanes[2 * pair + 1], -value);
    }
  }
  return set;
}

tic::CoefSet range_edge_set(Env& env) { return paired_set(env, kRangeEdge); }

int64_t lane_sum(const tic::CoefSet& set, tic::CoefKind kind) {
  int64_t total = 0;
  for (int lane = 0; lane < tic::kLanes; ++lane) total += coef_value(set, kind, lane);
  return total;
}

uint32_t field(uint32_t value, int lsb, int width) {
  return (value >> lsb) & ((1u << width) - 1u);
}

std::string at(const Env& env) { return "cycle " + std::to_string(env.last().number) + ": "; }

LoopRun::LoopRun(Bench& bench_in)
    : bench(bench_in), env(bench_in.env), host(bench_in.host), apb(bench_in.apb),
      source(bench_in) {
  apb.wait_limit = kLoopWaitLimit;
}

void LoopRun::write_monitors(uint32_t conv, uint32_t div) {
  const uint64_t conv_done = host.write(TIC_REG_CONV_CFG, conv).done;
  MonitorConfig config = monitors_at(conv_done + 1);
  config.conv = conv;
  monitor_writes_.emplace_back(conv_done, config);
  const uint64_t div_done = host.write(TIC_REG_DIV_CFG, div).done;
  config.div = div;
  monitor_writes_.emplace_back(div_done, config);
}

// A write that completes in cycle c is in force from c+1
MonitorConfig LoopRun::monitors_at(uint64_t cycle) const {
  MonitorConfig config;
  for (const auto& write : monitor_writes_) {
    if (write.first < cycle) config = write.second;
  }
  return config;
}

void LoopRun::start(const tic::CoefSet& set) {
  host.write(TIC_REG_UPDATE_CFG, update_cfg());
  host.write(TIC_REG_IRQ_ENABLE, irq_enable);
  host.write(TIC_REG_IRQ_STATUS, TIC_IRQ_MASK);
  host.set_mode(TIC_MODE_FOREGROUND);
  host.load_shadow(set);
  host.command(TIC_CMD_COMMIT);
  env.step(8);
  host.expect_bank(true, set, "loaded set");
  active = set;
  host.set_mode(TIC_MODE_TRACK);
}

uint64_t LoopRun::run_to_last_window() {
  const uint64_t limit = env.cycle() + 400'000;
  while (!stats().ended()) {
    if (env.cycle() > limit) fail(at(env) + "no accumulation ended in 400000 cycles");
    env.step();
  }
  return stats().last_window();
}

void LoopRun::read_during_update(uint64_t until) {
  while (env.cycle() + 4 < until) {
    const uint64_t pick = env.uniform(0, 3);
    if (pick == 0) {
      host.read(kHealthRegs[env.uniform(0, 2)]);
    } else if (pick == 1) {
      host.read(TIC_REG_GEAR);
    } else {
      host.read(coef_addr(false, kLoopKinds[env.uniform(0, 2)],
                          static_cast<int>(env.uniform(0, tic::kLanes - 1))));
    }
    env.step(env.uniform(0, 120));
  }
}

void LoopRun::finish_update() {
  const uint64_t limit = env.cycle() + 400'000;
  while (engine().update_count() <= updates || engine().busy()) {
    if (env.cycle() > limit) fail(at(env) + "no loop commit in 400000 cycles");
    env.step();
  }
}

std::array<uint32_t, tic::kLoops> LoopRun::check_update(const std::string& what) {
  ++updates;
  const tic::CoefSet before = active;
  const MonitorConfig monitors = monitors_at(engine().update_start() + tic::kReadMonitors);
  const MonitorFields conv = monitor_fields(monitors.conv);
  const MonitorFields div = monitor_fields(monitors.div);
  const uint32_t count = host.read(TIC_REG_UPDATE_COUNT);
  const uint32_t gear = host.read(TIC_REG_GEAR);
  const uint32_t status = host.read(TIC_REG_STATUS);
  irq_status = host.read(TIC_REG_IRQ_STATUS);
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

  uint32_t expected_irq = TIC_IRQ_UPDATE_DONE;
  rises = {};
  std::string report = what + ":";
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    const tic::CoefKind kind = kLoopKinds[loop];
    LoopView& view = loops[loop];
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
      ++view.learned_updates;

      // Zero-sum rule
      if (lane_sum(active, kind) != 0) {
        fail(at(env) + what + ": " + kLoopNames[loop] + " lane sum " +
             std::to_string(lane_sum(active, kind)) + " after a learned update");
      }

      // Each lane moves by its step and the zero-sum correction, which also
      // takes out the lane mean of the set before. A clamped lane keeps only
      // part of its share, so the others may take up to the whole sum of the
      // stepped vector.
      const int64_t step = last_step;
      const int64_t sum_before = std::llabs(lane_sum(before, kind));
      const int64_t move_limit = clamped ? 17 * step + sum_before
                                         : 2 * step + 1 + (sum_before + 15) / 16;
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        const int64_t moved = coef_value(active, kind, lane) - coef_value(before, kind, lane);
        if (std::llabs(moved) > move_limit) {
          fail(at(env) + what + ": " + kLoopNames[loop] + " lane " + std::to_string(lane) +
               " moved by " + std::to_string(moved) + " with LAST_STEP " +
               std::to_string(last_step));
        }
      }

      // Monitors from LAST_STEP and CLAMPED. A LAST_STEP at its saturation
      // value is above every DIV_THRESHOLD but the largest.
      bool diverge_hit = last_step > div.threshold || clamped;
      if (last_step == kLastStepMax && div.threshold == kLastStepMax) {
        diverge_hit = (health[loop] & TIC_HEALTH_DIVERGED) != 0;
      }
      if (advance_monitor(view.converged_run, view.converged, last_step < conv.threshold,
                          conv.count)) {
        rises[loop] |= TIC_IRQ_CONVERGED(loop);
      }
      if (advance_monitor(view.diverged_run, view.diverged, diverge_hit, div.count)) {
        rises[loop] |= TIC_IRQ_DIVERGED(loop);
      }
      expected_irq |= rises[loop];
    } else {
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        if (coef_value(active, kind, lane) != coef_value(before, kind, lane)) {
          fail(at(env) + what + ": frozen " + kLoopNames[loop] + " loop moved lane " +
               std::to_string(lane));
        }
      }
    }
    if (((health[loop] & TIC_HEALTH_CONVERGED) != 0) != view.converged ||
        ((health[loop] & TIC_HEALTH_DIVERGED) != 0) != view.diverged) {
      fail(at(env) + what + ": " + kLoopNames[loop] + " HEALTH " + hex(health[loop]) +
           ", expected CONVERGED " + std::to_string(view.converged) + " and DIVERGED " +
           std::to_string(view.diverged) + " after runs of " +
           std::to_string(view.converged_run) + " and " + std::to_string(view.diverged_run));
    }

    // UPDATES counts learned updates, and the gear follows the schedule
    const uint32_t learned_updates = view.learned_updates;
    if (field(health[loop], TIC_HEALTH_UPDATES_LSB, 8) != std::min(learned_updates, 255u)) {
      fail(at(env) + what + ": " + kLoopNames[loop] + " UPDATES is not the learned count " +
           std::to_string(learned_updates));
    }
    const uint32_t want_gear =
        restored || (final_gear_only && learned_updates > 0)
            ? final_gear[loop]
            : (final_gear_only ? 0u : std::min(learned_updates / 4, final_gear[loop]));
    if (field(gear, 8 * loop, 5) != want_gear) {
      fail(at(env) + what + ": GEAR " + hex(gear) + " after " + std::to_string(learned_updates) +
           " learned " + kLoopNames[loop] + " updates");
    }
    char text[128];
    std::snprintf(text, sizeof text, " %s reason %u step %u%s%s%s", kLoopNames[loop], reason,
                  last_step, clamped ? " clamped" : "", view.converged ? " converged" : "",
                  view.diverged ? " diverged" : "");
    report += text;
  }

  // The monitor bits and UPDATE_DONE hold this update's events only
  if (check_irq) {
    const uint32_t mask = kMonitorIrqs | TIC_IRQ_UPDATE_DONE;
    if ((irq_status & mask) != expected_irq) {
      fail(at(env) + what + ": IRQ_STATUS " + hex(irq_status) + ", expected " +
           hex(expected_irq) + " in its monitor and UPDATE_DONE bits");
    }
    host.write(TIC_REG_IRQ_STATUS, irq_status & mask);
  }
  std::printf("%s\n", report.c_str());
  std::fflush(stdout);
  last_health = health;
  return health;
}

std::array<uint32_t, tic::kLoops> LoopRun::update(const std::string& what, bool reads) {
  const uint64_t n_last = run_to_last_window();
  if (reads) read_during_update(n_last + tic::kLoopCommitDelay);
  finish_update();
  return check_update(what);
}

void LoopRun::forget() {
  updates = 0;
  loops = {};
  last_health = {};
  restored = false;
}

void LoopRun::forget_all() {
  forget();
  monitor_writes_.clear();
  monitor_writes_.emplace_back(env.cycle(), MonitorConfig{});
}

void LoopRun::report(const char* name) const {
  std::printf("%s: %u updates, learned %u/%u/%u, %llu reads inside an update bounded\n", name,
              updates, loops[0].learned_updates, loops[1].learned_updates,
              loops[2].learned_updates,
              static_cast<unsigned long long>(env.loop_bounded_reads()));
  std::fflush(stdout);
}

}  // namespace tb
