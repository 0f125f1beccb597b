#include <memory>

#include "tb_bench.h"

namespace tb {

const std::vector<TestEntry>& test_table() {
  static const std::vector<TestEntry> table = {
      {"random_coef", test_random_coef},
      {"latency_modes", test_latency_modes},
      {"commit_atomic", test_commit_atomic},
      {"saturation", test_saturation},
      {"valid_gaps", test_valid_gaps},
      {"rst_mid_traffic", test_rst_mid_traffic},
      {"stream", test_stream},
      {"reg_reset_access", test_reg_reset_access},
      {"reg_pstrb", test_reg_pstrb},
      {"reg_merge_hold", test_reg_merge_hold},
      {"reg_pslverr", test_reg_pslverr},
      {"fg_load_commit", test_fg_load_commit},
      {"mode_changes", test_mode_changes},
      {"soft_reset", test_soft_reset},
      {"reset_first_write", test_reset_first_write},
      {"snapshot_restore", test_snapshot_restore},
      {"snapshot_abort", test_snapshot_abort},
      {"irq", test_irq},
      {"random_apb", test_random_apb},
      {"reg_read_pwdata", test_reg_read_pwdata},
      {"stats_basic", test_stats_basic},
      {"stats_tdd", test_stats_tdd},
      {"stats_valid", test_stats_valid},
      {"stats_clip", test_stats_clip},
      {"stats_reset", test_stats_reset},
      {"stats_modes", test_stats_modes},
      {"stats_conc_short", test_stats_conc_short},
      {"loop_track", test_loop_track},
      {"loop_disable", test_loop_disable},
      {"loop_snapshot", test_loop_snapshot},
      {"loop_soft_reset", test_loop_soft_reset},
      {"loop_soft_reset_commit", test_loop_soft_reset_commit},
      {"loop_common_offset", test_loop_common_offset},
      {"loop_clamp_mean", test_loop_clamp_mean},
      {"loop_clamp_settle", test_loop_clamp_settle},
      {"monitor_last_step", test_monitor_last_step},
      {"loop_mode_pending", test_loop_mode_pending},
      {"loop_clip", test_loop_clip},
      {"loop_commit_cycle", test_loop_commit_cycle},
      {"loop_freeze", test_loop_freeze},
      {"loop_walks", test_loop_walks},
      {"monitor_step", test_monitor_step},
      {"monitor_diverge", test_monitor_diverge},
      {"monitor_quiet", test_monitor_quiet},
      {"irq_same_cycle", test_irq_same_cycle},
      {"starve", test_starve},
      {"monitor_reset", test_monitor_reset},
      {"power_cycle", test_power_cycle},
      {"track", test_track},
  };
  return table;
}

}  // namespace tb

int main(int argc, char** argv) {
  return testbench::run_main(argc, argv, [](const tb::Options& options) {
    const tb::TestFunction run = testbench::find_test(tb::test_table(), options.test);
    auto bench = std::make_unique<tb::Bench>(options);
    bench->env.set_limit(options.number("limit", 20'000'000));

    // Every test starts from a reset of random length
    bench->env.reset(bench->env.uniform(8, 16));
    run(*bench);
    bench->env.step(2 * tb::kLatency);
    if (bench->env.compared_cycles() == 0) tb::fail("no cycle was compared with the model");
    bench->env.finish();
  });
}
