// Loop update tests
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <iterator>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "tb_loop.h"

namespace tb {

// Range-edge mismatch loaded as the active set, then updates in TRACK on a
// tone at 0.13 fs
void test_loop_track(Bench& bench) {
  LoopRun run(bench);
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

// A host-loaded set with a common offset of 50 LSB in every lane: the offset
// test takes offsets against their lane mean, so the offset loop learns in
// the first update and its zero-sum step removes the common part
void test_loop_common_offset(Bench& bench) {
  constexpr int32_t kCommonOffset = 50 * 64;
  LoopRun run(bench);
  tic::CoefSet loaded = paired_set(bench.env, {{512, 512, 512}});
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    set_coef(loaded, tic::kOffset, lane, coef_value(loaded, tic::kOffset, lane) + kCommonOffset);
  }
  run.start(loaded);
  const uint64_t count = bench.env.options.number("updates", 3);
  for (uint64_t i = 1; i <= count; ++i) {
    const auto health = run.update("update " + std::to_string(i));
    const uint32_t reason = field(health[tic::kOffset], TIC_HEALTH_REASON_LSB, 4);
    if (reason != tic::kReasonLearned) {
      fail("update " + std::to_string(i) + ": the offset loop shows reason " +
           std::to_string(reason) + " with a common offset of 50 LSB");
    }
    const int64_t total = lane_sum(run.active, tic::kOffset);
    if (!(health[tic::kOffset] & TIC_HEALTH_CLAMPED) && total != 0) {
      fail("update " + std::to_string(i) + ": offsets sum to " + std::to_string(total) +
           " after a learned update without a clamped lane");
    }
  }
  run.report("loop_common_offset");
}

// One loop disabled in LOOP_ENABLE holds its loaded values bit-exactly
void test_loop_disable(Bench& bench) {
  LoopRun run(bench);
  const int off = static_cast<int>(bench.env.options.number("disable", bench.env.uniform(0, 2)));
  run.loop_enable = 7u & ~(1u << off);
  const tic::CoefSet loaded = range_edge_set(bench.env);
  run.start(loaded);
  for (int i = 1; i <= 3; ++i) run.update("update " + std::to_string(i));
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    if (coef_value(run.active, kLoopKinds[off], lane) != coef_value(loaded, kLoopKinds[off], lane)) {
      fail(std::string("disabled ") + kLoopNames[off] + " loop changed lane " +
           std::to_string(lane));
    }
  }
  run.report("loop_disable");
}

