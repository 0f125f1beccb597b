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
//   loop        1  program structure and frozen write-back
//   loop_fill   2  the fill lane by lane                      assumes 1
//   loop_lanes  3  harness sums over the lanes written         assumes 1
//   loop_total  4  T and the sum of an uncut pass              assumes 1, 2
//   loop_zero   5  zero-sum result                            assumes 1, 3, 4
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
      Layer == LayerFill || Layer == LayerLanes ? 6'b000010 :
      Layer == LayerTotal ? 6'b000110 :
      Layer == LayerZero ? 6'b011010 : 6'b000000;
`ifdef TIC_LOOP_COVER
  localparam bit AssumeAll = 1'b1;
`else
  localparam bit AssumeAll = 1'b0;
`endif

  localparam int unsigned AccWidth = LoopAccWidth;
  localparam int unsigned SumWidth = VectorSumWidth;
  localparam logic [NumLanes-1:0] AllLanes = '1;
  localparam int unsigned MeanShiftBits = 4;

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
  localparam int unsigned PcFillRead = 244;
  localparam int unsigned PcFillLoad = 245;
  localparam int unsigned PcFillWrite = 251;
  localparam int unsigned PcFillHigh = 252;
  localparam int unsigned PcFillTotal = 253;
  localparam int unsigned PcFillPass = 254;
  localparam int unsigned PcFillReturn = 255;
  localparam int unsigned PcFrozen = 256;
  localparam int unsigned PcFrozenLoad = 257;
  localparam int unsigned PcFrozenWrite = 258;
  localparam int unsigned PcFrozenReturn = 259;
  localparam int unsigned PcPair = 260;
  localparam int unsigned PcLast = 278;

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
  logic in_step;
  logic in_fill;
  logic in_frozen;
  logic in_pair;
  logic [LoopPcWidth-1:0] home;
  logic learning;
  logic frozen;
  logic [1:0] home_loop;

  assign in_step = pc >= LoopPcWidth'(PcStep) && pc <= LoopPcWidth'(PcStepWrite);
  assign in_fill = pc >= LoopPcWidth'(PcFill) && pc <= LoopPcWidth'(PcFillReturn);
  assign in_frozen = pc >= LoopPcWidth'(PcFrozen) && pc <= LoopPcWidth'(PcFrozenReturn);
  assign in_pair = pc >= LoopPcWidth'(PcPair) && pc <= LoopPcWidth'(PcLast);
  assign home = in_step || in_fill || in_frozen || in_pair ? return_pc : pc;

  function automatic logic between(input logic [LoopPcWidth-1:0] at, input int unsigned low,
                                  input int unsigned high);
    return at >= LoopPcWidth'(low) && at <= LoopPcWidth'(high);
  endfunction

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

  // Harness record of the current pass: lanes written, the sum of the
  // values written, and the shadow values when the fill pass began
  logic [NumLanes-1:0] written;
  logic [SumWidth-1:0] written_sum;
  logic [NumLanes-1:0][CoefWidth-1:0] snapshot;
  logic pass_clear;
  logic fill_start;

  assign pass_clear = go && (instr.act == ActSetLoop || instr.act == ActFillStart);
  assign fill_start = go && instr.act == ActFillStart;

  always_ff @(posedge clk) begin
    if (pass_clear) begin
      written <= '0;
      written_sum <= '0;
    end else if (wr_en) begin
      written[wr_lane] <= 1'b1;
      written_sum <= written_sum + SumWidth'(signed'(wr_data));
    end
    if (fill_start) snapshot <= shadow;
  end

  // Sums and lane masks
  function automatic logic [SumWidth-1:0] lane_sum_of(
      input logic [NumLanes-1:0] mask, input logic [NumLanes-1:0][CoefWidth-1:0] values);
    logic [SumWidth-1:0] sum;
    sum = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (mask[l]) sum = sum + SumWidth'(signed'(values[l]));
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

  logic [NumLanes-1:0][CoefWidth-1:0] current;
  logic [SumWidth-1:0] written_shadow_sum;
  logic [SumWidth-1:0] shadow_sum;
  logic [SumWidth-1:0] snapshot_sum;

  assign current = shadow;
  assign written_shadow_sum = lane_sum_of(written, current);
  assign shadow_sum = lane_sum_of(AllLanes, current);
  assign snapshot_sum = lane_sum_of(AllLanes, snapshot);

  // Expected fill result of a lane: v - m - below before the range cut.
  // Every fill value fits the width of T, so the harness works in it.
  typedef logic signed [SumWidth-1:0] value_t;

  value_t low;
  value_t high;
  logic signed [AccWidth-1:0] acc_value;
  logic signed [AccWidth-1:0] acc_low;
  logic signed [AccWidth-1:0] acc_high;

  assign low = SumWidth'(range_low);
  assign high = SumWidth'(range_high);
  assign acc_value = signed'(acc);
  assign acc_low = AccWidth'(range_low);
  assign acc_high = AccWidth'(range_high);

  function automatic value_t fill_expected(input logic [CoefWidth-1:0] value,
                                           input logic [SumWidth-1:0] fill_sum,
                                           input logic [LaneIdxWidth-1:0] at,
                                           input logic [LaneIdxWidth-1:0] start);
    logic below;
    below = LaneIdxWidth'(at - start) < fill_sum[MeanShiftBits-1:0];
    return SumWidth'(signed'(value)) - SumWidth'(signed'(fill_sum[SumWidth-1:MeanShiftBits])) -
        SumWidth'(below);
  endfunction

  function automatic value_t cut(input value_t value, input value_t bottom, input value_t top);
    return value < bottom ? bottom : value > top ? top : value;
  endfunction

  logic [LaneIdxWidth-1:0] rotation;
  value_t expected;
  value_t raised;
  value_t landed;

  assign rotation = update_count[LaneIdxWidth-1:0];
  assign expected = fill_expected(snapshot[lane], fill_total, lane, rotation);
  assign raised = expected < low ? low : expected;
  assign landed = cut(expected, low, high);

  // Every lane of the fill pass: untouched lanes still hold their snapshot,
  // written lanes hold the cut expected value and lie strictly inside the
  // range unless CLAMPED is set. The lane in flight at the two marking
  // instructions is left to the per-address invariants.
  function automatic logic fill_lanes_ok(
      input logic [NumLanes-1:0] mask, input logic [NumLanes-1:0][CoefWidth-1:0] values,
      input logic [NumLanes-1:0][CoefWidth-1:0] start_values, input logic [SumWidth-1:0] fill_sum,
      input logic [LaneIdxWidth-1:0] start, input value_t bottom, input value_t top,
      input logic is_clamped, input logic [NumLanes-1:0] in_flight);
    logic ok;
    value_t value;
    ok = 1'b1;
    for (int l = 0; l < NumLanes; l++) begin
      value = SumWidth'(signed'(values[l]));
      if (!mask[l]) begin
        ok = ok && values[l] == start_values[l];
      end else begin
        ok = ok && value == cut(fill_expected(start_values[l], fill_sum, LaneIdxWidth'(l), start),
                                bottom, top);
        if (!in_flight[l]) ok = ok && (is_clamped || (value > bottom && value < top));
      end
    end
    return ok;
  endfunction

  logic marking;
  logic [NumLanes-1:0] in_flight;

  assign marking = pc == LoopPcWidth'(PcFillHigh) || pc == LoopPcWidth'(PcFillTotal);
  assign in_flight = marking ? NumLanes'(1) << lane : '0;

  // Running sums of the fill pass for layer 3, each taken when the lane's
  // value joins T: the snapshot values, the means m and the extra units of
  // the lanes done so far
  logic [4:0] lanes_done;
  logic [SumWidth-1:0] base_sum;
  logic [SumWidth-1:0] mean_total;
  logic [SumWidth-1:0] below_count;
  logic fill_write;
  logic fill_add;
  logic [NumLanes-1:0] below_lanes;

  function automatic logic [NumLanes-1:0] lanes_taking_one(input logic [LaneIdxWidth-1:0] start,
                                                           input logic [LaneIdxWidth-1:0] rest);
    logic [NumLanes-1:0] mask;
    for (int l = 0; l < NumLanes; l++) mask[l] = LaneIdxWidth'(LaneIdxWidth'(l) - start) < rest;
    return mask;
  endfunction

  function automatic logic [4:0] count_of(input logic [NumLanes-1:0] mask);
    logic [4:0] count;
    count = '0;
    for (int l = 0; l < NumLanes; l++) count = count + 5'(mask[l]);
    return count;
  endfunction

  function automatic logic [SumWidth-1:0] times(input logic [SumWidth-1:0] value,
                                                input logic [4:0] count);
    logic [SumWidth-1:0] product;
    product = '0;
    for (int n = 1; n <= NumLanes; n++) begin
      if (count == 5'(n)) product = value * SumWidth'(n);
    end
    return product;
  endfunction

  logic [SumWidth-1:0] mean;

  assign mean = SumWidth'(signed'(fill_total[SumWidth-1:MeanShiftBits]));
  assign fill_write = wr_en && learning && in_fill;
  assign fill_add = go && learning && pc == LoopPcWidth'(PcFillTotal);
  assign below_lanes = lanes_taking_one(rotation, fill_total[MeanShiftBits-1:0]);

  always_ff @(posedge clk) begin
    if (fill_start) begin
      lanes_done <= '0;
      base_sum <= '0;
      mean_total <= '0;
      below_count <= '0;
    end else if (fill_add) begin
      lanes_done <= lanes_done + 1'b1;
      base_sum <= base_sum + SumWidth'(signed'(snapshot[lane]));
      mean_total <= mean_total + mean;
      below_count <= below_count + SumWidth'(below_lanes[lane]);
    end
  end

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

  // Step and fill passes write every lane exactly once, for the loop in work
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
                        pc == LoopPcWidth'(PcFrozenWrite))) &&
       ((instr.act == ActFillStart) == (pc == LoopPcWidth'(PcFill))) &&
       (pc != LoopPcWidth'(PcOffsetSet) || (instr.act == ActSetLoop && instr.imm == 0)) &&
       (pc != LoopPcWidth'(PcGainSet) || (instr.act == ActSetLoop && instr.imm == 1)) &&
       (pc != LoopPcWidth'(PcSkewSet) || (instr.act == ActSetLoop && instr.imm == 2)) &&
       (pc != LoopPcWidth'(PcOffsetBranch) || instr.target == LoopPcWidth'(PcOffsetFrozen)) &&
       (pc != LoopPcWidth'(PcGainBranch) || instr.target == LoopPcWidth'(PcGainFrozen)) &&
       (pc != LoopPcWidth'(PcSkewBranch) || instr.target == LoopPcWidth'(PcSkewFrozen)) &&
       (pc != LoopPcWidth'(PcFillRead) || (instr.coef && instr.shadow)) &&
       (pc != LoopPcWidth'(PcFrozen) || (instr.coef && !instr.shadow)) &&
       (pc != LoopPcWidth'(PcFillReturn) || instr.next == NextReturn) &&
       (pc != LoopPcWidth'(PcFillPass) || instr.next == NextPass) &&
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
                    pc == LoopPcWidth'(PcFill) || pc == LoopPcWidth'(PcFillPass) ||
                    pc == LoopPcWidth'(PcFillReturn) || pc == LoopPcWidth'(PcFrozenReturn))) ||
      lane == '0)

  `TIC_LOOP_PROPERTY(LayerProgram, lane_not_last_in_skew_pair,
      !(running && (between(pc, PcSkewPairCall, PcSkewStepNext) ||
                    (in_pair && return_pc == LoopPcWidth'(PcSkewStepNext)))) ||
      lane != LaneIdxWidth'(NumLanes - 1))

  `TIC_LOOP_PROPERTY(LayerProgram, lane_last_at_skew_end,
      !(running && pc == LoopPcWidth'(PcSkewStepEnd)) || lane == LaneIdxWidth'(NumLanes - 1))

  // Lanes written in the pass so far
  logic before_steps;
  logic in_step_head;
  logic after_step;
  logic after_pass;

  assign before_steps = running && (between(pc, PcOffsetBranch, PcOffsetStep - 1) ||
      between(pc, PcGainBranch, PcGainStep - 1) || between(pc, PcSkewBranch, PcSkewStepFirst) ||
      (in_pair && return_pc == LoopPcWidth'(PcSkewMeanCall + 1)));
  assign in_step_head = learning && (between(pc, PcOffsetStep, PcOffsetStepCall) ||
      between(pc, PcGainStep, PcGainStepCall) || between(pc, PcSkewStep, PcSkewStepCall) ||
      in_step || between(pc, PcFillRead, PcFillWrite));
  assign after_step = learning && (pc == LoopPcWidth'(PcOffsetStepNext) ||
      pc == LoopPcWidth'(PcGainStepNext) || between(pc, PcSkewStepLast, PcSkewStepEnd) ||
      (in_pair && return_pc == LoopPcWidth'(PcSkewStepNext)) || marking);
  assign after_pass = learning && (pc == LoopPcWidth'(PcOffsetFillCall) ||
      pc == LoopPcWidth'(PcGainFillCall) || pc == LoopPcWidth'(PcSkewFillCall) ||
      pc == LoopPcWidth'(PcFill) || pc == LoopPcWidth'(PcFillPass) ||
      pc == LoopPcWidth'(PcFillReturn));

  `TIC_LOOP_PROPERTY(LayerProgram, nothing_written_before_steps,
      !before_steps || (written == '0 && written_sum == '0 && total == '0))

  `TIC_LOOP_PROPERTY(LayerProgram, written_below_lane,
      !in_step_head || written == lanes_below(lane))

  `TIC_LOOP_PROPERTY(LayerProgram, written_up_to_lane, !after_step || written == lanes_upto(lane))

  `TIC_LOOP_PROPERTY(LayerProgram, written_all, !after_pass || written == AllLanes)

  `TIC_LOOP_PROPERTY(LayerProgram, lanes_done_count,
      !(learning && in_fill && pc != LoopPcWidth'(PcFill)) ||
      lanes_done == (pc == LoopPcWidth'(PcFillPass) || pc == LoopPcWidth'(PcFillReturn) ?
                     5'(NumLanes) : 5'(lane)))

  // Lanes that take one unit more than m: exactly rest of them
  `TIC_LOOP_PROPERTY(LayerProgram, rest_lanes,
      count_of(below_lanes) == 5'(fill_total[MeanShiftBits-1:0]))

  // Range cut at the end of a step
  `TIC_LOOP_PROPERTY(LayerProgram, step_cut,
      !(learning && in_step) ||
      ((pc != LoopPcWidth'(PcStepLow + 1) || flag == (acc_value < acc_low)) &&
       (pc != LoopPcWidth'(PcStepLow + 2) || acc_value >= acc_low) &&
       (pc != LoopPcWidth'(PcStepLow + 3) ||
        (acc_value >= acc_low && flag == (acc_value > acc_high))) &&
       (pc != LoopPcWidth'(PcStepWrite) || (acc_value >= acc_low && acc_value <= acc_high))))

  // Layer 2: the fill, lane by lane
  `TIC_LOOP_PROPERTY(LayerFill, fill_lanes,
      !(learning && in_fill && pc != LoopPcWidth'(PcFill)) ||
      fill_lanes_ok(written, current, snapshot, fill_total, rotation, low, high,
                    clamped[loop_sel], in_flight))

  `TIC_LOOP_PROPERTY(LayerFill, fill_lane_steps,
      !(learning && in_fill) ||
      ((pc != LoopPcWidth'(PcFillLoad) || coef == snapshot[lane]) &&
       (pc != LoopPcWidth'(PcFillLoad + 1) || acc_value == AccWidth'(signed'(snapshot[lane]))) &&
       (pc != LoopPcWidth'(PcFillLoad + 2) || acc_value == AccWidth'(expected)) &&
       (pc != LoopPcWidth'(PcFillLoad + 3) ||
        (acc_value == AccWidth'(expected) && flag == (expected < low))) &&
       (pc != LoopPcWidth'(PcFillLoad + 4) || acc_value == AccWidth'(raised)) &&
       (pc != LoopPcWidth'(PcFillLoad + 5) ||
        (acc_value == AccWidth'(raised) && flag == (raised > high))) &&
       (pc != LoopPcWidth'(PcFillWrite) || acc_value == AccWidth'(landed)) &&
       (pc != LoopPcWidth'(PcFillHigh) || (acc_value == AccWidth'(landed) && flag == (landed > low))) &&
       (pc != LoopPcWidth'(PcFillTotal) ||
        (acc_value == AccWidth'(landed) && flag == (landed < high) &&
         (clamped[loop_sel] || landed > low)))))

  // Every value a learning loop writes lies in its range, so the bank's
  // narrower gain and skew fields hold it exactly
  `TIC_LOOP_PROPERTY(LayerFill, learning_write_in_range,
      !(wr_en && learning) || (acc_value >= acc_low && acc_value <= acc_high))

  // Layer 3: harness sums over the lanes written in the pass
  logic in_pass;

  assign in_pass = learning && in_fill && pc != LoopPcWidth'(PcFill);

  `TIC_LOOP_PROPERTY(LayerLanes, written_sum_is_shadow,
      !learning || written_sum == written_shadow_sum)

  `TIC_LOOP_PROPERTY(LayerLanes, base_sum_of_lanes,
      !in_pass || base_sum == lane_sum_of(written & ~in_flight, snapshot))

  `TIC_LOOP_PROPERTY(LayerLanes, mean_total_of_lanes,
      !in_pass || mean_total == times(mean, lanes_done))

  `TIC_LOOP_PROPERTY(LayerLanes, below_count_of_lanes,
      !in_pass || below_count == SumWidth'(count_of(written & ~in_flight & below_lanes)))

  // Layer 4: T is the sum of the values written since SetLoop or FillStart,
  // and without a cut lane a fill pass adds its snapshot values less m and
  // the extra units
  `TIC_LOOP_PROPERTY(LayerTotal, total_is_written_sum,
      !(learning && !marking) || total == written_sum)

  `TIC_LOOP_PROPERTY(LayerTotal, total_in_flight,
      !(learning && in_fill && marking) ||
      total == written_sum - SumWidth'(signed'(acc[CoefWidth-1:0])))

  `TIC_LOOP_PROPERTY(LayerTotal, pass_sum_uncut,
      !in_pass || clamped[loop_sel] || total == base_sum - mean_total - below_count)

  // Layer 5: the fill total is the sum of the pass's start values, and the
  // sixteen shadow values of a learning loop sum to zero when the fill
  // returns, unless CLAMPED is set
  `TIC_LOOP_PROPERTY(LayerZero, fill_sum_snapshot, !in_pass || fill_total == snapshot_sum)

  `TIC_LOOP_PROPERTY(LayerZero, zero_sum_at_return,
      !(learning && pc == LoopPcWidth'(PcFillReturn) && !clamped[loop_sel]) || shadow_sum == '0)

  // Triggers reached. The fill covers count only a lane written within the
  // trace, so the start state alone cannot meet them.
  logic fill_wrote = 1'b0;

  always_ff @(posedge clk) begin
    if (fill_write) fill_wrote <= 1'b1;
  end

  if (Layer == LayerProgram) begin : g_program_covers
    cover property (@(posedge clk)
        wr_en && !learn[loop_sel] && wr_kind == probe_kind && wr_lane == probe_lane &&
        probe_value != '0);
    cover property (@(posedge clk) learning && fill_start);
  end

  if (Layer == LayerFill) begin : g_fill_covers
    cover property (@(posedge clk)
        fill_write && landed != SumWidth'(signed'(snapshot[lane])) && landed > low &&
        landed < high);
    cover property (@(posedge clk) fill_write && (landed == low || landed == high));
  end

  if (Layer == LayerLanes) begin : g_lanes_covers
    cover property (@(posedge clk) fill_add && below_lanes[lane] && mean != '0);
  end

  if (Layer == LayerTotal) begin : g_total_covers
    cover property (@(posedge clk) fill_add && !clamped[loop_sel] && total != '0);
  end

  if (Layer == LayerZero) begin : g_zero_covers
    cover property (@(posedge clk)
        fill_wrote && learning && pc == LoopPcWidth'(PcFillReturn) && fill_total != '0 &&
        !clamped[loop_sel]);
    cover property (@(posedge clk)
        fill_wrote && learning && pc == LoopPcWidth'(PcFillReturn) && clamped[loop_sel]);
  end

endmodule
