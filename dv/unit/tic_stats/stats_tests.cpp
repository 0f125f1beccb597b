#include <cstdio>
#include <iterator>
#include <memory>
#include <string>

#include "stats_bench.h"

namespace stats {

namespace {

// The capture saturates at L = min(2 * QUAL_LEVEL, 4095), so L is even
// below full scale. 3840 is the reset level.
int random_level(Bench& bench) {
  switch (bench.uniform(0, 3)) {
    case 0:
      return kTapLimit;
    case 1:
      return 3840;
    default:
      return static_cast<int>(2 * bench.uniform(1, 2047));
  }
}

unsigned random_spacing(Bench& bench) {
  return static_cast<unsigned>(bench.uniform(kMinSpacing, 2 * kMinSpacing - 1));
}

// A commit or a mode change starts the next accumulation some time after
// the loop has finished with the lane RAM
void idle_after_done(Bench& bench) {
  bench.wait_loop_idle(1000);
  bench.wait_host_idle(20000);
  bench.step(bench.uniform(1, 40));
}

void run_random(Bench& bench, unsigned windows, bool minimum_spacing) {
  const int level = random_level(bench);
  bench.run_accumulation(
      windows,
      [&](unsigned) { return minimum_spacing ? kMinSpacing : random_spacing(bench); },
      [&](unsigned) { return bench.random_window(level); });
}

void expect_zero_sums(Bench& bench, const std::string& label) {
  const size_t first = bench.host_log().size();
  for (unsigned index = 0; index < kIndexLaneSum; ++index) bench.host_read(index);
  bench.wait_host_idle(20000);
  for (size_t k = first; k < bench.host_log().size(); ++k) {
    const HostRead& read = bench.host_log()[k];
    if (read.value != 0) {
      fail(label + ": statistics word " + std::to_string(read.index) + " read in cycles " +
           std::to_string(read.request) + " to " + std::to_string(read.ack) +
           ": expected 0 before the first window, seen " + hex(read.value));
    }
  }
  if (bench.windows_sent() != 0) fail(label + ": testbench sent a window during the zero reads");
}

// Windows at exactly 32 cycles, a 4096-window accumulation of random
// samples and a 65536-window one at the extremes, so P and R reach their
// full widths
void test_min_spacing(Bench& bench) {
  // At this spacing a host read may wait for the end of the accumulation
  bench.set_random_reads(0.01, false);
  run_random(bench, static_cast<unsigned>(bench.options.number("windows", 4096)), true);
  bench.set_random_reads(0.0, false);
  bench.check_final_sums("4096 windows at 32 cycles");
  idle_after_done(bench);

  bench.set_random_reads(0.01, false);
  const std::string pattern =
      bench.options.has("extreme") ? bench.options.text("extreme") : std::string("random");
  if (pattern != "positive" && pattern != "alternate" && pattern != "random") {
    fail("plusarg +extreme must be positive, alternate or random");
  }
  const unsigned windows = static_cast<unsigned>(bench.options.number("long_windows", 65536));
  bench.run_accumulation(
      windows, [](unsigned) { return kMinSpacing; },
      [&](unsigned) {
        Samples samples;
        for (int k = 0; k < kSamples; ++k) {
          if (pattern == "positive") {
            samples[k] = kTapLimit;
          } else if (pattern == "alternate") {
            samples[k] = k % 2 ? -kTapLimit : kTapLimit;
          } else {
            samples[k] = bench.chance(0.5) ? -kTapLimit : kTapLimit;
          }
        }
        return samples;
      });
  bench.set_random_reads(0.0, false);
  bench.check_final_sums(std::to_string(windows) + " windows of " + pattern + " extremes");
}

// Random spacing 32..63 and accumulations of several lengths, some with a
// burst at the minimum spacing
void test_random_spacing(Bench& bench) {
  static const unsigned lengths[] = {2, 3, 4, 7, 17, 64, 255, 1000, 4096};
  const unsigned count = static_cast<unsigned>(bench.options.number("accumulations", 10));
  for (unsigned a = 0; a < count; ++a) {
    const unsigned windows = lengths[bench.uniform(0, std::size(lengths) - 1)];
    const int level = random_level(bench);
    const unsigned burst_from = static_cast<unsigned>(bench.uniform(0, windows));
    const unsigned burst_to = static_cast<unsigned>(bench.uniform(burst_from, windows));
    bench.run_accumulation(
        windows,
        [&](unsigned k) {
          return k >= burst_from && k < burst_to ? kMinSpacing : random_spacing(bench);
        },
        [&](unsigned) { return bench.random_window(level); });
    bench.check_final_sums("accumulation " + std::to_string(a) + " of " +
                           std::to_string(windows) + " windows");
    idle_after_done(bench);
  }
}

// One to five windows, where the first window is also the last or close to it
void test_short(Bench& bench) {
  for (unsigned round = 0; round < 4; ++round) {
    for (unsigned windows = 1; windows <= 5; ++windows) {
      run_random(bench, windows, bench.chance(0.5));
      bench.check_final_sums(std::to_string(windows) + "-window accumulation");
      idle_after_done(bench);
    }
  }
}

// Host reads at random times while windows arrive, at random and at the
// minimum spacing. Every read must return a consistent state of its lane,
// and the final sums must still be exact.
void test_host_reads(Bench& bench) {
  bench.set_random_flop_changes(0.05);
  const unsigned count = static_cast<unsigned>(bench.options.number("accumulations", 6));
  const uint64_t reads = bench.options.number("reads", 5000);
  for (unsigned a = 0; a < count || (bench.reads_in_flight() < reads / 4 && a < 40); ++a) {
    static const unsigned lengths[] = {3, 17, 200, 1000, 4096};
    const unsigned windows = lengths[bench.uniform(0, std::size(lengths) - 1)];
    const int level = random_level(bench);
    const bool tight = a % 3 == 2;
    bench.set_random_reads(bench.chance(0.5) ? 0.3 : 0.05, a % 2 == 0);
    bench.run_accumulation(
        windows,
        [&](unsigned) {
          return tight && bench.chance(0.9) ? kMinSpacing : random_spacing(bench);
        },
        [&](unsigned) { return bench.random_window(level); });
    bench.set_random_reads(0.0, false);
    bench.check_final_sums("accumulation " + std::to_string(a) + " of " +
                           std::to_string(windows) + " windows with host reads");
    idle_after_done(bench);
  }
  if (bench.host_reads_checked() < reads || bench.reads_in_flight() < reads / 4) {
    fail("only " + std::to_string(bench.host_reads_checked()) + " host reads were checked, " +
         std::to_string(bench.reads_in_flight()) + " of them with a window in flight");
  }
}

// Lane sums, C, CL, J, BS and BQ read through stat_rd: held values, values
// that change at random times, and reads while windows arrive
void test_flop_regs(Bench& bench) {
  for (unsigned round = 0; round < 200; ++round) {
    bench.set_flop_regs(bench.random_flop_regs());
    bench.step(bench.uniform(4, 8));
    const size_t first = bench.host_log().size();
    for (unsigned index = kIndexLaneSum; index <= kIndexLast; ++index) bench.host_read(index);
    bench.wait_host_idle(2000);
    if (bench.host_log().size() - first != kIndexLast - kIndexLaneSum + 1) {
      fail("flop register reads went missing");
    }
  }

  bench.set_random_flop_changes(0.2);
  bench.set_random_reads(0.5, false);
  bench.step(20000);
  run_random(bench, 300, false);
  run_random(bench, 300, true);
  bench.set_random_reads(0.0, false);
  bench.check_final_sums("flop register reads with windows");
  bench.set_random_flop_changes(0.0);
}

int64_t random_operand(Bench& bench) {
  switch (bench.uniform(0, 7)) {
    case 0:
      return -8192;
    case 1:
      return 8191;
    case 2:
      return static_cast<int64_t>(bench.uniform(0, 8191));  // unsigned 13-bit limb
    case 3:
      return bench.uniform_signed(-1, 1);
    case 4:
      return bench.chance(0.5) ? kTapLimit : -kTapLimit;
    default:
      return bench.uniform_signed(-8192, 8191);
  }
}

LaneStat random_stat(Bench& bench) {
  LaneStat stat;
  switch (bench.uniform(0, 3)) {
    case 0:
      stat.power = mask(kPowerBits);
      stat.pair = -(int64_t{1} << (kPairBits - 1));
      break;
    case 1:
      stat.power = 0;
      stat.pair = (int64_t{1} << (kPairBits - 1)) - 1;
      break;
    default:
      stat.power = bench.uniform(0, mask(kPowerBits));
      stat.pair = sign_extend(bench.uniform(0, mask(kPairBits)), kPairBits);
      break;
  }
  return stat;
}

// After done: the loop's lane RAM reads and writes and the shared
// multiplier, with host reads in between, then a new accumulation that
// must not see what the loop wrote
void test_loop_port(Bench& bench) {
  const unsigned count = static_cast<unsigned>(bench.options.number("accumulations", 6));
  for (unsigned a = 0; a < count; ++a) {
    run_random(bench, static_cast<unsigned>(bench.uniform(2, 300)), bench.chance(0.3));
    bench.check_final_sums("accumulation " + std::to_string(a) + " before the loop pass");

    bench.set_random_reads(0.2, true);
    for (unsigned burst = 0; burst < 40; ++burst) {
      const unsigned length = static_cast<unsigned>(bench.uniform(1, 40));
      for (unsigned k = 0; k < length; ++k) {
        LoopRequest request;
        const uint64_t pick = bench.uniform(0, 9);
        request.op = pick < 4 ? LoopOp::kRead : pick < 6 ? LoopOp::kWrite : LoopOp::kMultiply;
        request.lane = static_cast<unsigned>(bench.uniform(0, kLanes - 1));
        request.data = random_stat(bench);
        request.a = random_operand(bench);
        request.b = random_operand(bench);
        bench.loop_request(request);
      }
      bench.wait_loop_idle(1000);
      bench.step(bench.uniform(0, 12));
    }
    bench.set_random_reads(0.0, false);
    idle_after_done(bench);
  }
  if (bench.products_checked() < 1000 || bench.loop_reads_checked() < 1000) {
    fail("only " + std::to_string(bench.products_checked()) + " products and " +
         std::to_string(bench.loop_reads_checked()) + " loop reads were checked");
  }

  run_random(bench, 50, false);
  bench.check_final_sums("accumulation after the loop's writes");
}

// Partial windows of an accumulation, with no window in flight at the end
void partial(Bench& bench, unsigned windows, int level) {
  bench.start_accumulation();
  bench.step();
  bench.step(9 + bench.uniform(0, 20));
  for (unsigned k = 0; k < windows; ++k) {
    bench.send_window(bench.random_window(level), k == 0, false);
    bench.step();
    bench.step(random_spacing(bench) - 1);
  }
  bench.step(kWrittenBy);
}

// Zero reads between a start and the first window
void start_with_zero_reads(Bench& bench, const std::string& label, bool soft) {
  if (soft) {
    bench.soft_reset(true);
  } else {
    bench.start_accumulation();
  }
  bench.step();
  expect_zero_sums(bench, label);
}

void finish_after_start(Bench& bench, unsigned windows, const std::string& label) {
  const int level = random_level(bench);
  for (unsigned k = 0; k < windows; ++k) {
    bench.send_window(bench.random_window(level), k == 0, k + 1 == windows);
    bench.step();
    if (k + 1 < windows) bench.step(random_spacing(bench) - 1);
  }
  bench.check_final_sums(label);
  idle_after_done(bench);
}

// A new accumulation after a finished one, after an unfinished one, after a
// soft reset in TRACK and after TRACK was left
void test_restart(Bench& bench) {
  for (unsigned round = 0; round < 6; ++round) {
    run_random(bench, static_cast<unsigned>(bench.uniform(2, 40)), false);
    bench.check_final_sums("first accumulation");
    idle_after_done(bench);
    start_with_zero_reads(bench, "start after a finished accumulation", false);
    finish_after_start(bench, static_cast<unsigned>(bench.uniform(1, 30)), "after a finished one");

    partial(bench, static_cast<unsigned>(bench.uniform(1, 30)), random_level(bench));
    start_with_zero_reads(bench, "start during an accumulation", false);
    finish_after_start(bench, static_cast<unsigned>(bench.uniform(1, 30)),
                       "after an unfinished one");

    partial(bench, static_cast<unsigned>(bench.uniform(1, 30)), random_level(bench));
    start_with_zero_reads(bench, "soft reset in TRACK", true);
    finish_after_start(bench, static_cast<unsigned>(bench.uniform(1, 30)), "after a soft reset");

    // TRACK left mid-accumulation: done must stay low, a soft reset outside
    // TRACK clears the sums, and the next TRACK entry starts afresh
    partial(bench, static_cast<unsigned>(bench.uniform(1, 30)), random_level(bench));
    bench.leave_track();
    bench.step(bench.uniform(1, 200));
    bench.soft_reset(false);
    bench.step();
    expect_zero_sums(bench, "soft reset outside TRACK");
    bench.step(bench.uniform(1, 50));
    start_with_zero_reads(bench, "TRACK entered again", false);
    finish_after_start(bench, static_cast<unsigned>(bench.uniform(1, 30)), "after TRACK was left");
  }
}

// A start while a window of the previous accumulation is still being
// accumulated. The first window of the new one comes 10 cycles after the
// start at the earliest, so the two can overlap.
void test_restart_in_flight(Bench& bench) {
  for (unsigned round = 0; round < 60; ++round) {
    const int level = random_level(bench);
    const unsigned old_windows = static_cast<unsigned>(bench.uniform(1, 6));
    const bool old_complete = bench.chance(0.3);
    bench.start_accumulation();
    bench.step();
    bench.step(9 + bench.uniform(0, 8));
    for (unsigned k = 0; k < old_windows; ++k) {
      bench.send_window(bench.random_window(level), k == 0, old_complete && k + 1 == old_windows);
      bench.step();
      if (k + 1 < old_windows) bench.step(random_spacing(bench) - 1);
    }
    bench.step(bench.uniform(0, kWrittenBy - 2));

    bench.set_random_reads(0.3, true);
    bench.start_accumulation();
    bench.step();
    bench.step(9 + bench.uniform(0, 4));
    bench.set_random_reads(0.0, false);
    finish_after_start(bench, static_cast<unsigned>(bench.uniform(1, 12)),
                       "start " + std::to_string(round) + " with a window in flight");
  }
}

// rst_n in mid-accumulation, during host reads and during a loop pass
void test_reset(Bench& bench) {
  for (unsigned round = 0; round < 30; ++round) {
    const int level = random_level(bench);
    const unsigned windows = static_cast<unsigned>(bench.uniform(2, 60));
    const unsigned cut = static_cast<unsigned>(bench.uniform(0, windows - 1));
    const bool during_loop = bench.chance(0.25);
    bench.set_random_reads(0.2, false);
    bench.set_random_flop_changes(0.05);
    if (during_loop) {
      run_random(bench, windows, false);
      bench.check_final_sums("before a reset in the loop pass");
      for (unsigned k = 0; k < 30; ++k) {
        LoopRequest request;
        request.op = k % 3 == 0 ? LoopOp::kWrite : k % 3 == 1 ? LoopOp::kRead : LoopOp::kMultiply;
        request.lane = static_cast<unsigned>(bench.uniform(0, kLanes - 1));
        request.data = random_stat(bench);
        request.a = random_operand(bench);
        request.b = random_operand(bench);
        bench.loop_request(request);
      }
      bench.step(bench.uniform(1, 20));
    } else {
      bench.start_accumulation();
      bench.step();
      bench.step(9 + bench.uniform(0, 8));
      for (unsigned k = 0; k < cut; ++k) {
        bench.send_window(bench.random_window(level), k == 0, false);
        bench.step();
        bench.step(random_spacing(bench) - 1);
      }
      bench.send_window(bench.random_window(level), cut == 0, false);
      bench.step();
      bench.step(bench.uniform(0, kWrittenBy));
    }

    bench.reset(bench.uniform(1, 20));
    bench.set_random_flop_changes(0.0);
    bench.step(bench.uniform(0, 5));
    expect_zero_sums(bench, "after rst_n");
    bench.step(bench.uniform(1, 50));
    run_random(bench, static_cast<unsigned>(bench.uniform(1, 40)), bench.chance(0.3));
    bench.check_final_sums("first accumulation after rst_n");
    idle_after_done(bench);
  }
}

}  // namespace

const std::vector<TestEntry>& test_table() {
  static const std::vector<TestEntry> table = {
      {"stats_min_spacing", test_min_spacing},
      {"stats_random_spacing", test_random_spacing},
      {"stats_short", test_short},
      {"stats_host_reads", test_host_reads},
      {"stats_flop_regs", test_flop_regs},
      {"stats_loop_port", test_loop_port},
      {"stats_restart", test_restart},
      {"stats_restart_in_flight", test_restart_in_flight},
      {"stats_reset", test_reset},
  };
  return table;
}

}  // namespace stats

int main(int argc, char** argv) {
  return testbench::run_main(argc, argv, [](const stats::Options& options) {
    const stats::TestFunction run = testbench::find_test(stats::test_table(), options.test);
    auto bench = std::make_unique<stats::Bench>(options);
    bench->reset(bench->uniform(8, 16));
    run(*bench);
    bench->step(2 * stats::kWrittenBy);
    bench->finish();

    std::printf("checked: %llu host reads (%llu with a window in flight, %llu of them before it "
                "landed), %llu loop reads, %llu products\n",
                static_cast<unsigned long long>(bench->host_reads_checked()),
                static_cast<unsigned long long>(bench->reads_in_flight()),
                static_cast<unsigned long long>(bench->reads_older_state()),
                static_cast<unsigned long long>(bench->loop_reads_checked()),
                static_cast<unsigned long long>(bench->products_checked()));
  });
}
