// Loop engine: commit cycle, borrowed resources and committed vectors

module tic_loop_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic track,

    // Statistics engine and capture
    input logic last_window,
    input logic done,
    input logic ram_req,
    input logic ram_gnt,
    input logic mul_valid,

    // Sequencer and bank
    input logic lock_now,
    input logic commit_req,
    input logic commit_take,
    input logic update_busy,
    input logic mode_hold,
    input logic [NumLanes-1:0][OffsetWidth-1:0] active_offset,
    input logic [NumLanes-1:0][GainWidth-1:0] active_gain,
    input logic [NumLanes-1:0][SkewWidth-1:0] active_skew,
    input logic [NumLanes-1:0][OffsetWidth-1:0] shadow_offset,
    input logic [NumLanes-1:0][GainWidth-1:0] shadow_gain,
    input logic [NumLanes-1:0][SkewWidth-1:0] shadow_skew,
    input logic loop_wr_en,
    input coef_kind_e loop_wr_kind,
    input logic [LaneIdxWidth-1:0] loop_wr_lane,
    input logic [CoefWidth-1:0] loop_wr_data,

    // Engine
    input logic [NumLoops-1:0] learn,
    input logic [NumLoops-1:0] clamped,
    input loop_e loop_sel,
    input logic fill_done,
    input logic running,
    input logic [LoopCycleWidth-1:0] update_cycle
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The last window arrives at the statistics engine in cycle n_last + 8
  localparam int unsigned WindowToLast = 8;
  localparam int unsigned CommitAfterLast = 8192;
  localparam int unsigned CommitDue = CommitAfterLast - WindowToLast;
  localparam int unsigned WindowCycles = SkewCommitDelay + 1;  // a+1 to a+4
  localparam int unsigned SettleCycles = WindowCycles + 1;  // loaded in a+5
  localparam int unsigned SinceWidth = 14;
  localparam int signed MeanLimit = 16 * NumLanes;

  logic [SinceWidth-1:0] since_last;
  logic counting;
  logic due;
  logic waiting;

  // Cycles since the last window of the accumulation, independent of the
  // engine's own count
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || !track) begin
      counting <= 1'b0;
      since_last <= '0;
    end else if (last_window) begin
      counting <= 1'b1;
      since_last <= SinceWidth'(1);
    end else if (counting && since_last != '1) begin
      since_last <= since_last + 1'b1;
    end
  end

  assign due = counting && since_last == SinceWidth'(CommitDue);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || commit_take) waiting <= 1'b0;
    else if (due) waiting <= 1'b1;
  end

  // Lane sums of a committed vector, taken once the skews are loaded
  function automatic int lane_total(input logic [NumLanes-1:0][OffsetWidth-1:0] values,
                                    input int width);
    int sum;
    sum = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (width == OffsetWidth) sum += int'(signed'(values[lane]));
      else sum += int'(signed'(values[lane][GainWidth-1:0]));
    end
    return sum;
  endfunction

  function automatic logic [NumLanes-1:0][OffsetWidth-1:0] widen(
      input logic [NumLanes-1:0][GainWidth-1:0] values);
    logic [NumLanes-1:0][OffsetWidth-1:0] wide;
    for (int lane = 0; lane < NumLanes; lane++) wide[lane] = OffsetWidth'(signed'(values[lane]));
    return wide;
  endfunction

  function automatic logic mean_near_zero(input int sum);
    return sum <= MeanLimit && sum >= -MeanLimit;
  endfunction

  // Borrowed resources
  resources_only_when_done :
  assert property (ram_req || mul_valid |-> done)
  else $error("loop engine used the lane RAM or the multiplier while done was low");

  ram_reads_granted :
  assert property (ram_req |-> ram_gnt)
  else $error("loop engine lane RAM read not granted in its cycle");

  // Shadow writes of a loop come after its step fields are read and in loop
  // order. A snapshot walk holds the bank's read port for 48 cycles, and with
  // more than six walks in a slot the later phases run late. We keep the slot
  // and commit bounds only for updates that never saw the lock.
  logic walked;
  logic quiet;
  logic [NumLoops-1:0] kinds_written;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || !update_busy) walked <= 1'b0;
    else if (lock_now) walked <= 1'b1;
  end

  assign quiet = !walked && !lock_now;

  always_ff @(posedge clk) begin
    if (!rst_n || !running) kinds_written <= '0;
    else if (loop_wr_en) kinds_written[loop_wr_kind] <= 1'b1;
  end

  function automatic logic after_step_read(input coef_kind_e kind,
                                           input logic [LoopCycleWidth-1:0] cycle);
    case (kind)
      CoefOffset: return cycle > LoopCycleWidth'(SlotOffset);
      CoefGain: return cycle > LoopCycleWidth'(SlotGain);
      default: return cycle > LoopCycleWidth'(SlotSkew);
    endcase
  endfunction

  function automatic logic later_written(input coef_kind_e kind,
                                         input logic [NumLoops-1:0] written);
    logic later;
    later = 1'b0;
    for (int loop = 0; loop < NumLoops; loop++) begin
      if (loop > int'(kind) && written[loop]) later = 1'b1;
    end
    return later;
  endfunction

  function automatic logic in_slot(input coef_kind_e kind, input logic [LoopCycleWidth-1:0] cycle);
    case (kind)
      CoefOffset: return after_step_read(kind, cycle) && cycle < LoopCycleWidth'(SlotGain);
      CoefGain: return after_step_read(kind, cycle) && cycle < LoopCycleWidth'(SlotSkew);
      default: return after_step_read(kind, cycle) && cycle < LoopCycleWidth'(SlotMonitor);
    endcase
  endfunction

  writes_after_step_read :
  assert property (loop_wr_en |-> running && after_step_read(loop_wr_kind, update_cycle))
  else $error("loop engine wrote the shadow bank before the loop's step fields were read");

  writes_in_loop_order :
  assert property (loop_wr_en |-> !later_written(loop_wr_kind, kinds_written))
  else $error("loop engine wrote a loop's shadow values after a later loop's");

  writes_in_slot :
  assert property (loop_wr_en && quiet |-> in_slot(loop_wr_kind, update_cycle))
  else $error("loop engine wrote outside the loop's slot in an update without walks");

  program_ends_before_commit :
  assert property (running && quiet |-> update_cycle < LoopCycleWidth'(CommitCycle))
  else $error("loop program of an update without walks running in the commit cycle");

  // Commit cycle: n_last + 8192, or the first later cycle without the lock
  // once the program has ended. A soft reset acting at the end of that cycle
  // discards the update.
  commit_on_time :
  assert property (due && update_busy && quiet && !soft_reset |-> commit_take)
  else $error("loop commit of an update without walks not in cycle n_last + 8192");

  commit_requested_when_ended :
  assert property ((due || waiting) && update_busy && !running |-> commit_req)
  else $error("loop program ended without requesting its commit");

  commit_after_lock :
  assert property (waiting && !lock_now && commit_req |-> commit_take)
  else $error("loop commit waited after the program ended with the lock free");

  commit_not_early :
  assert property (commit_take |-> due || waiting)
  else $error("loop commit took effect before cycle n_last + 8192");

  commit_not_locked :
  assert property (commit_take |-> !lock_now)
  else $error("loop commit took effect under the snapshot lock");

  mode_held :
  assert property (update_busy |-> mode_hold)
  else $error("mode in force not held during the update");

  // Committed vectors. A frozen loop keeps its active values, and a loop
  // that learned has its lane mean within 16 LSB of zero, clamped lanes or not.
  frozen_offsets_kept :
  assert property (commit_take && !learn[LoopOffset] ##1 !soft_reset [* WindowCycles] |=>
                   active_offset == $past(active_offset, SettleCycles))
  else $error("commit changed the offsets of a frozen loop");

  frozen_gains_kept :
  assert property (commit_take && !learn[LoopGain] ##1 !soft_reset [* WindowCycles] |=>
                   active_gain == $past(active_gain, SettleCycles))
  else $error("commit changed the gains of a frozen loop");

  frozen_skews_kept :
  assert property (commit_take && !learn[LoopSkew] ##1 !soft_reset [* WindowCycles] |=>
                   active_skew == $past(active_skew, SettleCycles))
  else $error("commit changed the skews of a frozen loop");

  learned_offsets_centred :
  assert property (commit_take && learn[LoopOffset] ##1
                   !soft_reset [* WindowCycles] |=>
                   mean_near_zero(lane_total(active_offset, OffsetWidth)))
  else $error("committed offsets have a lane mean beyond 16 LSB");

  learned_gains_centred :
  assert property (commit_take && learn[LoopGain] ##1
                   !soft_reset [* WindowCycles] |=>
                   mean_near_zero(lane_total(widen(active_gain), GainWidth)))
  else $error("committed gains have a lane mean beyond 16 LSB");

  learned_skews_centred :
  assert property (commit_take && learn[LoopSkew] ##1
                   !soft_reset [* WindowCycles] |=>
                   mean_near_zero(lane_total(widen(active_skew), SkewWidth)))
  else $error("committed skews have a lane mean beyond 16 LSB");

  commit_waited_for_lock :
  cover property (waiting && !lock_now && commit_take);

  commit_waited_for_program :
  cover property (waiting && running);

  // Formal twins
  //
  // make formal proves at the bank (set frozen) that a frozen loop's
  // coefficients stay bit-exact, assuming the two write rules below. The
  // engine's set loop proves the write-back rule and set loop_zero the
  // zero-sum fill. The track rule and the sums at the commit are checked
  // here only.
  function automatic logic [CoefWidth-1:0] active_word(input coef_kind_e kind,
                                                       input logic [LaneIdxWidth-1:0] lane);
    case (kind)
      CoefOffset: return active_offset[lane];
      CoefGain: return CoefWidth'(signed'(active_gain[lane]));
      default: return CoefWidth'(signed'(active_skew[lane]));
    endcase
  endfunction

  formal_writes_in_track :
  assert property (loop_wr_en |-> track)
  else $error("loop engine wrote the shadow bank outside TRACK");

  formal_frozen_writes_active :
  assert property (loop_wr_en && !learn[loop_wr_kind] |->
                   loop_wr_data == active_word(loop_wr_kind, loop_wr_lane))
  else $error("frozen loop wrote a value other than the lane's active one");

  // A loop that learned commits a vector summing to zero
  formal_offsets_sum_zero :
  assert property (commit_take && learn[LoopOffset] |->
                   lane_total(shadow_offset, OffsetWidth) == 0)
  else $error("learned offsets do not sum to zero");

  formal_gains_sum_zero :
  assert property (commit_take && learn[LoopGain] |->
                   lane_total(widen(shadow_gain), GainWidth) == 0)
  else $error("learned gains do not sum to zero");

  formal_skews_sum_zero :
  assert property (commit_take && learn[LoopSkew] |->
                   lane_total(widen(shadow_skew), SkewWidth) == 0)
  else $error("learned skews do not sum to zero");

  // The settle pass leaves the shadow vector of a learning loop summing to
  // zero
  function automatic int shadow_sum(input loop_e kind);
    case (kind)
      LoopOffset: return lane_total(shadow_offset, OffsetWidth);
      LoopGain: return lane_total(widen(shadow_gain), GainWidth);
      default: return lane_total(widen(shadow_skew), SkewWidth);
    endcase
  endfunction

  formal_fill_shadow_sums_zero :
  assert property (fill_done && learn[loop_sel] |-> shadow_sum(loop_sel) == 0)
  else $error("zero-sum fill left a shadow vector that does not sum to zero");

  formal_frozen_write_seen :
  cover property (loop_wr_en && !learn[loop_wr_kind]);

  formal_zero_sum_seen :
  cover property (commit_take && learn[LoopGain] && !clamped[LoopGain]);

  clamped_zero_sum_seen :
  cover property (commit_take && |(learn & clamped));

endmodule
