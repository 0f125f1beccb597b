// Monitors: flags move only at learned updates, events only on rising flags

module tic_monitor_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic track,
    input logic acc_start,
    input logic update_done,
    input logic [NumLoops-1:0] learn,
    input loop_e run_loop,
    input logic conv_write,
    input logic div_write,
    input logic [MonitorRunWidth-1:0] run_value,
    input logic [NumLoops-1:0] converged,
    input logic [NumLoops-1:0] diverged,
    input logic [NumLoops-1:0] converged_event,
    input logic [NumLoops-1:0] diverged_event,
    input logic [NumLoops-1:0][MonitorRunWidth-1:0] conv_run,
    input logic [NumLoops-1:0][MonitorRunWidth-1:0] div_run,
    input logic starved_event
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar k = 0; k < NumLoops; k++) begin : g_loop
    // Flags hold outside learned updates, and the program writes a run
    // counter only for a loop that learns
    a_flags_hold :
    assert property (!(update_done && learn[k]) && !soft_reset |=>
        $stable(converged[k]) && $stable(diverged[k]));
    a_runs_of_learning_loops :
    assert property ((conv_write || div_write) && run_loop == loop_e'(k) |-> learn[k]);

    // An event is a rising flag
    a_converged_event :
    assert property (converged_event[k] |-> update_done && learn[k] && !converged[k] ##1
        converged[k]);
    a_diverged_event :
    assert property (diverged_event[k] |-> update_done && learn[k] && !diverged[k] ##1
        diverged[k]);
    a_converged_rise :
    assert property (!converged[k] && !soft_reset ##1 converged[k] |-> $past(converged_event[k]));
    a_diverged_rise :
    assert property (!diverged[k] && !soft_reset ##1 diverged[k] |-> $past(diverged_event[k]));

    // Run counters restart or count up, saturating, and never wrap
    a_conv_saturates :
    assert property (conv_write && run_loop == loop_e'(k) |->
        run_value == '0 || run_value == (conv_run[k] == '1 ? conv_run[k] : conv_run[k] + 1'b1));
    a_div_saturates :
    assert property (div_write && run_loop == loop_e'(k) |->
        run_value == '0 || run_value == (div_run[k] == '1 ? div_run[k] : div_run[k] + 1'b1));
  end

  // Starvation counts only TRACK cycles outside accumulation starts
  a_starved_in_track :
  assert property (starved_event |-> track && !acc_start && !soft_reset);

endmodule
