// Monitor, interrupt, starvation and power-cycle tests
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_check.h"
#include "tb_loop.h"
#include "tb_tracker.h"

namespace tb {

namespace {

constexpr uint32_t kStepRegs[tic::kLoops] = {TIC_REG_OFFSET_STEP, TIC_REG_GAIN_STEP,
                                             TIC_REG_SKEW_STEP};
constexpr uint32_t kMonitorIrqs = 0x077u;
constexpr uint64_t kStarveUnit = 1024;

// A tone clear of k·fs/32, where the skew loop settles to small steps too
constexpr double kQuietTone = 0.21 + 1.4e-5;

// Small lane patterns, about 2 LSB of offset, 0.1 % of gain and 0.05 ps
constexpr LoopEdges kSmallEdge = {{128, 66, 76}};

uint32_t step_register(uint32_t shift_start, uint32_t shift_final, uint32_t gear_updates) {
  return shift_start << TIC_STEP_SHIFT_START_LSB | shift_final << TIC_STEP_SHIFT_FINAL_LSB |
         gear_updates << TIC_STEP_GEAR_UPDATES_LSB;
}

uint32_t monitor_register(uint32_t threshold, uint32_t count) {
  return threshold << TIC_MONITOR_THRESHOLD_LSB | count << TIC_MONITOR_COUNT_LSB;
}

// Every loop in its final gear from the first update (GEAR_UPDATES = 0)
void final_gear_from_start(LoopRun& run, const std::array<uint32_t, tic::kLoops>& shift_final) {
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    run.host.write(kStepRegs[loop], step_register(1, shift_final[loop], 0));
    run.final_gear[loop] = shift_final[loop] - 1;
  }
  run.final_gear_only = true;
}

bool converged(uint32_t health) { return (health & TIC_HEALTH_CONVERGED) != 0; }
bool diverged(uint32_t health) { return (health & TIC_HEALTH_DIVERGED) != 0; }

// IRQ_STATUS taken in the commit cycle a and in a+3 of one update
struct CommitReads {
  uint64_t a = 0;
  uint32_t in_a = 0;
  uint32_t after_a = 0;
};

CommitReads update_with_reads(LoopRun& run, const std::string& what) {
  CommitReads reads;
  reads.a = run.run_to_last_window() + tic::kLoopCommitDelay;
  run.apb.start_at = reads.a - 1;
  const ApbResult early = run.apb.read(TIC_REG_IRQ_STATUS);
  run.apb.start_at = reads.a + 2;
  const ApbResult late = run.apb.read(TIC_REG_IRQ_STATUS);
  if (early.done != reads.a + 1 || late.done != reads.a + 4) {
    fail(at(run.env) + what + ": IRQ_STATUS reads around the commit in " +
         std::to_string(reads.a) + " completed in " + std::to_string(early.done) + " and " +
         std::to_string(late.done));
  }
  reads.in_a = early.data;
  reads.after_a = late.data;
  run.finish_update();
  if (run.engine().commit_cycle() != reads.a) fail(at(run.env) + what + ": commit not in a");
  run.check_update(what);
  return reads;
}

// A rise of a monitor shows in IRQ_STATUS from a+1, and only with the update
void expect_rise(const CommitReads& reads, uint32_t bit, const std::string& what) {
  if ((reads.in_a & bit) != 0 || (reads.after_a & bit) == 0) {
    fail(what + ": IRQ_STATUS reads " + hex(reads.in_a) + " in a = " + std::to_string(reads.a) +
         " and " + hex(reads.after_a) + " in a+3, expected bit " + hex(bit) +
         " set at the end of a");
  }
}

}  // namespace

