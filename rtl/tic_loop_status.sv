// Loop health, gear counts and the update count
//
// Every field takes the results of an update at the end of its commit
// cycle. REASON reads 9 while the commit waits for the snapshot lock and 2
// from the first cycle outside TRACK, which also clears LEARNED.

module tic_loop_status
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic track,

    input logic update_done,
    input logic commit_wait,
    input logic restore_commit,
    input logic [NumLoops-1:0] learn,
    input reason_e [NumLoops-1:0] reason,
    input logic [NumLoops-1:0] clamped,
    input logic [NumLoops-1:0][StepWidth-1:0] largest,
    input logic [NumLoops-1:0] converged,
    input logic [NumLoops-1:0] diverged,
    input step_cfg_t [NumLoops-1:0] step,
    input step_cfg_t [NumLoops-1:0] restore_step,

    output health_t [NumLoops-1:0] health,
    output logic [NumLoops-1:0][GearWidth-1:0] gear,
    output logic [31:0] update_count
);

  localparam int unsigned LastStepMax = 65535;
  localparam int unsigned UpdatesMax = 255;

  logic track_last;
  logic left_track;
  logic [NumLoops-1:0] learned_q;
  reason_e [NumLoops-1:0] reason_q;
  logic [NumLoops-1:0] clamped_q;
  logic [NumLoops-1:0][7:0] updates_q;
  logic [NumLoops-1:0][15:0] last_step_q;
  logic [NumLoops-1:0][GearWidth-1:0] gear_q;
  logic [NumLoops-1:0][GearCountWidth-1:0] gear_updates_q;
  logic [NumLoops-1:0][GearCountWidth-1:0] gear_counted;
  logic [NumLoops-1:0] gear_up;
  logic [NumLoops-1:0][GearWidth-1:0] final_gear;
  logic [NumLoops-1:0][GearWidth-1:0] restored_gear;

  always_ff @(posedge clk) begin
    if (!rst_n) track_last <= 1'b0;
    else track_last <= track;
  end

  assign left_track = track_last && !track;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      learned_q <= '0;
      for (int k = 0; k < NumLoops; k++) reason_q[k] <= ReasonLearned;
    end else if (update_done) begin
      for (int k = 0; k < NumLoops; k++) begin
        learned_q[k] <= learn[k];
        reason_q[k]  <= reason[k];
      end
    end
    if (rst_n && left_track) begin
      learned_q <= '0;
      for (int k = 0; k < NumLoops; k++) reason_q[k] <= ReasonMode;
    end
  end

  // The counters and the per-loop fields sit behind clock gates that also
  // take the reset, so that none of their flops needs a hold multiplexer
  logic status_reset;
  logic count_clk;

  assign status_reset = !rst_n || soft_reset;

  tic_clock_gate u_count_gate (
      .clk(clk),
      .enable(status_reset || update_done),
      .gated_clk(count_clk)
  );

  always_ff @(posedge count_clk) begin
    update_count <= status_reset ? '0 : update_count + 1'b1;
  end

  // Gear: k steps up once u reaches GEAR_UPDATES, u saturating at 255.
  // With GEAR_UPDATES = 0 a learned update puts k at the final gear.
  always_comb begin
    for (int k = 0; k < NumLoops; k++) begin
      final_gear[k] = step[k].shift_final > step[k].shift_start ?
          step[k].shift_final - step[k].shift_start : '0;
      restored_gear[k] = restore_step[k].shift_final > restore_step[k].shift_start ?
          restore_step[k].shift_final - restore_step[k].shift_start : '0;
      gear_counted[k] = gear_updates_q[k] == '1 ? gear_updates_q[k] : gear_updates_q[k] + 1'b1;
      gear_up[k] = step[k].gear_updates != '0 &&
          gear_counted[k] >= step[k].gear_updates &&
          {1'b0, step[k].shift_start} + {1'b0, gear_q[k]} < {1'b0, step[k].shift_final};
    end
  end

  for (genvar k = 0; k < NumLoops; k++) begin : g_loop
    logic learned_clk;
    logic gear_clk;
    logic held_clamped;
    logic [7:0] held_updates;
    logic [15:0] held_last_step;
    logic [GearWidth-1:0] held_gear;
    logic [GearCountWidth-1:0] held_gear_updates;

    tic_clock_gate u_learned_gate (
        .clk(clk),
        .enable(status_reset || update_done && learn[k]),
        .gated_clk(learned_clk)
    );

    always_ff @(posedge learned_clk) begin
      if (status_reset) begin
        held_clamped <= 1'b0;
        held_updates <= '0;
        held_last_step <= '0;
      end else begin
        held_clamped <= clamped[k];
        if (held_updates != 8'(UpdatesMax)) held_updates <= held_updates + 1'b1;
        held_last_step <= largest[k] > StepWidth'(LastStepMax) ? 16'(LastStepMax) :
            largest[k][15:0];
      end
    end

    tic_clock_gate u_gear_gate (
        .clk(clk),
        .enable(status_reset || restore_commit || update_done && learn[k]),
        .gated_clk(gear_clk)
    );

    always_ff @(posedge gear_clk) begin
      if (status_reset) begin
        held_gear <= '0;
        held_gear_updates <= '0;
      end else if (restore_commit) begin
        held_gear <= restored_gear[k];
        held_gear_updates <= '0;
      end else if (step[k].gear_updates == '0) begin
        held_gear <= final_gear[k];
        held_gear_updates <= '0;
      end else if (gear_up[k]) begin
        held_gear <= held_gear + 1'b1;
        held_gear_updates <= '0;
      end else begin
        held_gear_updates <= gear_counted[k];
      end
    end

    assign clamped_q[k] = held_clamped;
    assign updates_q[k] = held_updates;
    assign last_step_q[k] = held_last_step;
    assign gear_q[k] = held_gear;
    assign gear_updates_q[k] = held_gear_updates;
  end

  always_comb begin
    for (int k = 0; k < NumLoops; k++) begin
      health[k] = '{
          last_step: last_step_q[k],
          update_count: updates_q[k],
          clamped: clamped_q[k],
          diverged: diverged[k],
          converged: converged[k],
          reason: reason_q[k],
          learned: learned_q[k]
      };
      if (left_track) begin
        health[k].reason  = ReasonMode;
        health[k].learned = 1'b0;
      end else if (commit_wait) begin
        health[k].reason = ReasonSnapshotLock;
      end
    end
  end

  assign gear = gear_q;

  logic unused_step;
  assign unused_step = ^{step[0].leak_shift, step[1].leak_shift, step[2].leak_shift,
                         restore_step[0].leak_shift, restore_step[1].leak_shift,
                         restore_step[2].leak_shift, restore_step[0].gear_updates,
                         restore_step[1].gear_updates, restore_step[2].gear_updates};

endmodule
