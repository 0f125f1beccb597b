// Loop update tests
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <string>

#include "tb_loop.h"

namespace tb {

namespace {

constexpr double kTwoPi = 6.283185307179586;

// A tone near 0.13 fs with a little noise, on every lane alike, and the
// receive window held open
class ToneSource {
 public:
  explicit ToneSource(Bench& bench) : env_(bench.env) {
    bench.adc.enabled = false;
    phase_ = kTwoPi * std::uniform_real_distribution<double>(0.0, 1.0)(env_.rng);
    id_ = env_.add_driver([this](Env&) { next(); });
  }
  ~ToneSource() { env_.remove(id_); }
  ToneSource(const ToneSource&) = delete;
  ToneSource& operator=(const ToneSource&) = delete;

  double amplitude = 0.89 * 2047.0;  // -1 dBFS
  double frequency = 0.13 + 1.4e-5;

 private:
  void next() {
    tic::PortIn& in = env_.in;
    in.adc_valid = true;
    in.rx_window = true;
    in.agc_step = false;
    for (int k = 0; k < tic::kLanes; ++k) {
      const double m = static_cast<double>(sample_++);
      const double x = amplitude * std::sin(kTwoPi * frequency * m + phase_) +
                       static_cast<double>(env_.uniform_signed(-3, 3));
      in.adc[k] = static_cast<int32_t>(
          std::clamp(std::lround(x), long{kSampleMin}, long{kSampleMax}));
    }
  }

  Env& env_;
  int id_;
  uint64_t sample_ = 0;
  double phase_ = 0.0;
};

// The loop run on the tone source
class ToneLoopRun : public LoopRun {
 public:
  explicit ToneLoopRun(Bench& bench_in) : LoopRun(bench_in), source(bench_in) {}

  ToneSource source;
};

}  // namespace

// Range-edge mismatch loaded as the active set, then updates in TRACK on a
// tone at 0.13 fs
void test_loop_track(Bench& bench) {
  ToneLoopRun run(bench);
  run.start(range_edge_set(bench.env));
  const uint64_t count = bench.env.options.number("updates", 6);
  for (uint64_t i = 1; i <= count; ++i) run.update("update " + std::to_string(i));
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    if (run.loops[loop].learned_updates == 0) {
      fail(std::string("the ") + kLoopNames[loop] + " loop never learned");
    }
  }
  run.report("loop_track");
}

// One loop disabled in LOOP_ENABLE holds its loaded values bit-exactly
void test_loop_disable(Bench& bench) {
  ToneLoopRun run(bench);
  const int off = static_cast<int>(bench.env.options.number("disable", bench.env.uniform(0, 2)));
  run.loop_enable = 7u & ~(1u << off);
  const tic::CoefSet loaded = range_edge_set(bench.env);
  run.start(loaded);
  for (int i = 1; i <= 3; ++i) run.update("update " + std::to_string(i));
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    if (coef_value(run.active, kKinds[off], lane) != coef_value(loaded, kKinds[off], lane)) {
      fail(std::string("disabled ") + kLoopNames[off] + " loop changed lane " +
           std::to_string(lane));
    }
  }
  run.report("loop_disable");
}

