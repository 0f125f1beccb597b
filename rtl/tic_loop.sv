// Loop engine: update tests, the three loops, commit and loop health
//
// A word-serial engine runs each update. tic_loop_program steps through a
// fixed program whose instructions drive one ALU (tic_loop_alu), the lane
// RAM port, the bank ports and the shared multiplier of the statistics
// engine. Every window product and lane sum is read as a 15-bit mantissa
// through the class shift of its kind, found by a first pass over the lanes.
// Values between passes stay in the ALU's word registers, are read again
// from the lane RAM, or sit in the shadow bank for the zero-sum fill. The
// results of an update are taken at the end of its commit cycle.

module tic_loop
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cal_cfg_t cal_cfg,
    tic_cal_ctrl_if.cal ctrl,
    tic_stat_loop_if.loop stat,
    tic_loop_if.loop seq,

    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    output health_t [NumLoops-1:0] health,
    output logic [31:0] update_count,
    output logic [NumLoops-1:0][GearWidth-1:0] gear,
    output logic update_done_event,
    output logic [NumLoops-1:0] converged_event,
    output logic [NumLoops-1:0] diverged_event,
    output logic starved_event
);

  localparam int unsigned ClassInputWidth = PairSumWidth + 1;
  localparam int unsigned LaneCountWidth = LaneIdxWidth + 1;

  // Program
  loop_instr_t instr;
  logic start;
  logic running;
  logic go;
  logic [LaneIdxWidth-1:0] lane;
  loop_e loop_sel;
  logic [LoopCycleWidth-1:0] update_cycle;

  // ALU
  logic [LoopAccWidth-1:0] operand;
  logic [6:0] shift_operand;
  logic [LoopAccWidth-1:0] acc;
  logic [LoopAccWidth-1:0] result;
  logic flag;
  logic compare;
  logic [LoopBitsWidth-1:0] bits;
  logic [LoopBitsWidth-1:0] lead;
  logic [LoopWordWidth-1:0] tmp;
  logic [LoopWordWidth-1:0] reg_a;
  logic [LoopWordWidth-1:0] reg_b;
  logic [LoopWordWidth-1:0] reg_c;
  logic [LoopWordWidth-1:0] reg_d;
  logic [LoopChainWidth-1:0] reg_e;
  logic [LoopChainWidth-1:0] reg_f;
  logic [LoopWordWidth-1:0] power_total;
  logic [LoopWordWidth-1:0] pair_total;
  logic [LoopWordWidth-1:0] lane_total;

  // Configuration, each group read in the cycle of its slot
  logic [4:0] log_windows;
  logic [NumLoops-1:0] loop_enable;
  logic [4:0] clip_shift;
  logic [4:0] conc_shift;
  logic [4:0] spread_shift;
  logic [4:0] nyquist_shift;
  logic [4:0] dc_shift;
  step_cfg_t [NumLoops-1:0] loop_step;
  logic [NumLoops-1:0][15:0] step_max;
  logic [ThresholdWidth-1:0] conv_threshold;
  logic [MonitorRunWidth-1:0] conv_count;
  logic [ThresholdWidth-1:0] div_threshold;
  logic [MonitorRunWidth-1:0] div_count;

  // Update results
  logic clipping;
  logic low_power;
  logic offset_hit;
  logic conc_hit;
  logic spread_hit;
  logic nyquist;
  logic near_dc;
  reason_e [NumLoops-1:0] reason_next;
  reason_e [NumLoops-1:0] reason;
  logic [NumLoops-1:0] learn;
  logic [NumLoops-1:0] clamped;
  logic [NumLoops-1:0][StepWidth-1:0] largest;
  logic [VectorSumWidth-1:0] total;
  logic [VectorSumWidth-1:0] fill_total;
  logic fill_negative;
  logic fill_below;
  logic fill_rotate;
  logic [LaneIdxWidth-1:0] fill_rank;
  logic [LaneCountWidth-1:0] above_low_count;
  logic [LaneCountWidth-1:0] below_high_count;
  logic at_low;
  logic at_high;
  logic lane_free;
  logic [LaneIdxWidth-1:0] bank_lane;
  logic [NumLoops-1:0] conv_next;
  logic [NumLoops-1:0] div_next;
  logic [NumLoops-1:0][MonitorRunWidth-1:0] conv_run;
  logic [NumLoops-1:0][MonitorRunWidth-1:0] div_run;

  // Read path
  logic [ClassBitsWidth-1:0] class_p_bits;
  logic [ClassBitsWidth-1:0] class_m_bits;
  logic [ClassShiftWidth-1:0] class_p;
  logic [ClassShiftWidth-1:0] class_m;
  logic [ClassShiftWidth-1:0] class_conc;
  logic [LaneSumWidth-1:0] lane_sum_picked;
  logic [ClassInputWidth-1:0] mant_input;
  logic [ClassShiftWidth-1:0] mant_shift;
  logic [ClassInputWidth-1:0] mant_shifted;
  logic signed [MantWidth-1:0] mant;
  logic signed [MantWidth+ConcExtraBits-1:0] mant_conc;
  logic [ClassInputWidth-1:0] class_input;
  logic [ClassBitsWidth-1:0] class_bits;

  logic [DitherWidth-1:0] lfsr;
  logic commit_wait;
  logic commit_waited;
  logic [4:0] loop_shift;
  logic [GearWidth:0] raised_shift;
  logic [15:0] limit;
  logic signed [CoefWidth-1:0] range_low;
  logic signed [CoefWidth-1:0] range_high;
  logic [MulWidth-1:0] mul_operand;
  logic [CoefWidth-1:0] coef;

  // Sixteen steps of x^16 + x^14 + x^13 + x^11 + 1
  function automatic logic [DitherWidth-1:0] dither_advance(input logic [DitherWidth-1:0] state);
    logic [DitherWidth-1:0] next;
    next = state;
    for (int step = 0; step < DitherWidth; step++) begin
      next = {next[DitherWidth-2:0], next[15] ^ next[13] ^ next[12] ^ next[10]};
    end
    return next;
  endfunction

  function automatic logic [ClassBitsWidth-1:0] bit_count(input logic [ClassInputWidth-1:0] value);
    logic [ClassBitsWidth-1:0] count;
    count = '0;
    for (int b = 0; b < ClassInputWidth; b++) begin
      if (value[b]) count = ClassBitsWidth'(b + 1);
    end
    return count;
  endfunction

  tic_loop_program u_program (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(ctrl.soft_reset),
      .done(stat.done),
      .rd_grant(seq.rd_grant),
      .commit_take(seq.commit_take),
      .flag(flag),
      .no_leak(loop_step[loop_sel].leak_shift == '0),
      .frozen(!learn[loop_sel]),
      .clamped(clamped[loop_sel]),
      .conc_complete(conc_blocks == ConcBlockWidth'(ConcAverageBlocks)),
      .instr(instr),
      .start(start),
      .running(running),
      .go(go),
      .lane(lane),
      .loop_sel(loop_sel),
      .update_cycle(update_cycle),
      .commit_req(seq.commit_req),
      .busy(seq.update_busy)
  );

  // Configuration. LOG_WINDOWS is taken when an accumulation starts, every
  // other field in the cycle of its slot. POWER_FLOOR has no copy because
  // the program loads it in exactly that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) log_windows <= CalCfgReset.log_windows;
    else if (ctrl.acc_start) log_windows <= cal_cfg.log_windows;
  end

  logic take_tests;
  logic take_monitor;
  logic [NumLoops-1:0] take_step;
  logic tests_clk;
  logic monitor_clk;
  logic [NumLoops-1:0] step_clk;

  assign take_tests = running && update_cycle == LoopCycleWidth'(SlotTests);
  assign take_step[LoopOffset] = running && update_cycle == LoopCycleWidth'(SlotOffset);
  assign take_step[LoopGain] = running && update_cycle == LoopCycleWidth'(SlotGain);
  assign take_step[LoopSkew] = running && update_cycle == LoopCycleWidth'(SlotSkew);
  assign take_monitor = running && update_cycle == LoopCycleWidth'(SlotMonitor);

  tic_clock_gate u_tests_gate (
      .clk(clk),
      .enable(take_tests),
      .gated_clk(tests_clk)
  );

  always_ff @(posedge tests_clk) begin
    loop_enable <= cal_cfg.loop_enable;
    clip_shift <= cal_cfg.clip_shift;
    conc_shift <= cal_cfg.conc_shift;
    spread_shift <= cal_cfg.spread_shift;
    nyquist_shift <= cal_cfg.nyquist_shift;
    dc_shift <= cal_cfg.dc_shift;
  end

  for (genvar k = 0; k < NumLoops; k++) begin : g_step_cfg
    tic_clock_gate u_step_gate (
        .clk(clk),
        .enable(take_step[k]),
        .gated_clk(step_clk[k])
    );

    step_cfg_t held_step;
    logic [15:0] held_max;

    always_ff @(posedge step_clk[k]) begin
      held_step <= cal_cfg.step[k];
      held_max  <= cal_cfg.step_max[k];
    end

    assign loop_step[k] = held_step;
    assign step_max[k]  = held_max;
  end

  tic_clock_gate u_monitor_gate (
      .clk(clk),
      .enable(take_monitor),
      .gated_clk(monitor_clk)
  );

  always_ff @(posedge monitor_clk) begin
    conv_threshold <= cal_cfg.conv_threshold;
    conv_count <= cal_cfg.conv_count;
    div_threshold <= cal_cfg.div_threshold;
    div_count <= cal_cfg.div_count;
  end

  // Loop settings. The shift is SHIFT_FINAL when GEAR_UPDATES is zero, else
  // min(SHIFT_START + k, SHIFT_FINAL). The skew loop's limit halves with every
  // gear, which keeps a converged set from walking on the noisy skew
  // statistic near DC.
  assign raised_shift = {1'b0, loop_step[loop_sel].shift_start} + {1'b0, gear[loop_sel]};
  assign loop_shift = loop_step[loop_sel].gear_updates == '0 ||
      raised_shift > {1'b0, loop_step[loop_sel].shift_final} ?
      loop_step[loop_sel].shift_final : raised_shift[4:0];
  assign limit = loop_sel == LoopSkew ? step_max[LoopSkew] >> gear[LoopSkew] : step_max[loop_sel];

  // Coefficient range of each loop
  always_comb begin
    case (loop_sel)
      LoopOffset: begin
        range_low  = CoefWidth'(-(2 ** (OffsetWidth - 1)));
        range_high = CoefWidth'(2 ** (OffsetWidth - 1) - 1);
      end
      LoopGain: begin
        range_low  = CoefWidth'(-(2 ** (GainWidth - 1)));
        range_high = CoefWidth'(2 ** (GainWidth - 1) - 1);
      end
      default: begin
        range_low  = CoefWidth'(-SkewLimit);
        range_high = CoefWidth'(SkewLimit);
      end
    endcase
  end

  // Read path: class shifts and mantissas
  always_comb begin
    lane_sum_picked = '0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_sum_picked |= {LaneSumWidth{lane == LaneIdxWidth'(l)}} & lane_sum[l];
    end
  end

  always_comb begin
    if (instr.act == ActClassM) begin
      class_input = ClassInputWidth'(lane_sum_picked ^ {LaneSumWidth{lane_sum_picked[LaneSumWidth-1]}});
    end else begin
      class_input = ClassInputWidth'(stat.ram_rdata.power) |
          ClassInputWidth'(stat.ram_rdata.pair ^ {PairSumWidth{stat.ram_rdata.pair[PairSumWidth-1]}});
    end
  end

  assign class_bits = bit_count(class_input);
  assign class_p = class_p_bits > ClassBitsWidth'(ClassKeepBits) ?
      ClassShiftWidth'(class_p_bits - ClassBitsWidth'(ClassKeepBits)) : '0;
  assign class_m = class_m_bits > ClassBitsWidth'(ClassKeepBits) ?
      ClassShiftWidth'(class_m_bits - ClassBitsWidth'(ClassKeepBits)) : '0;
  assign class_conc = class_p > ClassShiftWidth'(ConcExtraBits) ?
      class_p - ClassShiftWidth'(ConcExtraBits) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      class_p_bits <= '0;
      class_m_bits <= '0;
    end else if (go && instr.act == ActClassP && class_bits > class_p_bits) begin
      class_p_bits <= class_bits;
    end else if (go && instr.act == ActClassM && class_bits > class_m_bits) begin
      class_m_bits <= class_bits;
    end
  end

  always_comb begin
    case (instr.src)
      SrcMantP, SrcMantP16, SrcConcP: mant_input = ClassInputWidth'(stat.ram_rdata.power);
      SrcMantR, SrcMantR16, SrcConcR: mant_input = ClassInputWidth'(signed'(stat.ram_rdata.pair));
      default: mant_input = ClassInputWidth'(signed'(lane_sum_picked));
    endcase
  end

  // The concentration test reads lanes 0 and 1 with three bits more
  always_comb begin
    case (instr.src)
      SrcMantM, SrcMantM16: mant_shift = class_m;
      SrcConcP, SrcConcR: mant_shift = class_conc;
      default: mant_shift = class_p;
    endcase
  end

  // Largest stage first, so that each stage only forms the bits the next
  // ones still need
  always_comb begin
    mant_shifted = mant_input;
    for (int stage = ClassShiftWidth - 1; stage >= 0; stage--) begin
      if (mant_shift[stage]) mant_shifted = signed'(mant_shifted) >>> (1 << stage);
    end
  end
  assign mant = mant_shifted[MantWidth-1:0];
  assign mant_conc = mant_shifted[MantWidth+ConcExtraBits-1:0];

  // Operand
  always_comb begin
    operand = '0;
    case (instr.src)
      SrcImm: operand = LoopAccWidth'(signed'(instr.imm));
      SrcAcc: operand = acc;
      SrcTmp: operand = LoopAccWidth'(signed'(tmp));
      SrcRegA: operand = LoopAccWidth'(signed'(reg_a));
      SrcRegB: operand = LoopAccWidth'(signed'(reg_b));
      SrcRegC: operand = LoopAccWidth'(signed'(reg_c));
      SrcRegD: operand = LoopAccWidth'(signed'(reg_d));
      SrcRegE: operand = LoopAccWidth'(signed'(reg_e));
      SrcRegF: operand = LoopAccWidth'(signed'(reg_f));
      SrcPowerSum: operand = LoopAccWidth'(signed'(power_total));
      SrcPairSum: operand = LoopAccWidth'(signed'(pair_total));
      SrcLaneSum: operand = LoopAccWidth'(signed'(lane_total));
      SrcMantP, SrcMantR, SrcMantM: operand = LoopAccWidth'(mant);
      SrcMantP16, SrcMantR16, SrcMantM16: operand = LoopAccWidth'(mant) <<< MantScaleShift;
      SrcConcP, SrcConcR: operand = LoopAccWidth'(mant_conc);
      SrcProduct: operand = LoopAccWidth'(signed'(stat.mul_product));
      SrcCoef: operand = LoopAccWidth'(signed'(coef));
      SrcCount: operand = LoopAccWidth'(word_count);
      SrcClip: operand = LoopAccWidth'(clip_count);
      SrcClipLimit: operand = LoopAccWidth'((ClipCountWidth + 1)'(1) << log_windows) >> clip_shift;
      SrcConcSquare: operand = LoopAccWidth'(conc_square[ConcSquareWidth-1:ConcMomentShift]);
      SrcConcSum: operand = LoopAccWidth'(signed'(conc_sum[ConcSumWidth-1:ConcMomentShift]));
      SrcBits: operand = LoopAccWidth'(bits);
      SrcLead: operand = LoopAccWidth'(lead);
      SrcClassP: operand = LoopAccWidth'(class_p);
      SrcClassM: operand = LoopAccWidth'(class_m);
      SrcClassConc: operand = LoopAccWidth'(class_conc);
      SrcLogWindows: operand = LoopAccWidth'(log_windows);
      SrcFloor: operand = LoopAccWidth'(cal_cfg.power_floor);
      SrcConcShift: operand = LoopAccWidth'(conc_shift);
      SrcSpreadShift: operand = LoopAccWidth'(spread_shift);
      SrcNyquistShift: operand = LoopAccWidth'(nyquist_shift);
      SrcDcShift: operand = LoopAccWidth'(dc_shift);
      SrcLoopShift: operand = LoopAccWidth'(loop_shift);
      SrcLeakShift: operand = LoopAccWidth'(loop_step[loop_sel].leak_shift);
      SrcLimit: operand = LoopAccWidth'(limit);
      SrcRangeLow: operand = LoopAccWidth'(range_low);
      SrcRangeHigh: operand = LoopAccWidth'(range_high);
      SrcTotal: operand = LoopAccWidth'(signed'(total));
      SrcFillTotal: operand = LoopAccWidth'(signed'(fill_total));
      SrcFreeCount: operand = LoopAccWidth'(total[VectorSumWidth-1] ? below_high_count :
          above_low_count);
      SrcLargest: operand = LoopAccWidth'(largest[loop_sel]);
      SrcConvThreshold: operand = LoopAccWidth'(conv_threshold);
      SrcDivThreshold: operand = LoopAccWidth'(div_threshold);
      SrcConvCount: operand = LoopAccWidth'(conv_count);
      SrcDivCount: operand = LoopAccWidth'(div_count);
      SrcConvRun: operand = LoopAccWidth'(conv_run[loop_sel]);
      SrcDivRun: operand = LoopAccWidth'(div_run[loop_sel]);
      default: operand = '0;
    endcase
  end

  // Shift amounts, the same values as the operand for the sources a shift uses
  always_comb begin
    case (instr.src)
      SrcImm: shift_operand = instr.imm[6:0];
      SrcTmp: shift_operand = tmp[6:0];
      SrcRegC: shift_operand = reg_c[6:0];
      SrcRegD: shift_operand = reg_d[6:0];
      SrcRegE: shift_operand = reg_e[6:0];
      SrcSpreadShift: shift_operand = 7'(spread_shift);
      SrcNyquistShift: shift_operand = 7'(nyquist_shift);
      SrcDcShift: shift_operand = 7'(dc_shift);
      SrcLoopShift: shift_operand = 7'(loop_shift);
      SrcLeakShift: shift_operand = 7'(loop_step[loop_sel].leak_shift);
      default: shift_operand = '0;
    endcase
  end

  // Spread pass: v - sign(T) (q + below). A lane is free unless it sits at
  // the limit the pass pushes toward, and below holds for the first rest
  // free lanes in the visiting order, with rest in Tmp.
  assign at_low = acc[CoefWidth-1:0] == range_low;
  assign at_high = acc[CoefWidth-1:0] == range_high;
  assign fill_negative = fill_total[VectorSumWidth-1];
  assign lane_free = fill_negative ? !at_high : !at_low;
  assign fill_below = lane_free && fill_rank < tmp[LaneIdxWidth-1:0];

  tic_loop_alu u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start),
      .go(go),
      .alu(instr.alu),
      .neg(instr.neg),
      .cin(instr.cin),
      .dst(instr.dst),
      .operand(operand),
      .shift_operand(shift_operand),
      .dither(lfsr),
      .fill_below(fill_below),
      .fill_negative(fill_negative),
      .acc(acc),
      .result(result),
      .flag(flag),
      .bits(bits),
      .lead(lead),
      .tmp(tmp),
      .reg_a(reg_a),
      .reg_b(reg_b),
      .reg_c(reg_c),
      .reg_d(reg_d),
      .reg_e(reg_e),
      .reg_f(reg_f),
      .power_total(power_total),
      .pair_total(pair_total),
      .lane_total(lane_total),
      .compare(compare)
  );

  // Dither, stepped only for the lanes of a loop that learns
  logic dither_reset;
  logic dither_clk;

  assign dither_reset = !rst_n || ctrl.soft_reset;

  tic_clock_gate u_dither_gate (
      .clk(clk),
      .enable(dither_reset || go && instr.dither),
      .gated_clk(dither_clk)
  );

  always_ff @(posedge dither_clk) begin
    lfsr <= dither_reset ? DitherSeed : dither_advance(lfsr);
  end

  // Test flags and reasons, first in the order of the tests
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      clipping <= 1'b0;
      low_power <= 1'b0;
      offset_hit <= 1'b0;
      conc_hit <= 1'b0;
      spread_hit <= 1'b0;
      nyquist <= 1'b0;
      near_dc <= 1'b0;
    end else if (go && compare) begin
      case (instr.test)
        TestClip: clipping <= 1'b1;
        TestPower: low_power <= 1'b1;
        TestOffset: offset_hit <= 1'b1;
        TestConc: conc_hit <= 1'b1;
        TestSpread: spread_hit <= 1'b1;
        TestNyquist: nyquist <= 1'b1;
        TestDc: near_dc <= 1'b1;
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int k = 0; k < NumLoops; k++) reason_next[k] = ReasonLearned;

    if (!loop_enable[LoopOffset]) reason_next[LoopOffset] = ReasonDisabled;
    else if (clipping) reason_next[LoopOffset] = ReasonClipping;
    else if (offset_hit || conc_hit) reason_next[LoopOffset] = ReasonOffsetTone;

    if (!loop_enable[LoopGain]) reason_next[LoopGain] = ReasonDisabled;
    else if (clipping) reason_next[LoopGain] = ReasonClipping;
    else if (low_power) reason_next[LoopGain] = ReasonLowPower;
    else if (spread_hit) reason_next[LoopGain] = ReasonSpread;

    if (!loop_enable[LoopSkew]) reason_next[LoopSkew] = ReasonDisabled;
    else if (clipping) reason_next[LoopSkew] = ReasonClipping;
    else if (low_power) reason_next[LoopSkew] = ReasonLowPower;
    else if (spread_hit) reason_next[LoopSkew] = ReasonSpread;
    else if (nyquist) reason_next[LoopSkew] = ReasonNyquist;
    else if (near_dc) reason_next[LoopSkew] = ReasonNearDc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int k = 0; k < NumLoops; k++) reason[k] <= ReasonLearned;
      learn <= '0;
    end else if (go && instr.act == ActDecide) begin
      reason <= reason_next;
      for (int k = 0; k < NumLoops; k++) learn[k] <= reason_next[k] == ReasonLearned;
    end
  end

  // Vector sum, largest step and CLAMPED of each loop. CLAMPED follows the
  // writes of the last pass, so the settle pass decides it.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      clamped <= '0;
      conv_next <= '0;
      div_next <= '0;
    end else if (go) begin
      if (instr.dst == DstConvNext) conv_next[loop_sel] <= !flag;
      if (instr.dst == DstDivNext) div_next[loop_sel] <= !flag;
      if (instr.act == ActFillStart) clamped[loop_sel] <= 1'b0;
      if (instr.write && learn[loop_sel] && (at_low || at_high)) clamped[loop_sel] <= 1'b1;
    end
  end

  // Fill state: lanes written off each limit since the loop or pass began,
  // rank of the free lane, and the rotated visiting order
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      above_low_count <= '0;
      below_high_count <= '0;
      fill_rank <= '0;
      fill_rotate <= 1'b0;
    end else if (go) begin
      if (instr.act == ActSetLoop || instr.act == ActFillStart) begin
        above_low_count <= '0;
        below_high_count <= '0;
      end else if (instr.write) begin
        above_low_count <= above_low_count + LaneCountWidth'(!at_low);
        below_high_count <= below_high_count + LaneCountWidth'(!at_high);
      end

      if (instr.act == ActFillStart) fill_rank <= '0;
      else if (instr.cin == CinFill && lane_free) fill_rank <= fill_rank + 1'b1;

      if (instr.act == ActFillStart) fill_rotate <= 1'b1;
      if (instr.act == ActFillEnd) fill_rotate <= 1'b0;
    end
  end

  // The wide result registers sit behind clock gates, which take the clear
  // too, so that no flop needs a hold multiplexer
  logic clear_results;
  logic total_zero;
  logic total_clk;
  logic fill_clk;

  assign clear_results = !rst_n || start;
  assign total_zero = clear_results || instr.act == ActSetLoop || instr.act == ActFillStart;

  tic_clock_gate u_total_gate (
      .clk(clk),
      .enable(clear_results || go && (instr.dst == DstTotal || instr.act == ActSetLoop ||
          instr.act == ActFillStart)),
      .gated_clk(total_clk)
  );

  always_ff @(posedge total_clk) begin
    total <= total_zero ? '0 : result[VectorSumWidth-1:0];
  end

  tic_clock_gate u_fill_gate (
      .clk(clk),
      .enable(clear_results || go && instr.act == ActFillStart),
      .gated_clk(fill_clk)
  );

  always_ff @(posedge fill_clk) begin
    fill_total <= clear_results ? '0 : total;
  end

  for (genvar k = 0; k < NumLoops; k++) begin : g_largest
    logic largest_clk;
    logic [StepWidth-1:0] held_largest;

    tic_clock_gate u_gate (
        .clk(clk),
        .enable(clear_results || go && instr.dst == DstLargest && loop_sel == loop_e'(k)),
        .gated_clk(largest_clk)
    );

    always_ff @(posedge largest_clk) begin
      held_largest <= clear_results ? '0 : acc[StepWidth-1:0];
    end

    assign largest[k] = held_largest;
  end

  // Lane RAM and multiplier
  always_comb begin
    case (instr.mul_src)
      MulTmp: mul_operand = tmp[MulWidth-1:0];
      MulLaneSum: mul_operand = lane_total[MulWidth-1:0];
      MulImm: mul_operand = instr.imm[MulWidth-1:0];
      default: mul_operand = acc[MulWidth-1:0];
    endcase
  end

  assign stat.ram_req = running && instr.ram;
  assign stat.ram_we = 1'b0;
  assign stat.ram_lane = instr.ram_next ? lane + 1'b1 : lane;
  assign stat.ram_wdata = '0;
  assign stat.mul_valid = go && instr.mul;
  assign stat.mul_a = mul_operand;
  assign stat.mul_b = instr.mul_b ? reg_b[MulWidth-1:0] : reg_a[MulWidth-1:0];

  // Bank ports. The read data is registered, so the program uses a value
  // in the instruction after its read, and the bank's read path stays out
  // of the adder's cycle.
  logic coef_clk;

  tic_clock_gate u_coef_gate (
      .clk(clk),
      .enable(seq.rd_req && seq.rd_grant),
      .gated_clk(coef_clk)
  );

  always_ff @(posedge coef_clk) coef <= seq.rd_data;

  // The fill visits the lanes from r = UPDATE_COUNT mod 16 on
  assign bank_lane = fill_rotate ? lane + update_count[LaneIdxWidth-1:0] : lane;

  assign seq.rd_req = running && instr.coef;
  assign seq.rd_active = !instr.shadow;
  assign seq.rd_kind = coef_kind_e'(loop_sel);
  assign seq.rd_lane = bank_lane;
  assign seq.wr_en = go && instr.write;
  assign seq.wr_kind = coef_kind_e'(loop_sel);
  assign seq.wr_lane = bank_lane;
  assign seq.wr_data = acc[CoefWidth-1:0];

  // Commit and mode hold
  assign seq.mode_hold = seq.update_busy;
  // REASON 9 from the first cycle in which the commit waits up to and
  // including the cycle it takes effect. A commit refused only because a
  // soft reset acts at the end of its cycle does not wait.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.soft_reset) commit_waited <= 1'b0;
    else commit_waited <= seq.commit_req && !seq.commit_take;
  end

  assign commit_wait = seq.commit_req && (commit_waited || !seq.commit_take && !ctrl.soft_reset);
  assign update_done_event = seq.commit_req && seq.commit_take;

  // Monitors and starvation
  logic [NumLoops-1:0] converged;
  logic [NumLoops-1:0] diverged;

  tic_monitor u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(ctrl.soft_reset),
      .track(ctrl.track),
      .acc_start(ctrl.acc_start),
      .run_loop(loop_sel),
      .conv_write(go && instr.dst == DstConvRun),
      .div_write(go && instr.dst == DstDivRun),
      .run_value(acc[MonitorRunWidth-1:0]),
      .update_done(update_done_event),
      .learn(learn),
      .conv_next(conv_next),
      .div_next(div_next),
      .starve_limit(cal_cfg.starve_limit),
      .conv_run(conv_run),
      .div_run(div_run),
      .converged(converged),
      .diverged(diverged),
      .converged_event(converged_event),
      .diverged_event(diverged_event),
      .starved_event(starved_event)
  );

  // Health, gear and update count
  tic_loop_status u_status (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(ctrl.soft_reset),
      .track(ctrl.track),
      .update_done(update_done_event),
      .commit_wait(commit_wait),
      .restore_commit(seq.restore_commit),
      .learn(learn),
      .reason(reason),
      .clamped(clamped),
      .largest(largest),
      .converged(converged),
      .diverged(diverged),
      .step(loop_step),
      .restore_step(cal_cfg.step),
      .health(health),
      .gear(gear),
      .update_count(update_count)
  );

  // The window engine is idle while done is high and the host comes last,
  // so every lane RAM read of the loop is granted in its cycle
  logic unused_inputs;
  assign unused_inputs = ^{stat.ram_gnt, cal_cfg.log_windows, cal_cfg.qual_level,
                           cal_cfg.agc_holdoff, cal_cfg.rx_holdoff, acc[LoopAccWidth-1:CoefWidth],
                           result[LoopAccWidth-1:StepWidth], instr, mant_shifted,
                           conc_sum[ConcMomentShift-1:0], conc_square[ConcMomentShift-1:0]};

endmodule