// The offset loop converges on small mismatch, loses CONVERGED when one
// lane's offset steps in the converter and converges again, at the reset
// CONV_CFG and DIV_CFG
void test_monitor_step(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.source.frequency = kQuietTone;
  final_gear_from_start(run, {{2, 7, 7}});
  run.start(paired_set(env, kSmallEdge));
  const uint32_t bit = TIC_IRQ_CONVERGED(TIC_LOOP_OFFSET);
  int update = 0;
  auto next = [&](const std::string& phase) {
    return update_with_reads(run, phase + " update " + std::to_string(++update));
  };

  // Converged within a few updates of the small mismatch
  int rises = 0;
  while (!converged(run.last_health[TIC_LOOP_OFFSET])) {
    if (update == 8) fail("offset loop not converged after 8 updates of a small mismatch");
    const CommitReads reads = next("settling");
    if (converged(run.last_health[TIC_LOOP_OFFSET])) {
      expect_rise(reads, bit, "first convergence");
      ++rises;
    }
  }

  // An 8 LSB offset step on one lane: a step of 120 or more at SHIFT 2
  const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
  const double jump = env.chance(0.5) ? 8.0 : -8.0;
  run.source.lane_offset[lane] += jump;
  std::printf("offset of lane %d stepped by %+.0f LSB\n", lane, jump);
  const CommitReads fall = next("stepped");
  if (converged(run.last_health[TIC_LOOP_OFFSET])) {
    fail("CONVERGED still set after the offset step, LAST_STEP " +
         std::to_string(field(run.last_health[TIC_LOOP_OFFSET], TIC_HEALTH_LAST_STEP_LSB, 16)));
  }
  if (fall.after_a & bit) fail("IRQ_STATUS.CONVERGED set when the flag fell");

  // Converged again, with the interrupt bit on the rise
  const int limit = update + 12;
  while (!converged(run.last_health[TIC_LOOP_OFFSET])) {
    if (update == limit) fail("offset loop not converged again within 12 updates of the step");
    const CommitReads reads = next("recovering");
    if (converged(run.last_health[TIC_LOOP_OFFSET])) {
      expect_rise(reads, bit, "second convergence");
      ++rises;
    }
  }
  if (rises != 2) fail("CONVERGED rose " + std::to_string(rises) + " times, expected 2");
  run.report("monitor_step");
}


// A wrong-sign gain: one lane of the converter moves its gain against twice
// the lane's gain coefficient, so the gain loop runs that lane to its clamp.
// DIVERGED rises after eight clamped updates at the reset DIV_CFG, with
// IRQ_STATUS.DIVERGED and irq, which is enabled for the diverged bits only.
void test_monitor_diverge(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  constexpr double kLaneGain = 0.01;
  constexpr double kGainLsb = 1.0 / 65536.0;
  const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
  const uint32_t bit = TIC_IRQ_DIVERGED(TIC_LOOP_GAIN);
  run.irq_enable = TIC_IRQ_DIVERGED(0) | TIC_IRQ_DIVERGED(1) | TIC_IRQ_DIVERGED(2);
  run.source.lane_gain[lane] = kLaneGain;

  bool irq_seen = false;
  uint64_t irq_from = 0;
  const int watch = env.add_monitor([&](Env& e) {
    if (!irq_seen && e.last().seen.irq) {
      irq_seen = true;
      irq_from = e.last().number;
    }
  });

  run.start(tic::CoefSet{});
  int update = 0;
  uint32_t clamped_updates = 0;
  CommitReads rise;
  while (!diverged(run.last_health[TIC_LOOP_GAIN])) {
    if (update == 16) fail("gain loop not diverged within 16 updates");
    rise = update_with_reads(run, "update " + std::to_string(++update));
    const int32_t gain = coef_value(run.active, tic::kGain, lane);
    run.source.lane_gain[lane] = kLaneGain - 2.0 * gain * kGainLsb;
    if (run.last_health[TIC_LOOP_GAIN] & TIC_HEALTH_CLAMPED) ++clamped_updates;
    if (irq_seen && !diverged(run.last_health[TIC_LOOP_GAIN])) {
      fail("irq high in cycle " + std::to_string(irq_from) + " before any loop diverged");
    }
  }
  expect_rise(rise, bit, "divergence");
  if (coef_value(run.active, tic::kGain, lane) != coef_min(tic::kGain)) {
    fail("gain of lane " + std::to_string(lane) + " reads " +
         std::to_string(coef_value(run.active, tic::kGain, lane)) + " when DIVERGED rose");
  }
  if (clamped_updates < 8) fail("DIVERGED rose after only " + std::to_string(clamped_updates) +
                                " clamped updates");
  if (!irq_seen || irq_from != rise.a + 2) {
    fail("irq first high in cycle " + (irq_seen ? std::to_string(irq_from) : "none") +
         ", expected a+2 = " + std::to_string(rise.a + 2));
  }

  // The update's checks cleared the bit: irq falls, and a flag that stays
  // up raises nothing more
  env.step(4);
  if (env.last().seen.irq) fail(at(env) + "irq still high after IRQ_STATUS was cleared");
  irq_seen = false;
  update_with_reads(run, "update " + std::to_string(++update) + ", still clamped");
  if (!diverged(run.last_health[TIC_LOOP_GAIN])) fail("DIVERGED fell while the lane is clamped");
  if (irq_seen) fail("irq rose again in cycle " + std::to_string(irq_from));
  env.remove(watch);
  run.report("monitor_diverge");
}

