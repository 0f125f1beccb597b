// Loop engine: frozen write-back and zero-sum fill
//
// The harness stands in for the bank. It keeps the shadow copy of the loop
// in work from the engine's write port and returns it on shadow reads, and
// it returns a solver-chosen active value for one probed kind and lane.
// The properties are invariants over the program counter, most of them tied
// to addresses of the program table, and fall into five layers. Each set
// proves one layer by induction from reset and assumes only layers that
// other sets prove without it, so the assumptions form no cycle:
//
//   loop        1  program structure, lanes of a pass, frozen write-back
//   loop_fill   2  values in range, settle lane steps, CLAMPED   assumes 1
//   loop_lanes  3  harness sums over the lanes written           assumes 1
//   loop_total  4  T of the step and spread passes               assumes 1
//   loop_zero   5  settle pass and zero-sum result               assumes 1 to 4
//
// One induction over all of them did not finish in 20 minutes. The cover
// tasks assume every layer and start from any state that meets them,
// because the fill lies more than 1,000 cycles after the start of an update.

`ifndef TIC_LOOP_LAYER
`define TIC_LOOP_LAYER 1
`endif

`define TIC_LOOP_PROPERTY(layer, name, expr) \
  if (!AssumeAll && (layer) == Layer) begin : g_``name \
    name : assert property (@(posedge clk) !settled || (expr)); \
  end else if (AssumeAll || Assumed[layer]) begin : g_``name \
    name : assume property (@(posedge clk) !settled || (expr)); \
  end

module tic_loop_formal
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cal_cfg_t cal_cfg,
    input logic track,
    input logic soft_reset,
    input logic acc_start,
    input logic commit_take,
    input logic rd_grant,
    input logic restore_commit,
    input logic done,
    input logic ram_gnt,
    input lane_stat_t ram_rdata,
    input logic [ProductWidth-1:0] mul_product,
    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,
    input logic [CoefWidth-1:0] active_data,
    input logic [CoefWidth-1:0] probe_next,
    input logic [NumLanes-1:0][CoefWidth-1:0] shadow_next
);

  localparam int unsigned Layer = `TIC_LOOP_LAYER;
  localparam int unsigned LayerProgram = 1;
  localparam int unsigned LayerFill = 2;
  localparam int unsigned LayerLanes = 3;
  localparam int unsigned LayerTotal = 4;
  localparam int unsigned LayerZero = 5;
  localparam logic [LayerZero:0] Assumed =
      Layer == LayerFill || Layer == LayerLanes || Layer == LayerTotal ? 6'b000010 :
      Layer == LayerZero ? 6'b011110 : 6'b000000;
`ifdef TIC_LOOP_COVER
  localparam bit AssumeAll = 1'b1;