// The snapshot lock held across n_last + 8192 delays the commit to the
// first cycle in which SNAP_LOCK reads 0 again
void test_loop_snapshot(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.start(range_edge_set(env));
  run.update("update 1");

  const uint64_t n_last = run.run_to_last_window();
  const uint64_t due = n_last + tic::kLoopCommitDelay;
  // +snap_after places the SNAPSHOT write that many cycles after the update
  // starts, so that its CRC walk holds the bank's read port in a chosen step
  bench.apb.start_at = env.options.has("snap_after")
                           ? n_last + tic::kUpdateStartDelay + env.options.number("snap_after", 0)
                           : due - env.uniform(60, 900);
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

// SNAPSHOT and RELEASE pairs through an update, each walk left to finish.
// With more than six walks in a slot the later phases start late, and the
// commit waits for the last phase. +walks_from places the first SNAPSHOT
// that many cycles after the update starts, and +walks_until ends the last
// RELEASE by n_last plus that many cycles.
void test_loop_walks(Bench& bench) {
  constexpr uint64_t kWalkCycles = 48;
  constexpr uint64_t kWalkSpan = 51;  // a walk ends by s+51
  constexpr uint64_t kReleaseAfter = 52;
  constexpr uint64_t kWalksAbsorbed = 6;
  constexpr uint64_t kSlots[] = {tic::kReadTests,    tic::kReadStep[0],
                                 tic::kReadStep[1],  tic::kReadStep[2],
                                 tic::kReadMonitors, tic::kLoopCommitDelay - tic::kUpdateStartDelay};
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;
  LoopRun run(bench);
  run.start(range_edge_set(env));

  // The commit shows at irq two cycles later, since only UPDATE_DONE is enabled
  uint64_t irq_seen = 0;
  const int monitor = env.add_monitor([&](Env& e) {
    if (irq_seen == 0 && e.last().seen.irq) irq_seen = e.last().number;
  });

  const uint64_t n_last = run.run_to_last_window();
  const uint64_t u0 = n_last + tic::kUpdateStartDelay;
  const uint64_t due = n_last + tic::kLoopCommitDelay;
  const uint64_t walks_end = n_last + env.options.number("walks_until", 8122);
  irq_seen = 0;

  // Lock from s+2 up to the end of r+1
  std::vector<std::pair<uint64_t, uint64_t>> walks;
  apb.start_at = u0 + env.options.number("walks_from", 1025) - 1;
  for (;;) {
    const uint64_t s = host.command(TIC_CMD_SNAPSHOT).done;
    apb.start_at = s + kReleaseAfter - 1;
    const uint64_t r = host.command(TIC_CMD_RELEASE).done;
    if (r != s + kReleaseAfter) {
      fail(at(env) + "RELEASE for the SNAPSHOT in cycle " + std::to_string(s) +
           " completed in " + std::to_string(r));
    }
    walks.emplace_back(s, r);
    if (r + 2 + kReleaseAfter > walks_end) break;
    apb.start_at = r + 1;
  }

  // Walks that may hold the bank port in each slot of the update
  uint64_t most = 0;
  for (size_t slot = 0; slot + 1 < std::size(kSlots); ++slot) {
    uint64_t count = 0;
    for (const auto& walk : walks) {
      count += walk.first + kWalkSpan >= u0 + kSlots[slot] &&
               walk.first + 1 < u0 + kSlots[slot + 1];
    }
    most = std::max(most, count);
  }
  if (most <= kWalksAbsorbed) fail("no slot of the update had more than six walks");

  run.finish_update();
  env.remove(monitor);
  if (irq_seen == 0) fail(at(env) + "no UPDATE_DONE interrupt after the update");
  const uint64_t a = irq_seen - 2;

  // Not before n_last + 8192, never under the lock, and each walk delays the
  // program by at most its own 48 cycles
  const uint64_t latest = due + kWalkCycles * walks.size();
  if (a < due || a > latest) {
    fail("commit in n_last + " + std::to_string(a - n_last) + " with " +
         std::to_string(walks.size()) + " walks, expected from n_last + 8192 to n_last + " +
         std::to_string(latest - n_last));
  }
  for (const auto& walk : walks) {
    if (a >= walk.first + 2 && a <= walk.second + 1) {
      fail("commit in cycle " + std::to_string(a) + " under the lock of the SNAPSHOT in cycle " +
           std::to_string(walk.first));
    }
  }
  if (run.engine().commit_cycle() != a) {
    fail("the model committed in cycle " + std::to_string(run.engine().commit_cycle()) +
         ", irq shows cycle " + std::to_string(a));
  }
  run.check_update("update 1, " + std::to_string(walks.size()) + " walks");
  std::printf("loop_walks: %zu walks from u0 + %llu, at most %llu in one slot, "
              "commit in n_last + %llu\n",
              walks.size(), static_cast<unsigned long long>(walks.front().first - u0),
              static_cast<unsigned long long>(most), static_cast<unsigned long long>(a - n_last));

  run.update("update 2");
  run.report("loop_walks");
}

// A soft reset during an update discards it: no commit, shadow reloaded
// and left alone, calibration state cleared, and a new accumulation
void test_loop_soft_reset(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.start(range_edge_set(env));
  run.update("update 1");

  const uint64_t n_last = run.run_to_last_window();
  bench.apb.gap_max = 0;
  bench.apb.start_at =
      n_last + tic::kUpdateStartDelay + env.uniform(0, tic::kLoopCommitDelay - 124);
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

  run.forget();
  run.update("update after the soft reset");
  run.report("loop_soft_reset");
}

// A SOFT_RESET whose access phase is in cycle a-1 acts at the end of the
// commit cycle a. The commit is refused in a, so the update is discarded
// like any other: no UPDATE_DONE, no coefficient change, the calibration
// state cleared and the shadow reloaded.
void test_loop_soft_reset_commit(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.start(range_edge_set(env));
  run.update("update 1");
  bench.host.write(TIC_REG_IRQ_STATUS, 0xFFFFFFFFu);

  const uint64_t a = run.run_to_last_window() + tic::kLoopCommitDelay;
  bench.apb.gap_max = 0;
  bench.apb.start_at = a - 2;
  const ApbResult soft = bench.host.command(TIC_CMD_SOFT_RESET);
  bench.apb.gap_max = 3;
  if (soft.done != a - 1 || soft.waits != 0) {
    fail(at(env) + "SOFT_RESET set up in a-2 completed in " + std::to_string(soft.done) +
         " after " + std::to_string(soft.waits) + " wait states, expected a-1 = " +
         std::to_string(a - 1));
  }
  if (run.engine().commit_cycle() == a) fail("the model committed in a despite the soft reset");

  const uint64_t past = a + 20;
  if (env.cycle() < past) env.step(past - env.cycle());
  bench.host.expect_bank(true, run.active, "active bank after SOFT_RESET acting at the end of a");
  bench.host.expect_bank(false, run.active, "shadow bank after SOFT_RESET acting at the end of a");
  const uint32_t zeroes[] = {TIC_REG_UPDATE_COUNT, TIC_REG_GEAR, TIC_REG_HEALTH_OFFSET,
                             TIC_REG_HEALTH_GAIN, TIC_REG_HEALTH_SKEW};
  for (const uint32_t addr : zeroes) bench.host.expect_read(addr, 0, "cleared by the soft reset");
  const uint32_t irq = bench.host.read(TIC_REG_IRQ_STATUS);
  if (irq != 0) fail(at(env) + "IRQ_STATUS " + hex(irq) + " after the discarded update");
  if (run.stats().first_candidate() != a + 2) {
    fail("no accumulation started by the soft reset in TRACK");
  }

  run.forget();
  run.update("update after the soft reset");
  run.report("loop_soft_reset_commit");
}

// MODE_REQ written while an update runs: the mode in force stays TRACK up
// to a+5, and the commit is made
void test_loop_mode_pending(Bench& bench) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.start(range_edge_set(env));

  const uint64_t n_last = run.run_to_last_window();
  const uint64_t a = n_last + tic::kLoopCommitDelay;
  const unsigned modes[] = {TIC_MODE_FREEZE, TIC_MODE_BYPASS, TIC_MODE_FOREGROUND};
  const unsigned away = modes[env.uniform(0, 2)];

  // Some requests fall in the commit window and are held until a+5
  const uint64_t setup = env.chance(0.3) ? a + env.uniform(0, 3)
                                         : n_last + tic::kUpdateStartDelay +
                                               env.uniform(0, tic::kLoopCommitDelay - 54);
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
  // A request held to a+5 keeps the bus up to the cycle before the change,
  // so the read of TRACK in that cycle is only possible otherwise
  uint32_t last_track = TIC_MODE_TRACK;
  if (env.cycle() < changes) {
    bench.apb.start_at = changes - 1;
    last_track = bench.host.status();
  }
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
  LoopRun run(bench);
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
  LoopRun run(bench);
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
  const tic::CoefKind kind = kLoopKinds[env.uniform(0, 2)];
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
  run.forget();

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

namespace tb {

namespace {

// A tone at a frequency where the update tests must freeze some loops, with
// the reason each loop must show after every update (0 when it learns)
struct FreezeCase {
  const char* name;
  double frequency;
  double amplitude;
  std::array<uint32_t, tic::kLoops> reason;
  int late_lane = 0;
  double late_by = 0.0;  // in sample periods
};

// Reasons: 3 low power, 5 offset tone, 6 spread, 7 near fs/2, 8 near DC.
// 3·fs/16 is also a multiple of fs/32. 101 kHz above fs/16 is 1.7535e-5 fs,
// inside the concentration detector's reach and far from the spread test's.
// Lane 5 sampled 0.15 periods late at 0.40 fs moves its two pair products by
// about 0.22 of the mean power, over the spread limit of 1/8, and leaves the
// lane powers alone. An 8 LSB tone keeps every P near 2^19, so the scaled
// power floor is a left shift that saturates to the 20-bit word.
constexpr double kToneLevel = 0.89 * 2047.0;
const FreezeCase kFreezeCases[] = {
    {"k_fs16", 3.0 / 16.0, kToneLevel, {{5, 6, 6}}},
    {"fs32", 5.0 / 32.0, kToneLevel, {{0, 6, 6}}},
    {"nyquist", 0.49, kToneLevel, {{0, 0, 7}}},
    {"near_dc", 0.01, kToneLevel, {{0, 0, 8}}},
    {"low_power", 0.13 + 1.4e-5, 20.0, {{0, 3, 3}}},
    {"tiny", 0.13 + 1.4e-5, 8.0, {{0, 3, 3}}},
    {"near_fs16", 1.0 / 16.0 + 101e3 / 5.76e9, kToneLevel, {{5, 0, 0}}},
    {"pair_spread", 0.40, kToneLevel, {{0, 6, 6}}, 5, 0.15},
};

}  // namespace

// Tones where the update tests freeze named loops: every update shows the
// expected reasons, and a frozen loop's coefficients hold bit-exactly
void test_loop_freeze(Bench& bench) {
  Env& env = bench.env;
  const std::string name = env.options.has("case") ? env.options.text("case") : "";
  const FreezeCase* chosen = nullptr;
  for (const FreezeCase& entry : kFreezeCases) {
    if (name == entry.name) chosen = &entry;
  }
  if (!chosen) fail("plusarg +case= names no freeze case: '" + name + "'");

  LoopRun run(bench);
  run.source.frequency = chosen->frequency;
  run.source.amplitude = chosen->amplitude;
  run.source.lane_delay[chosen->late_lane] = chosen->late_by;
  const tic::CoefSet loaded = paired_set(env, {{512, 512, 512}});
  run.start(loaded);
  const uint64_t count = env.options.number("updates", 3);
  for (uint64_t i = 1; i <= count; ++i) {
    const std::array<uint32_t, tic::kLoops> health = run.update("update " + std::to_string(i));
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      const uint32_t reason = field(health[loop], TIC_HEALTH_REASON_LSB, 4);
      if (reason != chosen->reason[loop]) {
        fail(std::string(chosen->name) + ", update " + std::to_string(i) + ": the " +
             kLoopNames[loop] + " loop shows reason " + std::to_string(reason) + ", expected " +
             std::to_string(chosen->reason[loop]));
      }
      if (chosen->reason[loop] == 0) continue;
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        if (coef_value(run.active, kLoopKinds[loop], lane) !=
            coef_value(loaded, kLoopKinds[loop], lane)) {
          fail(std::string(chosen->name) + ": the frozen " + kLoopNames[loop] +
               " loop moved lane " + std::to_string(lane));
        }
      }
    }
  }
  std::printf("loop_freeze %s: %llu updates with reasons %u/%u/%u\n", chosen->name,
              static_cast<unsigned long long>(count), chosen->reason[0], chosen->reason[1],
              chosen->reason[2]);
}

}  // namespace tb