// A skew step beyond 65535: lane 5 of the converter half a sample late at
// 0.05 fs drives its skew error past 2^17, the skew loop steps at SHIFT 0
// against a SKEW_STEP_MAX of 65535, and leakage of c >>> 1 adds to the
// clamped step. LAST_STEP saturates at 65535 while the monitors see the
// whole step.
void test_monitor_last_step(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.source.frequency = 0.05 + 1.4e-5;
  run.source.lane_delay[5] = 0.5;
  run.host.write(kStepRegs[TIC_LOOP_OFFSET], step_register(1, 6, 0));
  run.host.write(kStepRegs[TIC_LOOP_GAIN], step_register(1, 7, 0));
  run.host.write(kStepRegs[TIC_LOOP_SKEW],
                 step_register(0, 0, 0) | 1u << TIC_STEP_LEAK_SHIFT_LSB);
  run.host.write(TIC_REG_SKEW_STEP_MAX, 65535);
  run.final_gear = {{5, 6, 0}};
  run.final_gear_only = true;
  tic::CoefSet loaded{};
  set_coef(loaded, tic::kSkew, 5, -1510);
  set_coef(loaded, tic::kSkew, 6, 1510);
  run.start(loaded);

  const auto health = run.update("update 1");
  const uint32_t largest = run.engine().last_result().largest_step[TIC_LOOP_SKEW];
  if (largest <= 65535) {
    fail("the stimulus gave a largest skew step of " + std::to_string(largest) +
         ", not above 65535");
  }
  const uint32_t last_step = field(health[TIC_LOOP_SKEW], TIC_HEALTH_LAST_STEP_LSB, 16);
  if (last_step != 65535) {
    fail("LAST_STEP reads " + std::to_string(last_step) + " after a step of " +
         std::to_string(largest));
  }
  if (!(health[TIC_LOOP_SKEW] & TIC_HEALTH_LEARNED)) fail("the skew loop did not learn");
  std::printf("monitor_last_step: largest skew step %u, LAST_STEP %u\n", largest, last_step);
  run.update("update 2");
  run.report("monitor_last_step");
}