// The snapshot lock held across n_last + 1024 delays the commit to the
// first cycle in which SNAP_LOCK reads 0 again
void test_loop_snapshot(Bench& bench) {
  Env& env = bench.env;
  ToneLoopRun run(bench);
  run.start(range_edge_set(env));
  run.update("update 1");

  const uint64_t n_last = run.run_to_last_window();
  const uint64_t due = n_last + tic::kLoopCommitDelay;
  bench.apb.start_at = due - env.uniform(60, 900);
  bench.host.command(TIC_CMD_SNAPSHOT);

  // Held past the due cycle: REASON 9, nothing committed
  env.step(static_cast<uint64_t>(std::max<int64_t>(0, static_cast<int64_t>(due - env.cycle()))) +
           env.uniform(8, 3000));
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    const uint32_t health = bench.host.read(kHealthRegs[loop]);
    if (field(health, TIC_HEALTH_REASON_LSB, 4) != tic::kReasonSnapshotLock) {
      fail(at(env) + kLoopNames[loop] + " REASON " + hex(health) + " while the commit waits");
    }
  }
  if (bench.host.read(TIC_REG_UPDATE_COUNT) != 1) fail(at(env) + "committed under the lock");
  if (!(bench.host.status() & TIC_STATUS_UPDATE_BUSY)) {
    fail(at(env) + "UPDATE_BUSY low while the commit waits");
  }
  bench.host.expect_bank(true, run.active, "active bank while the commit waits");

  // RELEASE in cycle r clears the lock at the end of r+1, and the commit
  // takes effect in r+2
  const ApbResult release = bench.host.command(TIC_CMD_RELEASE);
  const uint64_t a = release.done + 2;
  bench.apb.start_at = a - 1;
  const uint32_t in_a = bench.host.read(TIC_REG_UPDATE_COUNT);
  bench.apb.start_at = a + 2;
  const uint32_t after_a = bench.host.read(TIC_REG_UPDATE_COUNT);
  if (in_a != 1 || after_a != 2) {
    fail(at(env) + "UPDATE_COUNT reads " + std::to_string(in_a) + " in r+2 and " +
         std::to_string(after_a) + " in r+5 after RELEASE in cycle r = " +
         std::to_string(release.done));
  }
  run.finish_update();
  run.check_update("update 2, held by the lock");

  // The next accumulation starts in the commit cycle
  if (run.stats().first_candidate() != a + 2) fail("the next accumulation did not start in a");
  run.update("update 3");
  run.report("loop_snapshot");
}

// A soft reset during an update discards it: no commit, shadow reloaded
// and left alone, calibration state cleared, and a new accumulation
void test_loop_soft_reset(Bench& bench) {
  Env& env = bench.env;
  ToneLoopRun run(bench);
  run.start(range_edge_set(env));
  run.update("update 1");

  const uint64_t n_last = run.run_to_last_window();
  bench.apb.gap_max = 0;
  bench.apb.start_at = n_last + tic::kUpdateStartDelay + env.uniform(0, 900);
  const ApbResult soft = bench.host.command(TIC_CMD_SOFT_RESET);
  bench.apb.gap_max = 3;
  const uint64_t acted = soft.done + 1;
  if (acted >= n_last + tic::kLoopCommitDelay) fail("soft reset placed after the commit");

  // Past the cycle the discarded update would have committed in
  const uint64_t past = n_last + tic::kLoopCommitDelay + 20;
  if (env.cycle() < past) env.step(past - env.cycle());
  bench.host.expect_bank(true, run.active, "active bank after the discarded update");
  bench.host.expect_bank(false, run.active, "shadow bank after the discarded update");
  const uint32_t zeroes[] = {TIC_REG_UPDATE_COUNT, TIC_REG_GEAR, TIC_REG_HEALTH_OFFSET,
                             TIC_REG_HEALTH_GAIN, TIC_REG_HEALTH_SKEW};
  for (const uint32_t addr : zeroes) bench.host.expect_read(addr, 0, "cleared by the soft reset");
  if (run.stats().first_candidate() != acted + 2) {
    fail("no accumulation started by the soft reset in TRACK");
  }

  run.updates = 0;
  run.loops = {};
  run.update("update after the soft reset");
  run.report("loop_soft_reset");
}