namespace tb {

namespace {

// Coefficient ranges of the calibration algorithm, lo and hi by loop
constexpr int32_t kLoopLow[tic::kLoops] = {-4096, -2048, -1510};
constexpr int32_t kLoopHigh[tic::kLoops] = {4095, 2047, 1510};

// A lane mean within 16 LSB of zero
constexpr int64_t kMeanLimit = 16 * tic::kLanes;

// Frequencies closer than this to a multiple of fs/32 are drawn again
constexpr double kFs32Margin = 0.004;

double clamp_tone(Env& env) {
  std::uniform_real_distribution<double> draw(0.06, 0.38);
  for (;;) {
    const double frequency = draw(env.rng);
    const double nearest = std::round(frequency * 32.0) / 32.0;
    if (std::fabs(frequency - nearest) > kFs32Margin) return frequency;
  }
}

// The host's view of one learned update against the invariants: values in
// range, CLAMPED as the committed vector shows it, and a learning loop's
// vector summing to zero with its lane mean within 16 LSB
void check_clamp_update(Bench& bench, const std::string& what) {
  Host& host = bench.host;
  std::array<uint32_t, tic::kLoops> health{};
  for (int loop = 0; loop < tic::kLoops; ++loop) health[loop] = host.read(kHealthRegs[loop]);
  const tic::CoefSet active = host.read_bank(true);

  std::string faults;
  if (!(health[tic::kGain] & TIC_HEALTH_LEARNED)) {
    faults += " gain loop did not learn (HEALTH_GAIN " + hex(health[tic::kGain]) + ");";
  }
  if (field(health[tic::kGain], TIC_HEALTH_LAST_STEP_LSB, 16) != 0) {
    faults += " gain LAST_STEP " +
              std::to_string(field(health[tic::kGain], TIC_HEALTH_LAST_STEP_LSB, 16)) +
              " with GAIN_STEP_MAX 0;";
  }
  for (int loop = 0; loop < tic::kLoops; ++loop) {
    const tic::CoefKind kind = kLoopKinds[loop];
    bool at_limit = false;
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      const int32_t value = coef_value(active, kind, lane);
      if (value < kLoopLow[loop] || value > kLoopHigh[loop]) {
        faults += std::string(" ") + kLoopNames[loop] + " lane " + std::to_string(lane) + " at " +
                  std::to_string(value) + ", outside its range;";
      }
      at_limit = at_limit || value == kLoopLow[loop] || value == kLoopHigh[loop];
    }
    if (!(health[loop] & TIC_HEALTH_LEARNED)) continue;

    if (((health[loop] & TIC_HEALTH_CLAMPED) != 0) != at_limit) {
      faults += std::string(" ") + kLoopNames[loop] + " CLAMPED reads " +
                std::to_string((health[loop] & TIC_HEALTH_CLAMPED) != 0) + ";";
    }
    const int64_t total = lane_sum(active, kind);
    if (total != 0) {
      faults += std::string(" ") + kLoopNames[loop] + " lanes sum to " + std::to_string(total);
      faults += std::llabs(total) > kMeanLimit ? ", lane mean beyond 16 LSB;" : ";";
    }
  }

