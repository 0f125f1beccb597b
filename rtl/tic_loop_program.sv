// Loop engine sequencer: update start, program counter, lanes and commit
//
// An update starts six cycles after done rises, in cycle u0 = n_last + 48,
// and runs the program of tic_loop_program_rom from its first instruction.
// Each phase waits for its slot, so the program's timing depends neither on
// the data nor on bank grants, and the commit is requested in cycle
// u0 + 8144 = n_last + 8192 and held until the sequencer takes it. Four more
// cycles keep the mode while the new set is loaded.

module tic_loop_program
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic done,

    input logic rd_grant,
    input logic commit_take,
    input logic flag,
    input logic no_leak,
    input logic frozen,
    input logic clamped,
    input logic conc_complete,

    output loop_instr_t instr,
    output logic start,
    output logic running,
    output logic go,
    output logic [LaneIdxWidth-1:0] lane,
    output loop_e loop_sel,
    output logic [LoopCycleWidth-1:0] update_cycle,
    output logic commit_req,
    output logic busy
);

  localparam int unsigned StartDelay = 6;
  localparam int unsigned CommitWindowCycles = SkewCommitDelay + 1;
  localparam int unsigned LastLane = NumLanes - 1;
  localparam int unsigned LastPass = ZeroSumPasses - 1;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateCommit,
    StateWindow
  } state_e;

  state_e state;
  logic [2:0] ready_count;
  logic ready;
  logic [1:0] window_cycle;
  logic [LoopPcWidth-1:0] pc;
  logic [LoopPcWidth-1:0] pc_next;
  logic [LoopPcWidth-1:0] return_pc;
  logic [1:0] pass;
  logic stall;
  logic cond_true;
  logic last_lane;

  tic_loop_program_rom u_rom (
      .pc(pc),
      .instr(instr)
  );

  // Update start. UPDATE_BUSY is high in the start cycle even when a soft
  // reset at its end keeps the update from starting.
  assign ready = state == StateIdle && done && ready_count == 3'(StartDelay);
  assign start = ready && !soft_reset;

  always_ff @(posedge clk) begin
    if (!rst_n || !done || state != StateIdle) ready_count <= '0;
    else if (ready_count != 3'(StartDelay)) ready_count <= ready_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) update_cycle <= '0;
    else if (start) update_cycle <= LoopCycleWidth'(1);
    else if (state != StateIdle && update_cycle != '1) update_cycle <= update_cycle + 1'b1;
  end

  // Conditions and stall
  assign last_lane = lane == LaneIdxWidth'(LastLane);

  always_comb begin
    case (instr.cond)
      CondFlag: cond_true = flag;
      CondNotFlag: cond_true = !flag;
      CondNoLeak: cond_true = no_leak;
      CondFrozen: cond_true = frozen;
      CondClamped: cond_true = clamped;
      CondConcComplete: cond_true = conc_complete;
      CondLastLane: cond_true = last_lane;
      default: cond_true = 1'b1;
    endcase
  end

  assign running = state == StateRun;
  assign stall = instr.coef && !rd_grant;
  assign go = running && !stall && cond_true;

  // Program counter
  always_comb begin
    pc_next = pc + 1'b1;
    case (instr.next)
      NextLane: if (!last_lane) pc_next = instr.target;
      NextWait: if (update_cycle <= instr.imm[LoopCycleWidth-1:0]) pc_next = pc;
      NextJump, NextCall: pc_next = instr.target;
      NextBranch: if (cond_true) pc_next = instr.target;
      NextReturn: pc_next = return_pc;
      NextPass: if (pass != 2'(LastPass)) pc_next = instr.target;
      NextLoop: if (loop_sel != LoopSkew) pc_next = instr.target;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      state <= StateIdle;
      pc <= '0;
      return_pc <= '0;
      lane <= '0;
      pass <= '0;
      loop_sel <= LoopOffset;
      window_cycle <= '0;
    end else begin
      case (state)
        StateIdle: begin
          if (start) begin
            state <= StateRun;
            pc <= '0;
            lane <= '0;
            pass <= '0;
            loop_sel <= LoopOffset;
          end
        end
        StateRun: begin
          if (!stall) begin
            pc <= pc_next;
            if (instr.next == NextCall) return_pc <= pc + 1'b1;
            if (instr.next == NextLane || (go && instr.act == ActLaneZero)) begin
              lane <= last_lane || instr.next != NextLane ? '0 : lane + 1'b1;
            end
            if (instr.next == NextPass) pass <= pass == 2'(LastPass) ? '0 : pass + 1'b1;
            if (instr.next == NextLoop && loop_sel != LoopSkew) loop_sel <= loop_e'(loop_sel + 1'b1);
            if (go && instr.act == ActSetLoop) loop_sel <= loop_e'(instr.imm[1:0]);
            if (instr.next == NextCommit) state <= StateCommit;
          end
        end
        StateCommit: begin
          if (commit_req && commit_take) state <= StateWindow;
        end
        default: begin
          window_cycle <= window_cycle + 1'b1;
          if (window_cycle == 2'(CommitWindowCycles - 1)) begin
            state <= StateIdle;
            window_cycle <= '0;
          end
        end
      endcase
    end
  end

  assign commit_req = state == StateCommit && update_cycle >= LoopCycleWidth'(CommitCycle);
  assign busy = ready || state != StateIdle;

endmodule
