// Everything a test drives the block with
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_apb.h"
#include "tb_env.h"
#include "tb_host.h"
#include "tb_stim.h"

namespace tb {

struct Bench {
  explicit Bench(const Options& options)
      : env(options), adc(env), radio(env), apb(env), host(env, apb) {}

  uint64_t cycles(uint64_t fallback) const { return env.options.number("cycles", fallback); }

  Env env;
  AdcSource adc;
  RadioControl radio;
  Apb apb;
  Host host;
};

using TestFunction = void (*)(Bench&);

struct TestEntry {
  const char* name;
  TestFunction run;
};

const std::vector<TestEntry>& test_table();

// Correction path
void test_random_coef(Bench& bench);
void test_latency_modes(Bench& bench);
void test_commit_atomic(Bench& bench);
void test_saturation(Bench& bench);
void test_valid_gaps(Bench& bench);
void test_rst_mid_traffic(Bench& bench);
void test_stream(Bench& bench);

// The 48 coefficients of a text file, offsets, gains and skews by lane
tic::CoefSet read_coefficients(const std::string& path);

// Registers and modes
void test_reg_reset_access(Bench& bench);
void test_reg_pstrb(Bench& bench);
void test_reg_merge_hold(Bench& bench);
void test_reg_pslverr(Bench& bench);
void test_fg_load_commit(Bench& bench);
void test_mode_changes(Bench& bench);
void test_soft_reset(Bench& bench);
void test_reset_first_write(Bench& bench);
void test_snapshot_restore(Bench& bench);
void test_snapshot_abort(Bench& bench);
void test_irq(Bench& bench);
void test_random_apb(Bench& bench);
void test_reg_read_pwdata(Bench& bench);

// Calibration statistics
void test_stats_basic(Bench& bench);
void test_stats_tdd(Bench& bench);
void test_stats_valid(Bench& bench);
void test_stats_clip(Bench& bench);
void test_stats_reset(Bench& bench);
void test_stats_modes(Bench& bench);
void test_stats_conc_short(Bench& bench);

// Loop update
void test_loop_track(Bench& bench);
void test_loop_disable(Bench& bench);
void test_loop_snapshot(Bench& bench);
void test_loop_soft_reset(Bench& bench);
void test_loop_soft_reset_commit(Bench& bench);
void test_loop_common_offset(Bench& bench);
void test_loop_clamp_mean(Bench& bench);
void test_loop_clamp_settle(Bench& bench);
void test_monitor_last_step(Bench& bench);
void test_loop_mode_pending(Bench& bench);
void test_loop_clip(Bench& bench);
void test_loop_commit_cycle(Bench& bench);
void test_loop_freeze(Bench& bench);
void test_loop_walks(Bench& bench);

// Monitors, interrupt and starvation
void test_monitor_step(Bench& bench);
void test_monitor_diverge(Bench& bench);
void test_monitor_quiet(Bench& bench);
void test_irq_same_cycle(Bench& bench);
void test_starve(Bench& bench);
void test_monitor_reset(Bench& bench);
void test_power_cycle(Bench& bench);

// Convergence from a stimulus file
void test_track(Bench& bench);

}  // namespace tb