// Small mismatch at the reset steps in their final gears: every loop
// converges and then keeps CONVERGED through the normal scatter of its
// steps, and DIVERGED never rises
void test_monitor_quiet(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.source.frequency = kQuietTone;
  final_gear_from_start(run, {{6, 7, 7}});
  run.start(paired_set(env, kSmallEdge));
  const int count = static_cast<int>(env.options.number("updates", 12));
  std::array<int, tic::kLoops> converged_at{{0, 0, 0}};
  std::array<uint32_t, tic::kLoops> largest{};
  for (int update = 1; update <= count; ++update) {
    const auto health = run.update("update " + std::to_string(update));
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      const std::string name = kLoopNames[loop];
      if (diverged(health[loop])) fail(name + " loop reports DIVERGED in update " +
                                       std::to_string(update));
      if (converged_at[loop] != 0 && !converged(health[loop])) {
        fail(name + " loop lost CONVERGED in update " + std::to_string(update) +
             " with LAST_STEP " +
             std::to_string(field(health[loop], TIC_HEALTH_LAST_STEP_LSB, 16)));
      }
      if (converged_at[loop] == 0 && converged(health[loop])) converged_at[loop] = update;
      if (converged_at[loop] != 0) {
        largest[loop] =
            std::max(largest[loop], field(health[loop], TIC_HEALTH_LAST_STEP_LSB, 16));
      }
    }
  }
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (converged_at[loop] == 0 || converged_at[loop] > count / 2) {
      fail(std::string(kLoopNames[loop]) + " loop converged only in update " +
           std::to_string(converged_at[loop]) + " of " + std::to_string(count));
    }
    std::printf("%s: converged in update %d, largest step after it %u\n", kLoopNames[loop],
                converged_at[loop], largest[loop]);
  }

  // A CONV_CFG write during an update moves no flag, and an update that has
  // already read its monitor fields keeps them. No step is below a
  // threshold of 0, so the next update clears every CONVERGED, with no
  // interrupt.
  const uint64_t n_last = run.run_to_last_window();
  run.apb.start_at =
      n_last + tic::kUpdateStartDelay + tic::kReadMonitors + env.uniform(0, 150);
  run.write_monitors(monitor_register(0, 4), TIC_RESET_DIV_CFG);
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (!converged(run.host.read(kHealthRegs[loop]))) fail("CONVERGED moved by a CONV_CFG write");
  }
  run.finish_update();
  run.check_update("update " + std::to_string(count + 1) + ", CONV_CFG written during it");
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (!converged(run.last_health[loop])) {
      fail(std::string(kLoopNames[loop]) + " loop took the new CONV_CFG in the update running");
    }
  }
  run.update("update " + std::to_string(count + 2) + ", CONV_THRESHOLD 0");
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (converged(run.last_health[loop])) {
      fail(std::string(kLoopNames[loop]) + " loop kept CONVERGED with CONV_THRESHOLD 0");
    }
  }
  run.report("monitor_quiet");
}

// A W1C write completing in the cycle of an event of its bit leaves the bit
// set, and one completing in another cycle clears it. With COUNT 0 both
// monitors rise at the first learned update after a soft reset.
void test_irq_same_cycle(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;
  LoopRun run(bench);
  run.check_irq = false;
  run.irq_enable = TIC_IRQ_MASK;
  run.write_monitors(monitor_register(64, 0), monitor_register(1024, 0));
  run.start(range_edge_set(env));
  const uint32_t mask = kMonitorIrqs | TIC_IRQ_UPDATE_DONE;

  // UPDATE_DONE and both monitor bits of every loop that learned
  auto events = [&]() {
    uint32_t bits = TIC_IRQ_UPDATE_DONE;
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      if (run.last_health[loop] & TIC_HEALTH_LEARNED) {
        bits |= TIC_IRQ_CONVERGED(loop) | TIC_IRQ_DIVERGED(loop);
      }
    }
    return bits;
  };
  auto clear_at = [&](uint64_t done, const std::string& what) {
    apb.start_at = done - 1;
    const ApbResult clear = apb.write(TIC_REG_IRQ_STATUS, mask);
    if (clear.done != done || clear.error) {
      fail(at(env) + what + ": W1C completed in " + std::to_string(clear.done) + ", not " +
           std::to_string(done));
    }
  };
  auto soft_reset = [&]() {
    const uint32_t before = host.read(TIC_REG_IRQ_STATUS);
    host.command(TIC_CMD_SOFT_RESET);
    run.forget();
    host.expect_read(TIC_REG_IRQ_STATUS, before, "IRQ_STATUS across a soft reset");
  };

  // W1C in the commit cycle a itself
  uint64_t a = run.run_to_last_window() + tic::kLoopCommitDelay;
  clear_at(a, "update 1");
  run.finish_update();
  run.check_update("update 1, W1C in a");
  if ((run.irq_status & mask) != events()) {
    fail("IRQ_STATUS " + hex(run.irq_status) + " after a W1C in the cycle of its events, expected " +
         hex(events()));
  }

  // W1C in a-1 clears the old bits, and the events of a set them again
  soft_reset();
  a = run.run_to_last_window() + tic::kLoopCommitDelay;
  clear_at(a - 1, "update 2");
  apb.start_at = a;
  const ApbResult after = apb.read(TIC_REG_IRQ_STATUS);
  run.finish_update();
  run.check_update("update 2, W1C in a-1");
  if ((after.data & mask) != events()) {
    fail("IRQ_STATUS " + hex(after.data) + " taken in a+1 after a W1C in a-1, expected " +
         hex(events()));
  }
  host.write(TIC_REG_IRQ_STATUS, mask);
  if (host.read(TIC_REG_IRQ_STATUS) & mask) fail("W1C between events left bits set");

  // W1C in a+1 clears the events of a
  soft_reset();
  a = run.run_to_last_window() + tic::kLoopCommitDelay;
  clear_at(a + 1, "update 3");
  run.finish_update();
  run.check_update("update 3, W1C in a+1");
  if (run.irq_status & mask) {
    fail("IRQ_STATUS " + hex(run.irq_status) + " after a W1C in a+1, expected the bits clear");
  }

  // STARVED every 1024 cycles with the receive window closed, counted from
  // the soft reset that acts at the end of cycle r
  host.write(TIC_REG_STARVE_LIMIT, 1);
  run.source.rx_open = false;
  const uint64_t r = host.command(TIC_CMD_SOFT_RESET).done + 1;
  run.forget();
  auto starved_clear_at = [&](uint64_t done, const std::string& what) {
    apb.start_at = done - 1;
    const ApbResult clear = apb.write(TIC_REG_IRQ_STATUS, TIC_IRQ_STARVED);
    if (clear.done != done) fail(at(env) + what + ": W1C of STARVED not in cycle " +
                                 std::to_string(done));
    return (host.read(TIC_REG_IRQ_STATUS) & TIC_IRQ_STARVED) != 0;
  };
  if (!starved_clear_at(r + kStarveUnit, "first STARVED")) {
    fail("STARVED cleared by a W1C in the cycle of its event");
  }
  if (starved_clear_at(r + 2 * kStarveUnit + 1, "second STARVED")) {
    fail("STARVED still set after a W1C in the cycle after its event");
  }
  if (!starved_clear_at(r + 3 * kStarveUnit - 1, "third STARVED")) {
    fail("STARVED not set by the event after a W1C in the cycle before it");
  }
  run.report("irq_same_cycle");
}