// MODE_REQ written while an update runs: the mode in force stays TRACK up
// to a+5, and the commit is made
void test_loop_mode_pending(Bench& bench) {
  Env& env = bench.env;
  ToneLoopRun run(bench);
  run.start(range_edge_set(env));

  const uint64_t n_last = run.run_to_last_window();
  const uint64_t a = n_last + tic::kLoopCommitDelay;
  const unsigned modes[] = {TIC_MODE_FREEZE, TIC_MODE_BYPASS, TIC_MODE_FOREGROUND};
  const unsigned away = modes[env.uniform(0, 2)];

  // Some requests fall in the commit window and are held until a+5
  const uint64_t setup = env.chance(0.3) ? a + env.uniform(0, 3)
                                         : n_last + tic::kUpdateStartDelay + env.uniform(0, 970);
  bench.apb.start_at = setup;
  const ApbResult request = bench.host.write(TIC_REG_MODE_REQ, away);
  const bool in_window = setup + 1 >= a + 1 && setup + 1 <= a + 4;
  if (in_window ? request.done != a + 5 : request.done != setup + 1) {
    fail(at(env) + "MODE_REQ set up in cycle " + std::to_string(setup) + " completed in " +
         std::to_string(request.done) + ", commit in a = " + std::to_string(a));
  }

  // STATUS shows TRACK with MODE_PENDING up to the end of cycle `changes`
  const uint64_t changes = std::max(request.done + 1, a + 5);
  while (env.cycle() + 8 < changes) {
    const uint32_t status = bench.host.status();
    if ((status & TIC_STATUS_MODE_MASK) != TIC_MODE_TRACK || !(status & TIC_STATUS_MODE_PENDING)) {
      fail(at(env) + "STATUS " + hex(status) + " with MODE_REQ pending during the update");
    }
    if (env.cycle() + 8 < changes) env.step(std::min<uint64_t>(env.uniform(0, 200), changes - 8 - env.cycle()));
  }
  bench.apb.start_at = changes - 1;
  const uint32_t last_track = bench.host.status();
  bench.apb.start_at = changes + 2;
  const uint32_t left = bench.host.status();
  if ((last_track & TIC_STATUS_MODE_MASK) != TIC_MODE_TRACK ||
      (left & TIC_STATUS_MODE_MASK) != away) {
    fail(at(env) + "STATUS " + hex(last_track) + " in cycle " + std::to_string(changes) +
         " and " + hex(left) + " in cycle " + std::to_string(changes + 3) +
         ", mode change expected at the end of " + std::to_string(changes));
  }

  // The commit was made, and the loops show the mode from then on
  run.finish_update();
  bench.host.expect_read(TIC_REG_UPDATE_COUNT, 1, "UPDATE_COUNT after the pending update");
  bench.host.read_bank(true);
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    const uint32_t health = bench.host.read(kHealthRegs[loop]);
    if (field(health, TIC_HEALTH_REASON_LSB, 4) != tic::kReasonMode ||
        (health & TIC_HEALTH_LEARNED)) {
      fail(at(env) + kLoopNames[loop] + " health after leaving TRACK: " + hex(health));
    }
  }
  run.report("loop_mode_pending");
}

// Clipping in every window freezes all three loops, which hold their values
// bit-exactly; the update still commits, and the gears stay. A clean
// accumulation then learns.
void test_loop_clip(Bench& bench) {
  ToneLoopRun run(bench);
  run.source.amplitude = 2300.0;
  run.start(range_edge_set(bench.env));
  const int clipped = static_cast<int>(bench.env.options.number("clipped", 2));
  for (int i = 1; i <= clipped; ++i) {
    run.run_to_last_window();
    if (i == clipped) run.source.amplitude = 0.89 * 2047.0;
    run.finish_update();
    const auto health = run.check_update("clipped update " + std::to_string(i));
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      if (field(health[loop], TIC_HEALTH_REASON_LSB, 4) != tic::kReasonClipping) {
        fail(std::string(kLoopNames[loop]) + " loop not frozen by clipping: " +
             hex(health[loop]));
      }
    }
  }
  run.update("clean update");
  run.report("loop_clip");
}

