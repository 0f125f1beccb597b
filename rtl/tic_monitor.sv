// Convergence and divergence monitors per loop, and the starvation counter
//
// Each monitor is a saturating run counter of learned updates and a flag
// that is recomputed only when its loop learned, in the commit cycle of the
// update. A rising flag raises its interrupt event in the same cycle. The
// starvation counter counts TRACK cycles in blocks of 1024 and restarts at
// every accumulation start.

module tic_monitor
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic track,
    input logic acc_start,

    // Update results in the commit cycle
    input logic update_done,
    input logic [NumLoops-1:0] learn,
    input logic [NumLoops-1:0] clamped,
    input logic [NumLoops-1:0][StepWidth-1:0] largest,

    // Thresholds taken at the start of the update
    input logic [ThresholdWidth-1:0] conv_threshold,
    input logic [MonitorRunWidth-1:0] conv_count,
    input logic [ThresholdWidth-1:0] div_threshold,
    input logic [MonitorRunWidth-1:0] div_count,
    input logic [StarveLimitWidth-1:0] starve_limit,

    output logic [NumLoops-1:0] converged,
    output logic [NumLoops-1:0] diverged,
    output logic [NumLoops-1:0] converged_event,
    output logic [NumLoops-1:0] diverged_event,
    output logic starved_event
);

  localparam int unsigned BlockWidth = 10;

  logic [NumLoops-1:0][MonitorRunWidth-1:0] conv_run;
  logic [NumLoops-1:0][MonitorRunWidth-1:0] div_run;
  logic [NumLoops-1:0][MonitorRunWidth-1:0] conv_run_next;
  logic [NumLoops-1:0][MonitorRunWidth-1:0] div_run_next;
  logic [NumLoops-1:0] conv_flag_next;
  logic [NumLoops-1:0] div_flag_next;
  logic [NumLoops-1:0] take;

  // Run counters and flags
  always_comb begin
    for (int k = 0; k < NumLoops; k++) begin
      take[k] = update_done && learn[k];

      if (largest[k] < StepWidth'(conv_threshold)) begin
        conv_run_next[k] = conv_run[k] == '1 ? conv_run[k] : conv_run[k] + 1'b1;
      end else begin
        conv_run_next[k] = '0;
      end

      if (largest[k] > StepWidth'(div_threshold) || clamped[k]) begin
        div_run_next[k] = div_run[k] == '1 ? div_run[k] : div_run[k] + 1'b1;
      end else begin
        div_run_next[k] = '0;
      end

      conv_flag_next[k] = conv_run_next[k] >= conv_count;
      div_flag_next[k]  = div_run_next[k] >= div_count;

      converged_event[k] = take[k] && conv_flag_next[k] && !converged[k];
      diverged_event[k] = take[k] && div_flag_next[k] && !diverged[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      conv_run  <= '0;
      div_run   <= '0;
      converged <= '0;
      diverged  <= '0;
    end else begin
      for (int k = 0; k < NumLoops; k++) begin
        if (take[k]) begin
          conv_run[k]  <= conv_run_next[k];
          div_run[k]   <= div_run_next[k];
          converged[k] <= conv_flag_next[k];
          diverged[k]  <= div_flag_next[k];
        end
      end
    end
  end

  // Starvation in blocks of 1024 TRACK cycles
  logic [BlockWidth-1:0] starve_cycles;
  logic [StarveLimitWidth-1:0] starve_blocks;
  logic block_end;

  assign block_end = track && starve_cycles == '1;
  assign starved_event = block_end && !soft_reset && !acc_start && starve_limit != '0 &&
      starve_blocks >= starve_limit - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || acc_start || starved_event) begin
      starve_cycles <= '0;
      starve_blocks <= '0;
    end else if (track) begin
      starve_cycles <= starve_cycles + 1'b1;
      if (block_end) starve_blocks <= starve_blocks + 1'b1;
    end
  end

endmodule