`else
  localparam bit AssumeAll = 1'b0;
`endif

  localparam int unsigned AccWidth = LoopAccWidth;
  localparam int unsigned SumWidth = VectorSumWidth;
  localparam logic [NumLanes-1:0] AllLanes = '1;

  // Addresses of the program table (rtl/gen_loop_program.py). The layout
  // check below fails if the table moves under them.
  localparam int unsigned PcTestsTail = 92;  // after the last lane loop of the tests
  localparam int unsigned PcOffsetSet = 102;
  localparam int unsigned PcOffsetBranch = 103;
  localparam int unsigned PcOffsetStep = 108;
  localparam int unsigned PcOffsetStepCall = 110;
  localparam int unsigned PcOffsetStepNext = 111;
  localparam int unsigned PcOffsetFillCall = 112;
  localparam int unsigned PcOffsetFillReturn = 113;
  localparam int unsigned PcOffsetFrozen = 114;
  localparam int unsigned PcGainWait = 115;
  localparam int unsigned PcGainSet = 116;
  localparam int unsigned PcGainBranch = 117;
  localparam int unsigned PcGainStep = 121;
  localparam int unsigned PcGainStepCall = 123;
  localparam int unsigned PcGainStepNext = 124;
  localparam int unsigned PcGainFillCall = 125;
  localparam int unsigned PcGainFillReturn = 126;
  localparam int unsigned PcGainFrozen = 127;
  localparam int unsigned PcSkewWait = 128;
  localparam int unsigned PcSkewSet = 129;
  localparam int unsigned PcSkewBranch = 130;
  localparam int unsigned PcSkewMeanCall = 178;
  localparam int unsigned PcSkewMeanEnd = 182;
  localparam int unsigned PcSkewStepFirst = 183;
  localparam int unsigned PcSkewStep = 184;
  localparam int unsigned PcSkewStepCall = 188;
  localparam int unsigned PcSkewStepLast = 189;
  localparam int unsigned PcSkewPairCall = 190;
  localparam int unsigned PcSkewStepNext = 191;
  localparam int unsigned PcSkewStepEnd = 192;
  localparam int unsigned PcSkewFillCall = 193;
  localparam int unsigned PcSkewFillReturn = 194;
  localparam int unsigned PcSkewFrozen = 195;
  localparam int unsigned PcMonitorWait = 196;
  localparam int unsigned PcStep = 220;
  localparam int unsigned PcStepLow = 238;
  localparam int unsigned PcStepWrite = 242;
  localparam int unsigned PcFill = 243;
  localparam int unsigned PcFillDivide = 248;
  localparam int unsigned PcFillDivideEnd = 250;
  localparam int unsigned PcFillStart = 256;
  localparam int unsigned PcFillRead = 257;
  localparam int unsigned PcFillLow = 260;
  localparam int unsigned PcFillWrite = 264;
  localparam int unsigned PcFillPass = 265;
  localparam int unsigned PcSettle = 266;
  localparam int unsigned PcSettleTotal = 267;
  localparam int unsigned PcSettleRead = 268;
  localparam int unsigned PcSettleLoad = 269;
  localparam int unsigned PcSettleLow = 271;
  localparam int unsigned PcSettleWrite = 275;
  localparam int unsigned PcFillReturn = 276;
  localparam int unsigned PcFrozen = 277;
  localparam int unsigned PcFrozenLoad = 278;
  localparam int unsigned PcFrozenWrite = 279;
  localparam int unsigned PcFrozenReturn = 280;
  localparam int unsigned PcPair = 281;
  localparam int unsigned PcLast = 299;

  // Probed active entry, chosen by the solver and held
  coef_kind_e probe_kind;
  logic [LaneIdxWidth-1:0] probe_lane;

  always_ff @(posedge clk) begin
    probe_kind <= probe_kind;
    probe_lane <= probe_lane;
  end

  logic commit_req;
  logic mode_hold;
  logic update_busy;
  logic rd_req;
  logic rd_active;
  coef_kind_e rd_kind;
  logic [LaneIdxWidth-1:0] rd_lane;
  logic [CoefWidth-1:0] rd_data;
  logic wr_en;
  coef_kind_e wr_kind;
  logic [LaneIdxWidth-1:0] wr_lane;
  logic [CoefWidth-1:0] wr_data;
  logic ram_req;
  logic [LaneIdxWidth-1:0] ram_lane;
  logic mul_valid;
  logic [MulWidth-1:0] mul_a;
  logic [MulWidth-1:0] mul_b;
  health_t [NumLoops-1:0] health;
  logic [31:0] update_count;
  logic [NumLoops-1:0][GearWidth-1:0] gear;
  logic update_done_event;
  logic [NumLoops-1:0] converged_event;
  logic [NumLoops-1:0] diverged_event;
  logic starved_event;

  tic_loop_layout u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cal_cfg           (cal_cfg),
      .ctrl_track        (track),
      .ctrl_soft_reset   (soft_reset),
      .ctrl_acc_start    (acc_start),
      .seq_commit_req    (commit_req),
      .seq_commit_take   (commit_take),
      .seq_mode_hold     (mode_hold),
      .seq_update_busy   (update_busy),
      .seq_rd_req        (rd_req),
      .seq_rd_active     (rd_active),
      .seq_rd_kind       (rd_kind),
      .seq_rd_lane       (rd_lane),
      .seq_rd_grant      (rd_grant),
      .seq_rd_data       (rd_data),
      .seq_wr_en         (wr_en),
      .seq_wr_kind       (wr_kind),
      .seq_wr_lane       (wr_lane),
      .seq_wr_data       (wr_data),
      .seq_restore_commit(restore_commit),
      .stat_done         (done),
      .stat_ram_req      (ram_req),
      .stat_ram_lane     (ram_lane),
      .stat_ram_gnt      (ram_gnt),
      .stat_ram_rdata    (ram_rdata),
      .stat_mul_valid    (mul_valid),
      .stat_mul_a        (mul_a),
      .stat_mul_b        (mul_b),
      .stat_mul_product  (mul_product),
      .lane_sum          (lane_sum),
      .word_count        (word_count),
      .clip_count        (clip_count),
      .conc_blocks       (conc_blocks),
      .conc_sum          (conc_sum),
      .conc_square       (conc_square),
      .health            (health),
      .update_count      (update_count),
      .gear              (gear),
      .update_done_event (update_done_event),
      .converged_event   (converged_event),
      .diverged_event    (diverged_event),
      .starved_event     (starved_event)
  );

  // Engine state
  logic [LoopPcWidth-1:0] pc;
  logic [LoopPcWidth-1:0] return_pc;
  logic running;
  logic go;
  loop_instr_t instr;
  logic [LaneIdxWidth-1:0] lane;
  loop_e loop_sel;
  logic [AccWidth-1:0] acc;
  logic flag;
  logic [SumWidth-1:0] total;
  logic [SumWidth-1:0] fill_total;
  logic [1:0] pass;
  logic fill_rotate;
  logic [LoopWordWidth-1:0] tmp;
  logic [NumLoops-1:0] learn;
  logic [NumLoops-1:0] clamped;
  logic [CoefWidth-1:0] coef;
  logic signed [CoefWidth-1:0] range_low;
  logic signed [CoefWidth-1:0] range_high;

  assign pc = u_dut.u_loop.u_program.pc;
  assign return_pc = u_dut.u_loop.u_program.return_pc;
  assign running = u_dut.u_loop.running;
  assign go = u_dut.u_loop.go;
  assign instr = u_dut.u_loop.instr;
  assign lane = u_dut.u_loop.lane;
  assign loop_sel = u_dut.u_loop.loop_sel;
  assign acc = u_dut.u_loop.acc;
  assign flag = u_dut.u_loop.flag;
  assign total = u_dut.u_loop.total;
  assign fill_total = u_dut.u_loop.fill_total;
  assign pass = u_dut.u_loop.u_program.pass;
  assign fill_rotate = u_dut.u_loop.fill_rotate;
  assign tmp = u_dut.u_loop.tmp;
  assign learn = u_dut.u_loop.learn;
  assign clamped = u_dut.u_loop.clamped;
  assign coef = u_dut.u_loop.coef;
  assign range_low = u_dut.u_loop.range_low;
  assign range_high = u_dut.u_loop.range_high;

  // Bank model. Inside an update the shadow copy changes only by the
  // engine's writes and the active copy not at all: the host writes and
  // commits only in FOREGROUND, which the mode hold keeps out, a reload comes
  // only with a mode change or a soft reset, which ends the program, and the
  // loop's own commit follows the program. Between updates both are free.
  // The engine reads and writes only the kind of loop_sel, so we keep the
  // shadow copy of that kind alone and load it with free values whenever
  // SetLoop picks a loop.
  logic [NumLanes-1:0][CoefWidth-1:0] shadow;
  logic [CoefWidth-1:0] probe_value;
  logic probe_read;
  logic set_loop;

  assign set_loop = go && instr.act == ActSetLoop;

  always_ff @(posedge clk) begin
    if (!running || set_loop) shadow <= shadow_next;
    else if (wr_en) shadow[wr_lane] <= wr_data;
    if (!running) probe_value <= probe_next;
  end

  assign probe_read = rd_kind == probe_kind && rd_lane == probe_lane;

  always_comb begin
    if (!rd_active) rd_data = shadow[rd_lane];
    else rd_data = probe_read ? probe_value : active_data;
  end

  // Program position
  function automatic logic between(input logic [LoopPcWidth-1:0] at, input int unsigned low,
                                  input int unsigned high);
    return at >= LoopPcWidth'(low) && at <= LoopPcWidth'(high);
  endfunction

  logic in_step;
  logic in_fill;
  logic in_frozen;
  logic in_pair;
  logic [LoopPcWidth-1:0] home;
  logic learning;
  logic frozen;
  logic [1:0] home_loop;

  assign in_step = between(pc, PcStep, PcStepWrite);
  assign in_fill = between(pc, PcFill, PcFillReturn);
  assign in_frozen = between(pc, PcFrozen, PcFrozenReturn);
  assign in_pair = between(pc, PcPair, PcLast);
  assign home = in_step || in_fill || in_frozen || in_pair ? return_pc : pc;

  assign learning = running && !in_frozen &&
      (between(home, PcOffsetBranch + 1, PcOffsetFillReturn) ||
       between(home, PcGainBranch + 1, PcGainFillReturn) ||
       between(home, PcSkewBranch + 1, PcSkewFillReturn));
  assign frozen = running && (in_frozen || pc == LoopPcWidth'(PcOffsetFrozen) ||
      pc == LoopPcWidth'(PcGainFrozen) || pc == LoopPcWidth'(PcSkewFrozen));

  always_comb begin
    if (between(home, PcOffsetBranch, PcGainWait)) home_loop = 2'(LoopOffset);
    else if (between(home, PcGainBranch, PcSkewWait)) home_loop = 2'(LoopGain);
    else home_loop = 2'(LoopSkew);
  end

  // Harness record of the current pass: lanes written and the sum of the
  // values written since SetLoop or FillStart
  logic [NumLanes-1:0] written;
  logic [SumWidth-1:0] written_sum;
  logic pass_clear;
  logic fill_start;

  assign pass_clear = go && (instr.act == ActSetLoop || instr.act == ActFillStart);
  assign fill_start = go && instr.act == ActFillStart;

  always_ff @(posedge clk) begin
    if (!running || pass_clear) begin
      written <= '0;
      written_sum <= '0;
    end else if (wr_en) begin
      written[wr_lane] <= 1'b1;
      written_sum <= written_sum + SumWidth'(signed'(wr_data));
    end
  end

  // Sums and lane masks. A sum adds the lanes from lane start on.
  function automatic logic [SumWidth-1:0] lane_sum_of(
      input logic [NumLanes-1:0] mask, input logic [NumLanes-1:0][CoefWidth-1:0] values,
      input logic [LaneIdxWidth-1:0] start);
    logic [SumWidth-1:0] sum;
    logic [LaneIdxWidth-1:0] at;
    sum = '0;
    for (int k = 0; k < NumLanes; k++) begin
      at = start + LaneIdxWidth'(k);
      if (mask[at]) sum = sum + SumWidth'(signed'(values[at]));
    end
    return sum;
  endfunction

  function automatic logic [NumLanes-1:0] lanes_below(input logic [LaneIdxWidth-1:0] limit);
    logic [NumLanes-1:0] mask;
    for (int l = 0; l < NumLanes; l++) mask[l] = l < int'(limit);
    return mask;
  endfunction

  function automatic logic [NumLanes-1:0] lanes_upto(input logic [LaneIdxWidth-1:0] limit);
    logic [NumLanes-1:0] mask;
    for (int l = 0; l < NumLanes; l++) mask[l] = l <= int'(limit);
    return mask;
  endfunction

  // The fill visits lane (start + k) mod 16 in its k-th lane step
  function automatic logic [NumLanes-1:0] lanes_visited(input logic [LaneIdxWidth-1:0] count,
                                                        input logic [LaneIdxWidth-1:0] start);
    logic [NumLanes-1:0] mask;
    for (int l = 0; l < NumLanes; l++) mask[l] = LaneIdxWidth'(LaneIdxWidth'(l) - start) < count;
    return mask;
  endfunction

  function automatic logic lanes_in_range(input logic [NumLanes-1:0] mask,
                                          input logic [NumLanes-1:0][CoefWidth-1:0] values,
                                          input logic signed [CoefWidth-1:0] bottom,
                                          input logic signed [CoefWidth-1:0] top);
    logic ok;
    ok = 1'b1;
    for (int l = 0; l < NumLanes; l++) begin
      if (mask[l]) ok = ok && signed'(values[l]) >= bottom && signed'(values[l]) <= top;
    end
    return ok;
  endfunction

  function automatic logic [NumLanes-1:0] lanes_at_limit(
      input logic [NumLanes-1:0][CoefWidth-1:0] values, input logic [CoefWidth-1:0] bottom,
      input logic [CoefWidth-1:0] top);
    logic [NumLanes-1:0] mask;
    for (int l = 0; l < NumLanes; l++) mask[l] = values[l] == bottom || values[l] == top;
    return mask;
  endfunction

  // While R is positive every lane the settle pass has visited sits at lo,
  // and while it is negative at hi
  function automatic logic limits_follow_rest(input logic [NumLanes-1:0] mask,
                                              input logic [NumLanes-1:0][CoefWidth-1:0] values,
                                              input logic signed [SumWidth-1:0] rest,
                                              input logic [CoefWidth-1:0] bottom,
                                              input logic [CoefWidth-1:0] top);
    logic ok;
    ok = 1'b1;
    for (int l = 0; l < NumLanes; l++) begin
      if (mask[l] && rest > 0) ok = ok && values[l] == bottom;
      if (mask[l] && rest < 0) ok = ok && values[l] == top;
    end
    return ok;
  endfunction

  // Visiting order. The harness keeps a second copy of the shadow values
  // and of the lanes written, indexed by the visit k = (lane - r) mod 16,
  // and the sums of the fill are taken over it. The solver then finds the
  // write of the k-th lane step at index k, as for a step pass. Over the
  // lane-indexed copy the sums of the fill did not close within the time
  // limit.
  logic [NumLanes-1:0][CoefWidth-1:0] current;
  logic [LaneIdxWidth-1:0] rotation;
  logic visiting;
  logic [NumLanes-1:0][CoefWidth-1:0] visit;
  logic [NumLanes-1:0] visit_written;
  logic [LaneIdxWidth-1:0] visit_at;
  logic [NumLanes-1:0][CoefWidth-1:0] visit_start;
  logic [SumWidth-1:0] replaced_sum;
  logic [SumWidth-1:0] written_shadow_sum;
  logic [SumWidth-1:0] visit_sum;
  logic [SumWidth-1:0] start_sum;
  logic [SumWidth-1:0] shadow_sum;

  assign current = shadow;
  assign rotation = update_count[LaneIdxWidth-1:0];
  assign visiting = between(pc, PcFillRead, PcFillReturn) ||
      (pass != '0 && between(pc, PcFill, PcFillStart));
  assign visit_at = wr_lane - rotation;

  always_ff @(posedge clk) begin
    if (!running || set_loop) begin
      for (int k = 0; k < NumLanes; k++) visit[k] <= shadow_next[rotation+LaneIdxWidth'(k)];
    end else if (wr_en) begin
      visit[visit_at] <= wr_data;
    end
    if (!running || pass_clear) visit_written <= '0;
    else if (wr_en) visit_written[visit_at] <= 1'b1;
  end

  // Values at the start of the pass, and the sum of the values the pass
  // has overwritten so far
  always_ff @(posedge clk) begin
    if (pass_clear) visit_start <= visit;
    if (!running || pass_clear) replaced_sum <= '0;
    else if (wr_en) replaced_sum <= replaced_sum + SumWidth'(signed'(visit[visit_at]));
  end

  assign written_shadow_sum = visiting ? lane_sum_of(visit_written, visit, '0) :
      lane_sum_of(written, current, '0);
  assign visit_sum = lane_sum_of(AllLanes, visit, '0);
  assign start_sum = lane_sum_of(AllLanes, visit_start, '0);
  assign shadow_sum = lane_sum_of(AllLanes, current, rotation);

  // Range cut: Less lo, Load lo, More hi, Load hi, then the write
  logic signed [AccWidth-1:0] acc_value;
  logic signed [AccWidth-1:0] acc_low;
  logic signed [AccWidth-1:0] acc_high;

  assign acc_value = signed'(acc);
  assign acc_low = AccWidth'(range_low);
  assign acc_high = AccWidth'(range_high);

  function automatic logic cut_holds(input logic [LoopPcWidth-1:0] at, input int unsigned less_at,
                                     input logic signed [AccWidth-1:0] value,
                                     input logic less_flag, input logic signed [AccWidth-1:0] bottom,
                                     input logic signed [AccWidth-1:0] top);
    return (at != LoopPcWidth'(less_at + 1) || less_flag == (value < bottom)) &&
        (at != LoopPcWidth'(less_at + 2) || value >= bottom) &&
        (at != LoopPcWidth'(less_at + 3) || (value >= bottom && less_flag == (value > top))) &&
        (at != LoopPcWidth'(less_at + 4) || (value >= bottom && value <= top));
  endfunction

  // Settle lane: v' = sat(v - R, lo, hi) with R in T and v - R kept in Tmp
  logic signed [AccWidth-1:0] visit_value;
  logic signed [AccWidth-1:0] settle_diff;
  logic signed [AccWidth-1:0] settle_raised;
  logic signed [AccWidth-1:0] settle_new;

  assign visit_value = AccWidth'(signed'(visit[visit_at]));
  assign settle_diff = visit_value - AccWidth'(signed'(total));
  assign settle_raised = settle_diff < acc_low ? acc_low : settle_diff;
  assign settle_new = settle_raised > acc_high ? acc_high : settle_raised;

  // Reset in the first cycle of the proof, and every property from the
  // cycle after it. The cover tasks start in a state that meets them.
  logic initial_cycle = 1'b1;
  logic settled;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

`ifdef TIC_LOOP_COVER
  assign settled = 1'b1;
`else
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) reset_seen <= reset_seen || !rst_n;

  assign settled = reset_seen;

  assume property (@(posedge clk) !initial_cycle || !rst_n);
`endif

  // Layer 1: program structure and frozen write-back
  //
  // A write for a loop that does not learn carries the lane's active value.
  // This discharges the write-back assumption of the frozen set at the bank.
  `TIC_LOOP_PROPERTY(LayerProgram, frozen_write_active,
      !(wr_en && wr_kind == probe_kind && wr_kind <= CoefSkew && !learn[wr_kind] &&
        wr_lane == probe_lane) || wr_data == probe_value)

  `TIC_LOOP_PROPERTY(LayerProgram, frozen_copy,
      !(frozen && in_frozen && coef_kind_e'(loop_sel) == probe_kind && lane == probe_lane) ||
      ((pc != LoopPcWidth'(PcFrozenLoad) || coef == probe_value) &&
       (pc != LoopPcWidth'(PcFrozenWrite) || acc[CoefWidth-1:0] == probe_value)))

  // Step, spread and settle passes write every lane exactly once, for the
  // loop in work
  `TIC_LOOP_PROPERTY(LayerProgram, writes_kind_valid,
      !wr_en || (running && wr_kind == coef_kind_e'(loop_sel)))

  `TIC_LOOP_PROPERTY(LayerProgram, learning_write_once,
      !(wr_en && learning) || !written[wr_lane])

  `TIC_LOOP_PROPERTY(LayerProgram, pass_complete_at_fill,
      !(learning && fill_start) || written == AllLanes)

  // Program table layout at the addresses above
  `TIC_LOOP_PROPERTY(LayerProgram, program_layout,
      !running ||
      (pc <= LoopPcWidth'(PcLast) &&
       (instr.write == (pc == LoopPcWidth'(PcStepWrite) || pc == LoopPcWidth'(PcFillWrite) ||
                        pc == LoopPcWidth'(PcSettleWrite) || pc == LoopPcWidth'(PcFrozenWrite))) &&
       ((instr.act == ActFillStart) ==
        (pc == LoopPcWidth'(PcFillStart) || pc == LoopPcWidth'(PcSettle))) &&
       ((instr.act == ActFillEnd) == (pc == LoopPcWidth'(PcFillReturn))) &&
       (pc != LoopPcWidth'(PcOffsetSet) || (instr.act == ActSetLoop && instr.imm == 0)) &&
       (pc != LoopPcWidth'(PcGainSet) || (instr.act == ActSetLoop && instr.imm == 1)) &&
       (pc != LoopPcWidth'(PcSkewSet) || (instr.act == ActSetLoop && instr.imm == 2)) &&
       (pc != LoopPcWidth'(PcOffsetBranch) || instr.target == LoopPcWidth'(PcOffsetFrozen)) &&
       (pc != LoopPcWidth'(PcGainBranch) || instr.target == LoopPcWidth'(PcGainFrozen)) &&
       (pc != LoopPcWidth'(PcSkewBranch) || instr.target == LoopPcWidth'(PcSkewFrozen)) &&
       (pc != LoopPcWidth'(PcFillDivideEnd) ||
        (instr.next == NextLane && instr.target == LoopPcWidth'(PcFillDivide))) &&
       (pc != LoopPcWidth'(PcFillRead) || (instr.coef && instr.shadow)) &&
       (pc != LoopPcWidth'(PcFillLow) || (instr.alu == AluLess && instr.src == SrcRangeLow)) &&
       (pc != LoopPcWidth'(PcFillWrite) ||
        (instr.next == NextLane && instr.target == LoopPcWidth'(PcFillRead))) &&
       (pc != LoopPcWidth'(PcFillPass) ||
        (instr.next == NextPass && instr.target == LoopPcWidth'(PcFill))) &&
       (pc != LoopPcWidth'(PcSettleTotal) ||
        (instr.src == SrcFillTotal && instr.dst == DstTotal)) &&
       (pc != LoopPcWidth'(PcSettleRead) || (instr.coef && instr.shadow)) &&
       (pc != LoopPcWidth'(PcSettleLow) || (instr.alu == AluLess && instr.src == SrcRangeLow)) &&
       (pc != LoopPcWidth'(PcSettleWrite) ||
        (instr.dst == DstTotal && instr.next == NextLane &&
         instr.target == LoopPcWidth'(PcSettleRead))) &&
       (pc != LoopPcWidth'(PcFillReturn) || instr.next == NextReturn) &&
       (pc != LoopPcWidth'(PcFrozen) || (instr.coef && !instr.shadow)) &&
       (pc != LoopPcWidth'(PcTestsTail - 1) || instr.next == NextLane) &&
       ((pc == LoopPcWidth'(PcOffsetStepCall) || pc == LoopPcWidth'(PcGainStepCall) ||
         pc == LoopPcWidth'(PcSkewStepCall)) == (instr.next == NextCall &&
                                                 instr.target == LoopPcWidth'(PcStep))) &&
       ((pc == LoopPcWidth'(PcOffsetFillCall) || pc == LoopPcWidth'(PcGainFillCall) ||
         pc == LoopPcWidth'(PcSkewFillCall)) == (instr.next == NextCall &&
                                                 instr.target == LoopPcWidth'(PcFill))) &&
       ((pc == LoopPcWidth'(PcOffsetFrozen) || pc == LoopPcWidth'(PcGainFrozen) ||
         pc == LoopPcWidth'(PcSkewFrozen)) == (instr.next == NextCall &&
                                               instr.target == LoopPcWidth'(PcFrozen))) &&
       ((pc == LoopPcWidth'(PcSkewMeanCall) || pc == LoopPcWidth'(PcSkewPairCall)) ==
        (instr.next == NextCall && instr.target == LoopPcWidth'(PcPair))) &&
       ((pc == LoopPcWidth'(PcSkewMeanEnd) || pc == LoopPcWidth'(PcSkewStepEnd)) ==
        (instr.act == ActLaneZero))))

  // Return addresses of the subroutines
  `TIC_LOOP_PROPERTY(LayerProgram, return_points,
      !running ||
      ((!in_step || return_pc == LoopPcWidth'(PcOffsetStepNext) ||
        return_pc == LoopPcWidth'(PcGainStepNext) || return_pc == LoopPcWidth'(PcSkewStepLast)) &&
       (!in_fill || return_pc == LoopPcWidth'(PcOffsetFillReturn) ||
        return_pc == LoopPcWidth'(PcGainFillReturn) ||
        return_pc == LoopPcWidth'(PcSkewFillReturn)) &&
       (!in_frozen || return_pc == LoopPcWidth'(PcGainWait) ||
        return_pc == LoopPcWidth'(PcSkewWait) || return_pc == LoopPcWidth'(PcMonitorWait)) &&
       (!in_pair || return_pc == LoopPcWidth'(PcSkewMeanCall + 1) ||
        return_pc == LoopPcWidth'(PcSkewStepNext))))

  // Loop of each part of the program, and whether it learns
  `TIC_LOOP_PROPERTY(LayerProgram, loop_of_section,
      !(learning || frozen || (running && (pc == LoopPcWidth'(PcOffsetBranch) ||
        pc == LoopPcWidth'(PcGainBranch) || pc == LoopPcWidth'(PcSkewBranch)))) ||
      2'(loop_sel) == home_loop)

  `TIC_LOOP_PROPERTY(LayerProgram, learning_section_learns, !learning || learn[loop_sel])

  `TIC_LOOP_PROPERTY(LayerProgram, frozen_section_frozen, !frozen || !learn[loop_sel])

  // Lane index outside the lane loops
  `TIC_LOOP_PROPERTY(LayerProgram, lane_zero,
      !(running && (between(pc, PcTestsTail, PcOffsetStep - 1) ||
                    between(pc, PcOffsetFillCall, PcGainStep - 1) ||
                    between(pc, PcGainFillCall, PcGainFillReturn) ||
                    pc == LoopPcWidth'(PcSkewStepFirst) ||
                    between(pc, PcSkewFillCall, PcSkewFillReturn) ||
                    between(pc, PcFill, PcFillDivide - 1) ||
                    between(pc, PcFillDivideEnd + 1, PcFillStart) ||
                    between(pc, PcFillPass, PcSettleTotal) ||
                    pc == LoopPcWidth'(PcFillReturn) || pc == LoopPcWidth'(PcFrozenReturn))) ||
      lane == '0)

  `TIC_LOOP_PROPERTY(LayerProgram, lane_not_last_in_skew_pair,
      !(running && (between(pc, PcSkewPairCall, PcSkewStepNext) ||
                    (in_pair && return_pc == LoopPcWidth'(PcSkewStepNext)))) ||
      lane != LaneIdxWidth'(NumLanes - 1))

  `TIC_LOOP_PROPERTY(LayerProgram, lane_last_at_skew_end,
      !(running && pc == LoopPcWidth'(PcSkewStepEnd)) || lane == LaneIdxWidth'(NumLanes - 1))

  // Second spread pass, and the bank lanes rotated from the first FillStart
  // of the fill to its FillEnd
  `TIC_LOOP_PROPERTY(LayerProgram, pass_in_fill,
      pass == '0 || (pass == 2'd1 && running && between(pc, PcFill, PcFillPass)))

  `TIC_LOOP_PROPERTY(LayerProgram, rotation_in_fill,
      !running || fill_rotate == visiting)

  // Visiting-order copy
  function automatic logic copies_agree(
      input logic [NumLanes-1:0][CoefWidth-1:0] values, input logic [NumLanes-1:0] mask,
      input logic [NumLanes-1:0][CoefWidth-1:0] visit_values,
      input logic [NumLanes-1:0] visit_mask, input logic [LaneIdxWidth-1:0] start);
    logic ok;
    logic [LaneIdxWidth-1:0] at;
    ok = 1'b1;
    for (int k = 0; k < NumLanes; k++) begin
      at = start + LaneIdxWidth'(k);
      ok = ok && visit_values[k] == values[at] && visit_mask[k] == mask[at];
    end
    return ok;
  endfunction

  `TIC_LOOP_PROPERTY(LayerProgram, visit_copy,
      !running || copies_agree(current, written, visit, visit_written, rotation))

  function automatic logic unwritten_kept(
      input logic [NumLanes-1:0][CoefWidth-1:0] values, input logic [NumLanes-1:0] mask,
      input logic [NumLanes-1:0][CoefWidth-1:0] start_values);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < NumLanes; k++) ok = ok && (mask[k] || values[k] == start_values[k]);
    return ok;
  endfunction

  `TIC_LOOP_PROPERTY(LayerProgram, visit_unwritten_kept,
      !(learning && visiting) || unwritten_kept(visit, visit_written, visit_start))

  // Lanes written in the pass so far
  logic before_steps;
  logic in_step_head;
  logic after_step;
  logic after_pass;
  logic in_fill_lanes;

  assign before_steps = running && (between(pc, PcOffsetBranch, PcOffsetStep - 1) ||
      between(pc, PcGainBranch, PcGainStep - 1) || between(pc, PcSkewBranch, PcSkewStepFirst) ||
      (in_pair && return_pc == LoopPcWidth'(PcSkewMeanCall + 1)));
  assign in_step_head = learning && (between(pc, PcOffsetStep, PcOffsetStepCall) ||
      between(pc, PcGainStep, PcGainStepCall) || between(pc, PcSkewStep, PcSkewStepCall) ||
      in_step);
  assign after_step = learning && (pc == LoopPcWidth'(PcOffsetStepNext) ||
      pc == LoopPcWidth'(PcGainStepNext) || between(pc, PcSkewStepLast, PcSkewStepEnd) ||
      (in_pair && return_pc == LoopPcWidth'(PcSkewStepNext)));
  assign after_pass = learning && (pc == LoopPcWidth'(PcOffsetFillCall) ||
      pc == LoopPcWidth'(PcGainFillCall) || pc == LoopPcWidth'(PcSkewFillCall) ||
      between(pc, PcFill, PcFillStart) || between(pc, PcFillPass, PcSettle) ||
      pc == LoopPcWidth'(PcFillReturn));
  assign in_fill_lanes = learning && (between(pc, PcFillRead, PcFillWrite) ||
      between(pc, PcSettleTotal, PcSettleWrite));

  `TIC_LOOP_PROPERTY(LayerProgram, nothing_written_before_steps,
      !before_steps || (written == '0 && written_sum == '0 && total == '0))

  `TIC_LOOP_PROPERTY(LayerProgram, written_below_lane,
      !in_step_head || written == lanes_below(lane))

  `TIC_LOOP_PROPERTY(LayerProgram, written_up_to_lane, !after_step || written == lanes_upto(lane))

  `TIC_LOOP_PROPERTY(LayerProgram, written_all, !after_pass || written == AllLanes)

  `TIC_LOOP_PROPERTY(LayerProgram, written_visited,
      !in_fill_lanes || written == lanes_visited(lane, rotation))

  // Range cut ahead of every write of a learning loop
  `TIC_LOOP_PROPERTY(LayerProgram, step_cut,
      !(learning && in_step) || cut_holds(pc, PcStepLow, acc_value, flag, acc_low, acc_high))

  `TIC_LOOP_PROPERTY(LayerProgram, fill_cut,
      !(learning && in_fill) ||
      (cut_holds(pc, PcFillLow, acc_value, flag, acc_low, acc_high) &&
       cut_holds(pc, PcSettleLow, acc_value, flag, acc_low, acc_high)))

  // Layer 2: the fill lane by lane
  //
  // Every value a learning loop writes lies in its range, so the bank's
  // narrower gain and skew fields hold it exactly, and every shadow value
  // the fill reads does too.
  `TIC_LOOP_PROPERTY(LayerFill, learning_write_in_range,
      !(wr_en && learning) || (acc_value >= acc_low && acc_value <= acc_high))

  `TIC_LOOP_PROPERTY(LayerFill, shadow_in_range,
      !learning || lanes_in_range(in_fill ? AllLanes : written, current, range_low, range_high))

  `TIC_LOOP_PROPERTY(LayerFill, settle_lane_steps,
      !(learning && between(pc, PcSettleLoad, PcSettleWrite)) ||
      ((pc != LoopPcWidth'(PcSettleLoad) || coef == visit[visit_at]) &&
       (pc != LoopPcWidth'(PcSettleLoad + 1) || acc_value == visit_value) &&
       (pc < LoopPcWidth'(PcSettleLow) || tmp == settle_diff[LoopWordWidth-1:0]) &&
       (!between(pc, PcSettleLow, PcSettleLow + 1) || acc_value == settle_diff) &&
       (!between(pc, PcSettleLow + 2, PcSettleLow + 3) || acc_value == settle_raised) &&
       (pc != LoopPcWidth'(PcSettleWrite) || acc_value == settle_new)))

  // CLAMPED tells whether a lane written in the pass sits at lo or hi
  `TIC_LOOP_PROPERTY(LayerFill, clamped_of_pass,
      !(learning && (between(pc, PcFillRead, PcFillPass) ||
                     (pass != '0 && between(pc, PcFill, PcFillStart)) ||
                     between(pc, PcSettleTotal, PcFillReturn))) ||
      clamped[loop_sel] == |(written & lanes_at_limit(current, range_low, range_high)))

  // Layer 3: harness sum over the lanes written in the pass
  logic fill_returned;

  assign fill_returned = pc == LoopPcWidth'(PcOffsetFillReturn) ||
      pc == LoopPcWidth'(PcGainFillReturn) || pc == LoopPcWidth'(PcSkewFillReturn);

  `TIC_LOOP_PROPERTY(LayerLanes, written_sum_is_shadow,
      !(learning && !fill_returned) || written_sum == written_shadow_sum)

  `TIC_LOOP_PROPERTY(LayerLanes, replaced_sum_of_lanes,
      !(learning && visiting) || replaced_sum == lane_sum_of(visit_written, visit_start, '0))

  // Layer 4: T is the sum of the values written since SetLoop or FillStart,
  // up to the first lane of the settle pass, which starts T at the fill total
  logic settling;

  assign settling = learning && (between(pc, PcSettleRead, PcFillReturn) || fill_returned);

  `TIC_LOOP_PROPERTY(LayerTotal, total_is_written_sum,
      !(learning && !settling) || total == written_sum)

  // Layer 5: the settle pass. R starts at the sum of the vector and moves
  // with every lane by the change of its value, so it stays equal to the
  // sum, and the lanes visited sit at the limit in R's direction, so R is
  // zero once all sixteen are visited.
  `TIC_LOOP_PROPERTY(LayerZero, settle_start_total,
      !(learning && between(pc, PcSettleTotal, PcFillReturn)) || fill_total == start_sum)

  `TIC_LOOP_PROPERTY(LayerZero, settle_total,
      !(learning && between(pc, PcSettleRead, PcFillReturn)) ||
      total == fill_total + written_sum - replaced_sum)

  `TIC_LOOP_PROPERTY(LayerZero, settle_limits,
      !(learning && between(pc, PcSettleRead, PcFillReturn)) ||
      limits_follow_rest(visit_written, visit, signed'(total), range_low, range_high))

  `TIC_LOOP_PROPERTY(LayerZero, zero_sum_at_return,
      !(learning && pc == LoopPcWidth'(PcFillReturn)) || shadow_sum == '0)

  // Triggers reached. The fill covers count only a lane written within the
  // trace, so the start state alone cannot meet them.
  logic fill_write;
  logic settle_write;
  logic fill_wrote = 1'b0;

  assign fill_write = wr_en && learning && in_fill;
  assign settle_write = fill_write && pc == LoopPcWidth'(PcSettleWrite);

  always_ff @(posedge clk) begin
    if (fill_write) fill_wrote <= 1'b1;
  end

  if (Layer == LayerProgram) begin : g_program_covers
    cover property (@(posedge clk)
        wr_en && !learn[loop_sel] && wr_kind == probe_kind && wr_lane == probe_lane &&
        probe_value != '0);
    cover property (@(posedge clk) learning && fill_start);
    cover property (@(posedge clk) fill_write && wr_lane != lane);
  end

  if (Layer == LayerFill) begin : g_fill_covers
    cover property (@(posedge clk)
        settle_write && settle_new != visit_value && settle_new > acc_low &&
        settle_new < acc_high);
    cover property (@(posedge clk) settle_write && settle_new != settle_diff);
    cover property (@(posedge clk)
        fill_write && pc == LoopPcWidth'(PcFillWrite) && acc_value != visit_value);
  end

  if (Layer == LayerLanes) begin : g_lanes_covers
    cover property (@(posedge clk) fill_write && written_sum != '0);
  end

  if (Layer == LayerTotal) begin : g_total_covers
    cover property (@(posedge clk)
        fill_wrote && learning && fill_start && pc == LoopPcWidth'(PcSettle) && total != '0);
  end

  if (Layer == LayerZero) begin : g_zero_covers
    cover property (@(posedge clk)
        fill_wrote && learning && pc == LoopPcWidth'(PcFillReturn) && fill_total != '0 &&
        !clamped[loop_sel]);
    cover property (@(posedge clk)
        fill_wrote && learning && pc == LoopPcWidth'(PcFillReturn) && clamped[loop_sel]);
  end

endmodule