// Small STARVE_LIMIT in TRACK with no accumulation able to complete:
// STARVED at the end of every cycle r + k * STARVE_LIMIT * 1024 after the
// accumulation start r, restarted by a soft reset, by entering TRACK and by
// the loop's commit, and never with STARVE_LIMIT 0. irq is enabled for
// STARVED only, so it rises two cycles after each event.
void test_starve(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  ToneSource source(bench);
  source.rx_open = false;
  bench.apb.wait_limit = kLoopWaitLimit;
  const uint64_t limit = env.options.number("starve_limit", env.uniform(1, 3));
  uint64_t period = limit * kStarveUnit;

  std::vector<uint64_t> rises;
  bool irq_before = false;
  const int watch = env.add_monitor([&](Env& e) {
    const bool irq = e.last().seen.irq;
    if (irq && !irq_before) rises.push_back(e.last().number);
    irq_before = irq;
  });
  size_t checked = 0;

  // Steps past `event` and checks that irq rose in event + 2 and at no
  // other cycle since the last check, then clears STARVED
  auto expect_event = [&](uint64_t event, const std::string& what) {
    if (env.cycle() > event) fail(what + ": testbench reached cycle " + std::to_string(event) +
                                  " late");
    env.step(event + 3 - env.cycle());
    if (rises.size() != checked + 1 || rises.back() != event + 2) {
      std::string seen;
      for (size_t i = checked; i < rises.size(); ++i) seen += " " + std::to_string(rises[i]);
      fail(what + ": irq expected to rise in cycle " + std::to_string(event + 2) +
           ", rose in" + (seen.empty() ? " none" : seen));
    }
    checked = rises.size();
    host.write(TIC_REG_IRQ_STATUS, TIC_IRQ_STARVED);
  };
  auto expect_quiet = [&](uint64_t cycles, const std::string& what) {
    env.step(cycles);
    if (rises.size() != checked) {
      fail(what + ": irq rose in cycle " + std::to_string(rises.back()));
    }
  };

  host.write(TIC_REG_IRQ_ENABLE, TIC_IRQ_STARVED);
  host.write(TIC_REG_STARVE_LIMIT, static_cast<uint32_t>(limit));
  uint64_t r = host.write(TIC_REG_MODE_REQ, TIC_MODE_TRACK).done + 1;
  env.step(4);
  if (env.model.statistics().first_candidate() != r + 2) fail("TRACK not entered in cycle r");
  for (uint64_t k = 1; k <= 3; ++k) {
    expect_event(r + k * period, "event " + std::to_string(k) + " after entering TRACK");
  }
  const uint64_t last = r + 3 * period;

  // A soft reset restarts the count from the cycle it acts
  env.step(env.uniform(100, period - 100));
  r = host.command(TIC_CMD_SOFT_RESET).done + 1;
  if (r >= last + period) fail("soft reset placed too late to tell the counts apart");
  expect_event(r + period, "event after a soft reset");

  // Nothing outside TRACK, and entering TRACK restarts the count
  host.set_mode(TIC_MODE_FREEZE);
  expect_quiet(3 * period, "in FREEZE");
  r = host.write(TIC_REG_MODE_REQ, TIC_MODE_TRACK).done + 1;
  expect_event(r + period, "event after entering TRACK again");

  // A larger limit written while the count runs takes effect at once
  host.write(TIC_REG_STARVE_LIMIT, static_cast<uint32_t>(limit + 1));
  const uint64_t raised = r + period + (limit + 1) * kStarveUnit;
  expect_event(raised, "event with the raised limit");

  // A limit lowered below the count fires at the end of the current block
  host.write(TIC_REG_STARVE_LIMIT, 8);
  env.step(raised + 5 * kStarveUnit + env.uniform(100, 900) - env.cycle());
  host.write(TIC_REG_STARVE_LIMIT, 2);
  expect_event(raised + 6 * kStarveUnit, "event after lowering the limit below the count");

  // An update: the commit in cycle a restarts the count. The limit outlasts
  // the accumulation, so without the restart STARVED would come earlier.
  constexpr uint64_t kLongLimit = 256;
  period = kLongLimit * kStarveUnit;
  host.write(TIC_REG_STARVE_LIMIT, static_cast<uint32_t>(kLongLimit));
  host.set_mode(TIC_MODE_FREEZE);
  source.rx_open = true;
  r = host.write(TIC_REG_MODE_REQ, TIC_MODE_TRACK).done + 1;
  while (!env.model.statistics().ended()) {
    if (env.cycle() > r + period - 2000) fail("accumulation too long for the starvation limit");
    env.step();
  }
  const uint64_t a = env.model.statistics().last_window() + tic::kLoopCommitDelay;
  env.step(a + 2 - env.cycle());
  source.rx_open = false;
  if (env.model.loop().commit_cycle() != a) fail("loop commit not in n_last + 8192");
  if (rises.size() != checked) fail("STARVED during the accumulation");
  expect_event(a + period, "event after the loop commit");

  // STARVE_LIMIT 0 never fires
  host.write(TIC_REG_STARVE_LIMIT, 0);
  host.command(TIC_CMD_SOFT_RESET);
  expect_quiet(3 * kStarveUnit * 8, "STARVE_LIMIT 0");
  if (host.read(TIC_REG_IRQ_STATUS) & TIC_IRQ_STARVED) fail("STARVED set with STARVE_LIMIT 0");
  env.remove(watch);
  std::printf("starve: limit %llu, %zu events\n", static_cast<unsigned long long>(limit),
              rises.size());
}