// Writes to SHADOW, CMD and MODE_REQ whose access phase is in the cycle a of
// a loop commit are held until a+5, and the commit stays whole
void test_loop_commit_cycle(Bench& bench) {
  Env& env = bench.env;
  Apb& apb = bench.apb;
  Host& host = bench.host;
  ToneLoopRun run(bench);
  run.start(range_edge_set(env));

  // One write set up in a-1, held for a..a+4, and the model's commit in a
  auto write_in_commit = [&](uint64_t a, uint32_t addr, uint32_t data, bool refused,
                             const std::string& what) {
    apb.start_at = a - 1;
    const ApbResult result = apb.write(addr, data);
    if (result.done != a + 5 || result.waits != 5) {
      fail(at(env) + what + " with its access phase in a = " + std::to_string(a) +
           " completed in " + std::to_string(result.done) + " after " +
           std::to_string(result.waits) + " wait states, expected a+5");
    }
    if (result.error != refused) {
      fail(at(env) + what + (refused ? " completed without PSLVERR" : " failed with PSLVERR"));
    }
    if (run.engine().commit_cycle() != a) {
      fail(at(env) + what + ": the model committed in " +
           std::to_string(run.engine().commit_cycle()) + ", not in a = " + std::to_string(a));
    }
    host.expect_bank(true, run.engine().last_result().next, what + ": active bank");
  };

  // WINDOW_COUNT reads N when taken in a and zero from a+1. A read takes
  // its data in its access phase and completes a cycle later, so one pair of
  // reads takes it in a and a+3 and the other in a-2 and a+1.
  uint64_t a = run.run_to_last_window() + tic::kLoopCommitDelay;
  const uint32_t windows = 1u << (run.update_cfg() & TIC_UPDATE_CFG_LOG_WINDOWS_MASK);
  const bool late = env.options.number("late_read", env.uniform(0, 1)) != 0;
  apb.start_at = late ? a - 3 : a - 1;
  const ApbResult before = apb.read(TIC_REG_WINDOW_COUNT);
  apb.start_at = late ? a : a + 2;
  const ApbResult after = apb.read(TIC_REG_WINDOW_COUNT);
  if (before.data != windows || after.data != 0) {
    fail(at(env) + "WINDOW_COUNT reads " + std::to_string(before.data) + " taken in cycle " +
         std::to_string(before.done - 1) + " and " + std::to_string(after.data) +
         " taken in cycle " + std::to_string(after.done - 1) + " around the commit in a = " +
         std::to_string(a));
  }
  run.finish_update();
  run.check_update("update 1");

  // SHADOW write in a commit that the snapshot lock delays: held, then refused
  const uint64_t n_last = run.run_to_last_window();
  apb.start_at = n_last + tic::kLoopCommitDelay - env.uniform(60, 900);
  host.command(TIC_CMD_SNAPSHOT);
  const uint64_t past = n_last + tic::kLoopCommitDelay + env.uniform(8, 400);
  if (env.cycle() < past) env.step(past - env.cycle());
  a = host.command(TIC_CMD_RELEASE).done + 2;
  const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
  const tic::CoefKind kind = kKinds[env.uniform(0, 2)];
  write_in_commit(a, coef_addr(false, kind, lane),
                  host.coef_data(kind, static_cast<int32_t>(env.uniform_signed(-64, 64))), true,
                  "SHADOW write");
  run.finish_update();
  run.check_update("update 2, SHADOW write in a");

  // SOFT_RESET in a acts after the skew copy, so the reload keeps the commit
  a = run.run_to_last_window() + tic::kLoopCommitDelay;
  write_in_commit(a, TIC_REG_CMD, TIC_CMD_SOFT_RESET, false, "SOFT_RESET");
  const tic::CoefSet committed = run.engine().last_result().next;
  host.expect_bank(false, committed, "shadow bank after SOFT_RESET in a");
  host.expect_read(TIC_REG_UPDATE_COUNT, 0, "UPDATE_COUNT cleared by the soft reset");
  run.active = committed;
  run.updates = 0;
  run.loops = {};

  // MODE_REQ in a: held, and the mode changes once the commit is made
  a = run.run_to_last_window() + tic::kLoopCommitDelay;
  const unsigned modes[] = {TIC_MODE_FREEZE, TIC_MODE_BYPASS, TIC_MODE_FOREGROUND};
  const unsigned away = modes[env.uniform(0, 2)];
  write_in_commit(a, TIC_REG_MODE_REQ, away, false, "MODE_REQ write");
  host.expect_read(TIC_REG_UPDATE_COUNT, 1, "UPDATE_COUNT after the commit with MODE_REQ in a");
  if ((host.status() & TIC_STATUS_MODE_MASK) != away) {
    fail(at(env) + "mode in force did not follow MODE_REQ = " + std::to_string(away));
  }
  run.report("loop_commit_cycle");
}

}  // namespace tb
