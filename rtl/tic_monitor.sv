// Convergence and divergence flags per loop, and the starvation counter
//
// The loop program compares each learned update's largest step with the
// thresholds on its own ALU and writes the run counters here. It also leaves
// the flags' next values, which are taken, like every other result of the
// update, at the end of the commit cycle. A rising flag raises its interrupt
// event in the same cycle. The starvation counter counts TRACK cycles in
// blocks of 1024 and restarts at every accumulation start.

module tic_monitor
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic track,
    input logic acc_start,

    // Run counters, written by the loop program
    input loop_e run_loop,
    input logic conv_write,
    input logic div_write,
    input logic [MonitorRunWidth-1:0] run_value,

    // Update results in the commit cycle
    input logic update_done,
    input logic [NumLoops-1:0] learn,
    input logic [NumLoops-1:0] conv_next,
    input logic [NumLoops-1:0] div_next,
    input logic [StarveLimitWidth-1:0] starve_limit,

    output logic [NumLoops-1:0][MonitorRunWidth-1:0] conv_run,
    output logic [NumLoops-1:0][MonitorRunWidth-1:0] div_run,
    output logic [NumLoops-1:0] converged,
    output logic [NumLoops-1:0] diverged,
    output logic [NumLoops-1:0] converged_event,
    output logic [NumLoops-1:0] diverged_event,
    output logic starved_event
);

  localparam int unsigned BlockWidth = 10;

  logic [NumLoops-1:0] take;

  always_comb begin
    for (int k = 0; k < NumLoops; k++) begin
      take[k] = update_done && learn[k];
      converged_event[k] = take[k] && conv_next[k] && !converged[k];
      diverged_event[k] = take[k] && div_next[k] && !diverged[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      conv_run  <= '0;
      div_run   <= '0;
      converged <= '0;
      diverged  <= '0;
    end else begin
      if (conv_write) conv_run[run_loop] <= run_value;
      if (div_write) div_run[run_loop] <= run_value;
      for (int k = 0; k < NumLoops; k++) begin
        if (take[k]) begin
          converged[k] <= conv_next[k];
          diverged[k]  <= div_next[k];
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

  // Both counters sit behind clock gates that take the restart as well
  logic restart;
  logic cycles_clk;
  logic blocks_clk;

  assign restart = !rst_n || soft_reset || acc_start || starved_event;

  tic_clock_gate u_cycles_gate (
      .clk(clk),
      .enable(restart || track),
      .gated_clk(cycles_clk)
  );

  always_ff @(posedge cycles_clk) begin
    starve_cycles <= restart ? '0 : starve_cycles + 1'b1;
  end

  tic_clock_gate u_blocks_gate (
      .clk(clk),
      .enable(restart || block_end),
      .gated_clk(blocks_clk)
  );

  always_ff @(posedge blocks_clk) begin
    starve_blocks <= restart ? '0 : starve_blocks + 1'b1;
  end

endmodule