// Monitors, health fields, UPDATE_COUNT, WINDOW_COUNT, GEAR, STATUS and
// IRQ_STATUS after a soft reset and after rst_n in mid-run, each read from
// the first cycle after the reset. The monitors' run counters show their
// clearing in the updates after it.
void test_monitor_reset(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;
  LoopRun run(bench);
  run.check_irq = false;

  // CONVERGED on every learned update, DIVERGED on the second in a row
  const uint32_t conv = monitor_register(0xFFFF, 1);
  const uint32_t div = monitor_register(0, 2);
  run.write_monitors(conv, div);
  run.start(range_edge_set(env));
  run.update("update 1");
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (!converged(run.last_health[loop]) || diverged(run.last_health[loop])) {
      fail(std::string(kLoopNames[loop]) + " HEALTH " + hex(run.last_health[loop]) +
           " after one update, expected CONVERGED only");
    }
  }

  struct Expected {
    uint32_t addr;
    uint32_t value;
  };
  auto read_all = [&](uint64_t setup, std::vector<Expected> list, const std::string& what) {
    std::shuffle(list.begin(), list.end(), env.rng);
    apb.start_at = setup;
    const ApbResult first = apb.read(list.front().addr);
    if (first.setup != setup || first.done != setup + 2 || first.error) {
      fail(what + ": first read set up in " + std::to_string(first.setup) + " completed in " +
           std::to_string(first.done) + ", expected " + std::to_string(setup + 2));
    }
    std::string wrong;
    for (size_t i = 0; i < list.size(); ++i) {
      const uint32_t seen = i == 0 ? first.data : host.read(list[i].addr);
      if (seen != list[i].value) {
        wrong += " " + hex(list[i].addr) + " read " + hex(seen) + " expected " +
                 hex(list[i].value) + ";";
      }
    }
    if (!wrong.empty()) fail(what + ":" + wrong);
  };

  // Soft reset in mid-accumulation, IRQ_STATUS untouched
  env.step(env.uniform(20'000, 100'000));
  if (host.read(TIC_REG_WINDOW_COUNT) == 0) fail("no window before the soft reset");
  const uint32_t irq_status = host.read(TIC_REG_IRQ_STATUS);
  const ApbResult soft = host.command(TIC_CMD_SOFT_RESET);
  run.forget();
  read_all(soft.done + 1,
           {{TIC_REG_HEALTH_OFFSET, 0}, {TIC_REG_HEALTH_GAIN, 0}, {TIC_REG_HEALTH_SKEW, 0},
            {TIC_REG_UPDATE_COUNT, 0}, {TIC_REG_WINDOW_COUNT, 0}, {TIC_REG_GEAR, 0},
            {TIC_REG_STATUS, TIC_MODE_TRACK}, {TIC_REG_IRQ_STATUS, irq_status}},
           "after the soft reset");

  // The run counters restarted: CONVERGED rises again, DIVERGED needs two
  // more learned updates
  host.write(TIC_REG_IRQ_STATUS, TIC_IRQ_MASK);
  run.update("update 2, first after the soft reset");
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (diverged(run.last_health[loop])) {
      fail(std::string(kLoopNames[loop]) + " DIVERGED after one update since the soft reset");
    }
    if ((run.irq_status & TIC_IRQ_CONVERGED(loop)) == 0) {
      fail(std::string(kLoopNames[loop]) + " CONVERGED did not rise again after the soft reset");
    }
  }
  run.update("update 3");
  bool any = false;
  for (int loop = 0; loop < tic::kLoops; ++loop) any = any || diverged(run.last_health[loop]);
  if (!any) fail("no loop DIVERGED after two updates with DIV_THRESHOLD 0 and DIV_COUNT 2");

  // rst_n in mid-run: every field back to its reset value
  env.step(env.uniform(20'000, 100'000));
  env.reset(env.uniform(8, 16));
  run.forget_all();
  read_all(env.cycle(),
           {{TIC_REG_HEALTH_OFFSET, 0}, {TIC_REG_HEALTH_GAIN, 0}, {TIC_REG_HEALTH_SKEW, 0},
            {TIC_REG_UPDATE_COUNT, 0}, {TIC_REG_WINDOW_COUNT, 0}, {TIC_REG_GEAR, 0},
            {TIC_REG_STATUS, TIC_MODE_FREEZE}, {TIC_REG_IRQ_STATUS, 0},
            {TIC_REG_CONV_CFG, TIC_RESET_CONV_CFG}, {TIC_REG_DIV_CFG, TIC_RESET_DIV_CFG},
            {TIC_REG_STARVE_LIMIT, TIC_RESET_STARVE_LIMIT}},
           "after rst_n");

  // The run counters restarted here too
  run.write_monitors(conv, div);
  run.start(range_edge_set(env));
  run.update("update 1 after rst_n");
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (diverged(run.last_health[loop])) {
      fail(std::string(kLoopNames[loop]) + " DIVERGED after one update since rst_n");
    }
  }
  run.report("monitor_reset");
}

