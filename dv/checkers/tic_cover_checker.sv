// Cover points of the test plan's cases that span units

module tic_cover_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic track,

    // Radio control and qualification
    input logic rx_window,
    input logic rx_blocked,
    input logic agc_step,
    input logic [HoldoffWidth-1:0] agc_holdoff,
    input logic word_open,
    input logic candidate_decided,
    input logic in_accumulation,
    input logic window_ok,

    // Loop engine
    input logic update_done,
    input logic conc_hit,
    input logic [1:0] fill_pass,
    input logic settle_carry,
    input health_t [NumLoops-1:0] health,
    input logic [NumLoops-1:0] converged_event,
    input logic [NumLoops-1:0] diverged_event,
    input logic starved_event,

    // Sequencer and register block
    input logic restore_busy,
    input logic restore_error,
    input logic mode_write,
    input logic shadow_write,
    input logic commit_busy
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A mode request held over the commit in cycle a takes effect at the end
  // of a+5, or of a+6 when its write completed in a+5, so TRACK reads low
  // from a+6 or a+7
  localparam int unsigned ModeAfterCommit = SkewCommitDelay + 4;

  // Receive gap or its hold-off at the words n-1 .. n+2 of a candidate
  // decided in cycle n+3, aligned with the qualifier's good history
  logic [DecisionDelay:0] rx_gap_history;
  logic window_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) rx_gap_history <= '0;
    else rx_gap_history <= {rx_gap_history[DecisionDelay-1:0], !rx_window || rx_blocked};
  end

  assign window_dropped = candidate_decided && in_accumulation && !window_ok;

  // Qualification
  window_dropped_rx_gap :
  cover property (window_dropped && rx_gap_history != '0);

  agc_step_in_accumulation :
  cover property (agc_step && agc_holdoff != '0 && word_open);

  concentration_test_fired :
  cover property (update_done && conc_hit);

  // Freeze reasons of each loop, shown from the cycle after the commit
  offset_frozen_disabled :
  cover property (update_done ##1 health[LoopOffset].reason == ReasonDisabled);
  offset_frozen_clipping :
  cover property (update_done ##1 health[LoopOffset].reason == ReasonClipping);
  offset_frozen_tone :
  cover property (update_done ##1 health[LoopOffset].reason == ReasonOffsetTone);

  gain_frozen_disabled :
  cover property (update_done ##1 health[LoopGain].reason == ReasonDisabled);
  gain_frozen_clipping :
  cover property (update_done ##1 health[LoopGain].reason == ReasonClipping);
  gain_frozen_low_power :
  cover property (update_done ##1 health[LoopGain].reason == ReasonLowPower);
  gain_frozen_spread :
  cover property (update_done ##1 health[LoopGain].reason == ReasonSpread);

  skew_frozen_disabled :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonDisabled);
  skew_frozen_clipping :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonClipping);
  skew_frozen_low_power :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonLowPower);
  skew_frozen_spread :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonSpread);
  skew_frozen_nyquist :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonNyquist);
  skew_frozen_near_dc :
  cover property (update_done ##1 health[LoopSkew].reason == ReasonNearDc);

  // REASON 9 and 2 are shown for all loops alike
  reason_lock_shown :
  cover property (health[LoopOffset].reason == ReasonSnapshotLock);

  mode_left_after_commit :
  cover property (update_done ##[1:ModeAfterCommit] !track);

  vector_clamped :
  cover property (update_done ##1 (health[LoopOffset].clamped || health[LoopGain].clamped ||
                                   health[LoopSkew].clamped));

  zero_sum_second_pass :
  cover property (fill_pass == 2'd1);

  zero_sum_settle_carried :
  cover property (settle_carry);

  // Monitors
  converged_rose :
  cover property (converged_event != '0);

  diverged_rose :
  cover property (diverged_event != '0);

  starved :
  cover property (starved_event);

  // Sequencer and register block
  restore_crc_mismatch :
  cover property (restore_error);

  mode_write_held_by_restore :
  cover property (mode_write && restore_busy);

  shadow_write_held :
  cover property (shadow_write && commit_busy);

endmodule