  char line[160];
  std::snprintf(line, sizeof line, "%s: HEALTH %08x/%08x/%08x, lane sums %lld/%lld/%lld",
                what.c_str(), health[0], health[1], health[2],
                static_cast<long long>(lane_sum(active, tic::kOffset)),
                static_cast<long long>(lane_sum(active, tic::kGain)),
                static_cast<long long>(lane_sum(active, tic::kSkew)));
  std::printf("%s\n", line);
  if (!faults.empty()) fail(at(bench.env) + what + ":" + faults);
}

// Gains loaded at or next to the range limits, with GAIN_STEP_MAX at 0 so
// that every gain step is zero and the zero-sum fill alone must take the
// lane mean out. SPREAD_SHIFT 0 keeps the spread test from freezing the gain
// loop on such a mismatch.
void run_clamp_case(Bench& bench, const char* name, const std::array<int32_t, tic::kLanes>& gains) {
  Env& env = bench.env;
  LoopRun run(bench);
  run.source.frequency = clamp_tone(env);

  tic::CoefSet loaded;
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    set_coef(loaded, tic::kOffset, lane, static_cast<int32_t>(env.uniform_signed(-100, 100)));
    set_coef(loaded, tic::kGain, lane, gains[lane]);
    set_coef(loaded, tic::kSkew, lane, static_cast<int32_t>(env.uniform_signed(-100, 100)));
  }
  bench.host.write(TIC_REG_GAIN_STEP_MAX, 0);
  bench.host.write(TIC_REG_FREEZE_CFG, TIC_RESET_FREEZE_CFG & ~(0x1Fu << TIC_FREEZE_SPREAD_SHIFT_LSB));
  run.start(loaded);
  std::printf("%s: tone at %.5f fs, gain lane sum %lld loaded\n", name, run.source.frequency,
              static_cast<long long>(lane_sum(loaded, tic::kGain)));

  for (int i = 1; i <= 2; ++i) {
    const std::string what = "update " + std::to_string(i);
    run.run_to_last_window();
    run.finish_update();
    check_clamp_update(bench, what);
    run.check_update(what);
  }
  run.report(name);
}

}  // namespace

// Seven lanes at -2048, which cannot move down, and nine at 2047
void test_loop_clamp_mean(Bench& bench) {
  std::array<int32_t, tic::kLanes> gains{};
  for (int lane = 0; lane < tic::kLanes; ++lane) gains[lane] = lane < 7 ? -2048 : 2047;
  run_clamp_case(bench, "loop_clamp_mean", gains);
}

// Four lanes one above -2048 and two at -1448 clamp on their shares in both
// spread passes (T = 9386), so the settle pass carries the last 362 to 366
// LSB, whatever lane the visiting order starts from
void test_loop_clamp_settle(Bench& bench) {
  std::array<int32_t, tic::kLanes> gains{};
  for (int lane = 0; lane < tic::kLanes; ++lane) gains[lane] = lane < 4 ? -2047 : lane < 6 ? -1448 : 2047;
  run_clamp_case(bench, "loop_clamp_settle", gains);
}

}  // namespace tb