// Converge in TRACK, SNAPSHOT, rst_n, then RESTORE of the image in
// FOREGROUND: corrupted images are refused, the good one is committed with
// every loop in its final gear, and TRACK goes on with small steps
void test_power_cycle(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  LoopRun run(bench);
  run.source.frequency = kQuietTone;
  final_gear_from_start(run, {{6, 7, 7}});
  run.start(paired_set(env, kSmallEdge));
  const std::array<uint32_t, tic::kLoops> final_gear = run.final_gear;

  auto all_converged = [&]() {
    for (const uint32_t health : run.last_health) {
      if (!converged(health)) return false;
    }
    return true;
  };
  int update = 0;
  while (!all_converged()) {
    if (update == 10) fail("loops not converged within 10 updates");
    run.update("update " + std::to_string(++update));
  }

  // Snapshot of the converged set
  const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
  wait_snap_valid(env, host, snapshot.done);
  const tic::CoefSet image = host.read_bank(true);
  const uint32_t crc = host.read(TIC_REG_SNAP_CRC);
  host.command(TIC_CMD_RELEASE);
  if (crc != crc_bitserial(image)) {
    fail("SNAP_CRC " + hex(crc) + ", computed " + hex(crc_bitserial(image)));
  }
  if (!same_set(image, run.active)) fail("snapshot differs from the last committed set");

  // Power cycle, and the image back through RESTORE in FOREGROUND. An
  // independent reference path follows every output word until TRACK.
  env.reset(env.uniform(8, 16));
  run.forget_all();
  auto reference = std::make_unique<RefPath>(env, tic::CoefSet{});
  host.set_mode(TIC_MODE_FOREGROUND);

  auto refused = [&](const tic::CoefSet& load, uint32_t expected, const std::string& what) {
    host.load_shadow(load);
    host.write(TIC_REG_RESTORE_CRC, expected);
    const uint64_t done = host.command(TIC_CMD_RESTORE).done;
    env.step(done + 52 - env.cycle());
    if (!(host.read(TIC_REG_IRQ_STATUS) & TIC_IRQ_RESTORE_ERROR)) {
      fail(what + ": RESTORE_ERROR not set");
    }
    host.expect_bank(true, tic::CoefSet{}, what + ": active bank");
    host.expect_bank(false, tic::CoefSet{}, what + ": shadow bank after the reload");
    host.write(TIC_REG_IRQ_STATUS, TIC_IRQ_RESTORE_ERROR);
  };
  tic::CoefSet corrupt = image;
  const tic::CoefKind kind = kLoopKinds[env.uniform(0, 2)];
  const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
  const int32_t value = coef_value(image, kind, lane);
  set_coef(corrupt, kind, lane, value < coef_max(kind) ? value + 1 : value - 1);
  refused(corrupt, crc, "image with one coefficient changed");
  refused(image, crc ^ (1u << env.uniform(0, 31)), "image with its CRC changed");

  host.load_shadow(image);
  host.write(TIC_REG_RESTORE_CRC, crc);
  const uint64_t restore = host.command(TIC_CMD_RESTORE).done;
  reference->apply_from(restore + 49, image);
  env.step(restore + 60 - env.cycle());
  if (host.read(TIC_REG_IRQ_STATUS) & TIC_IRQ_RESTORE_ERROR) fail("good image refused");
  host.expect_bank(true, image, "active bank after the restore");
  const uint32_t gear = host.read(TIC_REG_GEAR);
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (field(gear, 8 * loop, 5) != final_gear[loop]) {
      fail("GEAR " + hex(gear) + " after the restore, expected the final gear of every loop");
    }
  }
  env.step(200);
  if (reference->checked() < 250) fail("reference path checked too few words");
  reference.reset();

  // TRACK from the restored set: the steps stay at the converged scale,
  // far below what the first gear would make of the same errors
  run.active = image;
  run.restored = true;
  host.set_mode(TIC_MODE_TRACK);
  const int after = static_cast<int>(env.options.number("updates", 2));
  for (int i = 1; i <= after; ++i) {
    const auto health = run.update("update " + std::to_string(i) + " after the restore");
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      const uint32_t step = field(health[loop], TIC_HEALTH_LAST_STEP_LSB, 16);
      if ((health[loop] & TIC_HEALTH_LEARNED) && step >= 64) {
        fail(std::string(kLoopNames[loop]) + " loop stepped by " + std::to_string(step) +
             " after the restore, above the converged scale of 64");
      }
    }
  }
  run.report("power_cycle");
}

}  // namespace tb
