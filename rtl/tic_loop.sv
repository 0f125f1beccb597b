// Loop engine: update tests, the three loops, commit and loop health
//
// An update starts in cycle n_last + 48, six cycles after the statistics
// engine raises done, and runs a fixed program over the lane RAM, the lane
// sums and the active bank: sums and mantissas, the update tests, then the
// offset, gain and skew loops in turn. A loop that learns sends its lane
// errors through tic_loop_step into the shadow bank and then makes the vector
// sum zero in a second pass over the shadow, while a frozen loop copies its
// active values. The commit is requested for cycle n_last + 1024, and
// tic_loop_status takes the update's results when it takes effect.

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

  // done rises in cycle n_last + 42 and the update starts in n_last + 48.
  // The commit is due 976 cycles later, in n_last + 1024.
  localparam int unsigned StartDelay = 6;
  localparam int unsigned CommitDelay = 976;
  localparam int unsigned CycleWidth = 10;
  localparam int unsigned StageWidth = 5;
  localparam int unsigned LaneCountWidth = LaneIdxWidth + 1;
  localparam int unsigned LastLane = NumLanes - 1;
  localparam int unsigned CommitWindowCycles = SkewCommitDelay + 1;
  localparam int unsigned MantLeadBias = MantPWidth - 1;
  localparam int unsigned GainLeadBias = 15;
  localparam int unsigned SkewLeadBias = 20;
  localparam int unsigned PowerTestShift = 4;
  localparam int unsigned MeanShift = 4;
  localparam int unsigned AmountWidth = LoopShiftWidth + 2;
  localparam int unsigned CorrectedWidth = OffsetWidth + 3;
  localparam int signed ErrorTopBit = LoopErrorWidth - 1;

  typedef enum logic [4:0] {
    LoopIdle,
    LoopSums,
    LoopLaneTotal,
    LoopMantissa,
    LoopPowerTest,
    LoopRatioTest,
    LoopConcTest,
    LoopOffsetTest,
    LoopSpreadTest,
    LoopDecide,
    LoopOffsetSteps,
    LoopGainSteps,
    LoopSkewPrepare,
    LoopSkewSteps,
    LoopDrain,
    LoopFill,
    LoopCommit,
    LoopCommitWindow
  } loop_state_e;

  // Configuration taken when the update starts
  typedef struct packed {
    logic [NumLoops-1:0] loop_enable;
    step_cfg_t [NumLoops-1:0] step;
    logic [NumLoops-1:0][15:0] step_max;
    logic [23:0] power_floor;
    logic [4:0] clip_shift;
    logic [4:0] spread_shift;
    logic [4:0] nyquist_shift;
    logic [4:0] dc_shift;
    logic [4:0] conc_shift;
    logic [ThresholdWidth-1:0] conv_threshold;
    logic [MonitorRunWidth-1:0] conv_count;
    logic [ThresholdWidth-1:0] div_threshold;
    logic [MonitorRunWidth-1:0] div_count;
  } update_cfg_t;

  loop_state_e state;
  loop_state_e state_next;
  logic [StageWidth-1:0] stage;
  logic [StageWidth-1:0] stage_next;
  logic [LaneCountWidth-1:0] lane;
  logic [LaneCountWidth-1:0] lane_next;
  loop_e loop_sel;
  logic last_lane;
  logic start;
  logic [2:0] ready_count;
  logic [CycleWidth-1:0] update_cycle;
  logic [1:0] window_cycle;
  update_cfg_t cfg;
  logic [4:0] log_windows;

  // Test results and the update's outcome
  logic second_ratio;
  logic low_power;
  logic nyquist;
  logic near_dc;
  logic conc_hit;
  logic offset_hit;
  logic spread_hit;
  logic clipping;
  logic [ClipCountWidth-1:0] clip_limit;
  reason_e [NumLoops-1:0] reason_next;
  reason_e [NumLoops-1:0] reason;
  logic [NumLoops-1:0] learn;
  logic [NumLoops-1:0] clamped;
  logic [NumLoops-1:0][StepWidth-1:0] largest;

  // Normalisation amounts
  logic [LoopShiftWidth-1:0] lead_power;
  logic [4:0] mant_shift;
  logic [LoopShiftWidth-1:0] lead_product;
  logic [4:0] lead_count;
  logic signed [AmountWidth-1:0] amount;

  // Datapath
  loop_calc_op_t op;
  logic [LoopShiftWidth-1:0] shift_amount;
  logic [4:0] left_amount;
  logic acc_negative;
  logic hit;
  logic [LoopShiftWidth-1:0] lead;
  logic [LoopErrorWidth-1:0] error;
  logic mac_issuing;
  logic mac_last;
  logic mac_pending;

  // Step pipeline and fill pass
  logic step_clear;
  logic launch;
  logic step_write;
  logic [LaneIdxWidth-1:0] step_lane;
  logic [CoefWidth-1:0] step_value;
  logic [VectorSumWidth-1:0] total;
  logic [StepWidth-1:0] step_largest;
  logic step_busy;
  logic [NumLoops-1:0][4:0] loop_shift;
  logic fill_valid;
  logic [LaneIdxWidth-1:0] fill_lane;
  logic [CoefWidth-1:0] fill_value;
  logic signed [CorrectedWidth-1:0] corrected;
  logic [CoefWidth-1:0] fill_write;
  logic signed [CoefWidth-1:0] range_low;
  logic signed [CoefWidth-1:0] range_high;
  logic fill_end;

  // Bank requests
  logic rd_req;
  logic rd_active;

  // Status
  logic commit_wait;

  function automatic logic [4:0] leading_one(input logic [CountWidth-1:0] value);
    logic [4:0] position;
    position = '0;
    for (int b = 0; b < CountWidth; b++) begin
      if (value[b]) position = 5'(b);
    end
    return position;
  endfunction

  // Shift of a loop: SHIFT_FINAL when GEAR_UPDATES is zero, else
  // min(SHIFT_START + k, SHIFT_FINAL)
  function automatic logic [4:0] gear_shift(input logic [4:0] shift_start,
                                            input logic [4:0] shift_final,
                                            input logic [7:0] gear_updates,
                                            input logic [GearWidth-1:0] k);
    logic [GearWidth:0] raised;
    raised = {1'b0, shift_start} + {1'b0, k};
    if (gear_updates == '0 || raised > {1'b0, shift_final}) return shift_final;
    return raised[4:0];
  endfunction

  // Update start
  assign start = state == LoopIdle && stat.done && ready_count == 3'(StartDelay) &&
      !ctrl.soft_reset;

  always_ff @(posedge clk) begin
    if (!rst_n || !stat.done || state != LoopIdle) ready_count <= '0;
    else if (ready_count != 3'(StartDelay)) ready_count <= ready_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) log_windows <= CalCfgReset.log_windows;
    else if (ctrl.acc_start) log_windows <= cal_cfg.log_windows;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cfg.loop_enable <= cal_cfg.loop_enable;
      cfg.step <= cal_cfg.step;
      cfg.step_max <= cal_cfg.step_max;
      cfg.power_floor <= cal_cfg.power_floor;
      cfg.clip_shift <= cal_cfg.clip_shift;
      cfg.spread_shift <= cal_cfg.spread_shift;
      cfg.nyquist_shift <= cal_cfg.nyquist_shift;
      cfg.dc_shift <= cal_cfg.dc_shift;
      cfg.conc_shift <= cal_cfg.conc_shift;
      cfg.conv_threshold <= cal_cfg.conv_threshold;
      cfg.conv_count <= cal_cfg.conv_count;
      cfg.div_threshold <= cal_cfg.div_threshold;
      cfg.div_count <= cal_cfg.div_count;
    end
  end

  always_comb begin
    for (int k = 0; k < NumLoops; k++) begin
      loop_shift[k] = gear_shift(cfg.step[k].shift_start, cfg.step[k].shift_final,
                                 cfg.step[k].gear_updates, gear[k]);
    end
  end

  assign last_lane = lane[LaneIdxWidth-1:0] == LaneIdxWidth'(LastLane);
  assign lead_count = leading_one(word_count);

  // Normalisation: n = x >>> (lead(C) - 1), (lead(SP) - 15) or
  // (lead(mP (mP - mR)) + E - 20); a negative amount shifts left
  always_comb begin
    case (loop_sel)
      LoopOffset: amount = AmountWidth'(lead_count) - AmountWidth'(1);
      LoopGain: amount = AmountWidth'(lead_power) - AmountWidth'(GainLeadBias);
      default: begin
        amount = AmountWidth'(lead_product) + AmountWidth'(mant_shift) -
            AmountWidth'(SkewLeadBias);
      end
    endcase
  end

  // Bank reads: active values for the offset test and the steps, the
  // shadow or active copy in the fill pass
  assign rd_req = (state == LoopOffsetTest && stage == 5'd3) ||
      ((state == LoopOffsetSteps || state == LoopGainSteps) && stage == 5'd2) ||
      (state == LoopSkewSteps && stage == 5'd0) || (state == LoopFill && !lane[LaneIdxWidth]);
  assign rd_active = state != LoopFill || !learn[loop_sel];

  // Program
  always_comb begin
    op = '{
        acc_op: AccHold,
        src: SrcZero,
        scale: Scale1,
        negate: 1'b0,
        y_op: YHold,
        tmp_op: TmpHold,
        load_power_total: 1'b0,
        load_pair_total: 1'b0,
        load_lane_total: 1'b0,
        load_mant_p: 1'b0,
        load_mant_r: 1'b0,
        mac_start: 1'b0,
        mac_x: XMantP,
        mac_x_two: 1'b1,
        mac_wide: WideY,
        mac_wide_limbs: 2'd3,
        mac_subtract: 1'b0
    };
    shift_amount = '0;
    left_amount = '0;
    stat.ram_req = 1'b0;
    stat.ram_lane = lane[LaneIdxWidth-1:0];
    launch = 1'b0;
    state_next = state;
    stage_next = stage + 1'b1;
    lane_next = lane;

    if (amount < 0) begin
      shift_amount = LoopShiftWidth'(ErrorTopBit + amount);
      left_amount  = 5'(-amount);
    end else begin
      shift_amount = LoopShiftWidth'(amount);
    end

    case (state)
      LoopIdle: begin
        stage_next = '0;
        lane_next  = '0;
        if (start) begin
          op.acc_op = AccLoad;
          op.y_op = YClear;
          state_next = LoopSums;
        end
      end

      // SP into ACC and SR into Y, one lane per cycle
      LoopSums: begin
        stat.ram_req = !lane[LaneIdxWidth];
        lane_next = lane + 1'b1;
        if (lane != '0) begin
          op.acc_op = AccAdd;
          op.src = SrcRamPower;
          op.y_op = YAddPair;
        end
        if (lane[LaneIdxWidth]) begin
          lane_next  = '0;
          state_next = LoopLaneTotal;
        end
      end

      LoopLaneTotal: begin
        lane_next = lane + 1'b1;
        op.src = SrcLaneSum;
        op.acc_op = AccAdd;
        if (lane == '0) begin
          op.load_power_total = 1'b1;
          op.load_pair_total = 1'b1;
          op.acc_op = AccLoad;
        end
        if (last_lane) begin
          stage_next = '0;
          state_next = LoopMantissa;
        end
      end

      // E, mP and mR
      LoopMantissa: begin
        case (stage)
          5'd0: begin
            op.load_lane_total = 1'b1;
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
          end
          5'd1: ;
          5'd2, 5'd4: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(mant_shift);
          end
          5'd3: begin
            op.load_mant_p = 1'b1;
            op.acc_op = AccLoad;
            op.src = SrcPairTotal;
          end
          default: begin
            op.load_mant_r = 1'b1;
            stage_next = '0;
            state_next = LoopPowerTest;
          end
        endcase
      end

      // (SP >> (W + 4)) < POWER_FLOOR
      LoopPowerTest: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
          end
          5'd1: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(log_windows) + LoopShiftWidth'(PowerTestShift);
          end
          5'd2: begin
            op.acc_op = AccAdd;
            op.src = SrcFloor;
            op.negate = 1'b1;
          end
          default: begin
            stage_next = '0;
            state_next = LoopRatioTest;
          end
        endcase
      end

      // (SP + SR) << NYQUIST_SHIFT < SP, then (SP - SR) << DC_SHIFT < SP,
      // each as x + floor(-SP / 2^shift) < 0
      LoopRatioTest: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
            op.negate = 1'b1;
          end
          5'd1: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(second_ratio ? cfg.dc_shift : cfg.nyquist_shift);
          end
          5'd2: begin
            op.tmp_op = TmpLoadAcc;
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
          end
          5'd3: begin
            op.acc_op = AccAdd;
            op.src = SrcPairTotal;
            op.negate = second_ratio;
          end
          5'd4: begin
            op.acc_op = AccAdd;
            op.src = SrcTmp;
          end
          default: begin
            stage_next = '0;
            if (second_ratio) state_next = LoopConcTest;
          end
        endcase
      end

      // 4 V > (P[0] + P[1] - 2 R[0]) >> (W + CONC_SHIFT), as
      // Y - 4 V < 0 with -V = -(BQ >> 10) + (BS >>> 10)^2
      LoopConcTest: begin
        case (stage)
          5'd0: begin
            stat.ram_req = 1'b1;
            stat.ram_lane = '0;
            if (conc_blocks != ConcBlockWidth'(ConcAverageBlocks)) begin
              stage_next = '0;
              state_next = LoopOffsetTest;
            end
          end
          5'd1: begin
            stat.ram_req = 1'b1;
            stat.ram_lane = LaneIdxWidth'(1);
            op.acc_op = AccLoad;
            op.src = SrcRamPower;
            op.tmp_op = TmpLoadPair;
          end
          5'd2: begin
            op.acc_op = AccAdd;
            op.src = SrcRamPower;
          end
          5'd3: begin
            op.acc_op = AccAdd;
            op.src = SrcTmp;
            op.scale = Scale2;
            op.negate = 1'b1;
          end
          5'd4: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(log_windows) + LoopShiftWidth'(cfg.conc_shift);
          end
          5'd5: begin
            op.tmp_op = TmpLoadAcc;
            op.acc_op = AccLoad;
            op.src = SrcConcSum;
          end
          5'd6: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(ConcMomentShift);
          end
          5'd7: begin
            op.y_op = YLoadAcc;
            op.acc_op = AccLoad;
            op.src = SrcConcSquare;
            op.negate = 1'b1;
          end
          5'd8: begin
            op.mac_start = 1'b1;
            op.mac_x = XYLow;
            op.mac_x_two = 1'b0;
            op.mac_wide_limbs = '0;
          end
          5'd9: begin
            if (mac_pending) stage_next = stage;
          end
          5'd10, 5'd11: begin
            op.acc_op = AccAdd;
            op.src = SrcAcc;
          end
          5'd12: begin
            op.acc_op = AccAdd;
            op.src = SrcTmp;
          end
          default: begin
            stage_next = '0;
            state_next = LoopOffsetTest;
          end
        endcase
      end

      // |C o[l] + 2 (16 M[l] - SM)| > 2560 C for any lane
      LoopOffsetTest: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.mac_start = 1'b1;
            op.mac_x = XCount;
            op.mac_wide = WideLimit;
            op.mac_wide_limbs = '0;
          end
          5'd1, 5'd5: begin
            if (mac_pending) stage_next = stage;
          end
          5'd2: begin
            op.tmp_op = TmpLoadAcc;
            lane_next = '0;
          end
          5'd3: begin
            if (seq.rd_grant) begin
              op.y_op = YLoadCoef;
              op.acc_op = AccLoad;
              op.src = SrcLaneSum;
              op.scale = Scale32;
              op.mac_start = 1'b1;
              op.mac_x = XCount;
              op.mac_wide_limbs = '0;
            end else begin
              stage_next = stage;
            end
          end
          5'd4: begin
            op.acc_op = AccAdd;
            op.src = SrcLaneTotal;
            op.scale = Scale2;
            op.negate = 1'b1;
          end
          5'd6: begin
            op.acc_op = AccMagnitude;
            op.src = SrcTmp;
            lane_next = lane + 1'b1;
            if (!last_lane) stage_next = 5'd3;
          end
          default: begin
            stage_next = '0;
            state_next = LoopSpreadTest;
          end
        endcase
      end

      // |16 P[l] - SP| or |16 R[l] - SR| above SP >> SPREAD_SHIFT
      LoopSpreadTest: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
          end
          5'd1: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(cfg.spread_shift);
          end
          5'd2: begin
            op.tmp_op = TmpLoadAcc;
            lane_next = '0;
          end
          5'd3: stat.ram_req = 1'b1;
          5'd4: begin
            op.acc_op = AccLoad;
            op.src = SrcRamPower;
            op.scale = Scale16;
            op.y_op = YLoadPair;
          end
          5'd5: begin
            op.acc_op = AccAdd;
            op.src = SrcPowerTotal;
            op.negate = 1'b1;
          end
          5'd6, 5'd9: begin
            op.acc_op = AccMagnitude;
            op.src = SrcTmp;
            if (stage == 5'd9) begin
              stat.ram_req = !last_lane;
              stat.ram_lane = lane[LaneIdxWidth-1:0] + 1'b1;
              lane_next = lane + 1'b1;
              if (!last_lane) stage_next = 5'd4;
            end
          end
          5'd7: begin
            op.acc_op = AccLoad;
            op.src = SrcY;
            op.scale = Scale16;
          end
          5'd8: begin
            op.acc_op = AccAdd;
            op.src = SrcPairTotal;
            op.negate = 1'b1;
          end
          default: begin
            stage_next = '0;
            state_next = LoopDecide;
          end
        endcase
      end

      LoopDecide: begin
        stage_next = '0;
        lane_next  = '0;
        state_next = reason_next[LoopOffset] == ReasonLearned ? LoopOffsetSteps : LoopFill;
      end

      // n[l] = (16 M[l] - SM) >>> (lead(C) - 1)
      LoopOffsetSteps: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.src = SrcLaneSum;
            op.scale = Scale16;
          end
          5'd1: begin
            op.acc_op = AccAdd;
            op.src = SrcLaneTotal;
            op.negate = 1'b1;
          end
          default: begin
            stage_next = stage;
            if (seq.rd_grant) begin
              launch = 1'b1;
              lane_next = lane + 1'b1;
              stage_next = '0;
              if (last_lane) state_next = LoopDrain;
            end
          end
        endcase
      end

      // n[l] = (SP - 16 P[l]) >>> (lead(SP) - 15)
      LoopGainSteps: begin
        case (stage)
          5'd0: begin
            stat.ram_req = 1'b1;
            op.acc_op = AccLoad;
            op.src = SrcPowerTotal;
          end
          5'd1: begin
            op.acc_op = AccAdd;
            op.src = SrcRamPower;
            op.scale = Scale16;
            op.negate = 1'b1;
          end
          default: begin
            stage_next = stage;
            if (seq.rd_grant) begin
              launch = 1'b1;
              lane_next = lane + 1'b1;
              stage_next = '0;
              if (last_lane) state_next = LoopDrain;
            end
          end
        endcase
      end

      // mP (mP - mR), then pm = (2 mP SRR - mR SPc) >>> 4 with
      // SRR = sum of the prefix sums of R and SPc = sum of the pair sums
      // (P[j] + P[j+1]) over j < l, taken over the lanes
      LoopSkewPrepare: begin
        case (stage)
          5'd0: begin
            op.acc_op = AccLoad;
            op.src = SrcMantP;
          end
          5'd1: begin
            op.acc_op = AccAdd;
            op.src = SrcMantR;
            op.negate = 1'b1;
          end
          5'd2: begin
            op.y_op = YLoadAcc;
            op.acc_op = AccLoad;
          end
          5'd3: begin
            op.mac_start = 1'b1;
            op.mac_wide_limbs = 2'd2;
          end
          5'd4, 5'd16: begin
            if (mac_pending) stage_next = stage;
          end
          5'd5, 5'd10: begin
            op.acc_op = AccLoad;
            op.y_op = YClear;
            if (stage == 5'd10) op.tmp_op = TmpLoadAcc;
            lane_next = '0;
          end
          5'd6, 5'd11: begin
            stat.ram_req = !lane[LaneIdxWidth];
            lane_next = lane + 1'b1;
            stage_next = stage;
            if (lane != '0) begin
              op.acc_op = AccAdd;
              op.src = SrcY;
              op.y_op = stage == 5'd6 ? YAddPower : YAddPair;
            end
            if (lane[LaneIdxWidth]) stage_next = stage + 1'b1;
          end
          5'd7: begin
            stat.ram_req = 1'b1;
            stat.ram_lane = '0;
            op.acc_op = AccAdd;
            op.src = SrcAcc;
          end
          5'd8: begin
            op.acc_op = AccAdd;
            op.src = SrcRamPower;
            op.scale = Scale16;
            op.negate = 1'b1;
          end
          5'd9: begin
            op.acc_op = AccAdd;
            op.src = SrcPowerTotal;
          end
          5'd12: begin
            op.y_op = YLoadAcc;
            op.acc_op = AccLoad;
          end
          5'd13: begin
            op.mac_start = 1'b1;
            op.mac_x = XMantPTwice;
          end
          5'd14: begin
            if (mac_issuing) stage_next = stage;
          end
          5'd15: begin
            op.mac_start = 1'b1;
            op.mac_x = XMantR;
            op.mac_wide = WideTmp;
            op.mac_subtract = 1'b1;
          end
          5'd17: begin
            op.acc_op = AccShift;
            shift_amount = LoopShiftWidth'(MeanShift);
            stat.ram_req = 1'b1;
            stat.ram_lane = '0;
          end
          default: begin
            op.tmp_op = TmpLoadPair;
            stage_next = '0;
            lane_next = '0;
            state_next = LoopSkewSteps;
          end
        endcase
      end

      // ACC holds e[l] and TMP holds R[l]. e[l+1] = e[l] - 2 mP R[l] +
      // mR (P[l] + P[l+1]), the second product starting on the last limb
      // of the first, and R[l+1] loaded while the second runs.
      LoopSkewSteps: begin
        case (stage)
          5'd0: begin
            stage_next = stage;
            if (seq.rd_grant) begin
              launch = 1'b1;
              stage_next = 5'd1;
              if (last_lane) begin
                state_next = LoopDrain;
              end else begin
                stat.ram_req = 1'b1;
                op.mac_start = 1'b1;
                op.mac_x = XMantPTwice;
                op.mac_wide = WideTmp;
                op.mac_subtract = 1'b1;
              end
            end
          end
          5'd1: begin
            stat.ram_req = 1'b1;
            stat.ram_lane = lane[LaneIdxWidth-1:0] + 1'b1;
            op.y_op = YLoadPower;
          end
          5'd2: op.y_op = YAddPower;
          5'd3: begin
            stage_next = stage;
            if (mac_last) begin
              op.mac_start = 1'b1;
              op.mac_x = XMantR;
              stage_next = 5'd4;
            end
          end
          5'd4: begin
            stat.ram_req = 1'b1;
            stat.ram_lane = lane[LaneIdxWidth-1:0] + 1'b1;
          end
          5'd5: op.tmp_op = TmpLoadPair;
          default: begin
            stage_next = stage;
            if (!mac_pending) begin
              stage_next = '0;
              lane_next  = lane + 1'b1;
            end
          end
        endcase
      end

      LoopDrain: begin
        stage_next = '0;
        lane_next  = '0;
        if (!step_busy) state_next = LoopFill;
      end

      // Zero-sum pass over the shadow, or the copy of a frozen loop
      LoopFill: begin
        if (rd_req && seq.rd_grant) lane_next = lane + 1'b1;
        if (fill_end) begin
          lane_next = '0;
          stage_next = '0;
          case (loop_sel)
            LoopOffset: state_next = learn[LoopGain] ? LoopGainSteps : LoopFill;
            LoopGain: state_next = learn[LoopSkew] ? LoopSkewPrepare : LoopFill;
            default: state_next = LoopCommit;
          endcase
        end
      end

      LoopCommit: begin
        if (seq.commit_take) state_next = LoopCommitWindow;
      end

      default: begin
        if (window_cycle == 2'(CommitWindowCycles - 1)) state_next = LoopIdle;
      end
    endcase
  end

  assign fill_end = state == LoopFill && lane[LaneIdxWidth] && !fill_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.soft_reset) begin
      state <= LoopIdle;
      stage <= '0;
      lane <= '0;
      loop_sel <= LoopOffset;
    end else begin
      state <= state_next;
      stage <= stage_next;
      lane  <= lane_next;
      if (state == LoopIdle) loop_sel <= LoopOffset;
      else if (fill_end) loop_sel <= loop_e'(loop_sel + 1'b1);
    end
  end

  // Cycle count of the update and of the commit window
  always_ff @(posedge clk) begin
    if (!rst_n) update_cycle <= '0;
    else if (start) update_cycle <= CycleWidth'(1);
    else if (state != LoopIdle && update_cycle != '1) update_cycle <= update_cycle + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state != LoopCommitWindow) window_cycle <= '0;
    else window_cycle <= window_cycle + 1'b1;
  end

  // Mantissa shift and leading ones, taken from ACC
  always_ff @(posedge clk) begin
    if (state == LoopMantissa && stage == 5'd1) begin
      lead_power <= lead;
      mant_shift <= lead > LoopShiftWidth'(MantLeadBias) ?
          5'(lead - LoopShiftWidth'(MantLeadBias)) : '0;
    end
    if (state == LoopSkewPrepare && stage == 5'd5) lead_product <= lead;
  end

  // Test flags
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      second_ratio <= 1'b0;
      low_power <= 1'b0;
      nyquist <= 1'b0;
      near_dc <= 1'b0;
      conc_hit <= 1'b0;
      offset_hit <= 1'b0;
      spread_hit <= 1'b0;
    end else begin
      if (state == LoopPowerTest && stage == 5'd3) low_power <= acc_negative;
      if (state == LoopRatioTest && stage == 5'd5) begin
        second_ratio <= 1'b1;
        if (second_ratio) near_dc <= acc_negative;
        else nyquist <= acc_negative;
      end
      if (state == LoopConcTest && stage == 5'd13) conc_hit <= acc_negative;
      if (state == LoopOffsetTest && (stage == 5'd3 || stage == 5'd7) && lane != '0) begin
        offset_hit <= offset_hit || hit;
      end
      if (state == LoopSpreadTest && (stage == 5'd4 || stage == 5'd7 || stage == 5'd10) &&
          (lane != '0 || stage != 5'd4)) begin
        spread_hit <= spread_hit || hit;
      end
    end
  end

  // Reasons, first in the order of the tests
  assign clip_limit = (ClipCountWidth'(1) << log_windows) >> cfg.clip_shift;
  assign clipping = clip_count > clip_limit;

  always_comb begin
    for (int k = 0; k < NumLoops; k++) reason_next[k] = ReasonLearned;

    if (!cfg.loop_enable[LoopOffset]) reason_next[LoopOffset] = ReasonDisabled;
    else if (clipping) reason_next[LoopOffset] = ReasonClipping;
    else if (offset_hit || conc_hit) reason_next[LoopOffset] = ReasonOffsetTone;

    if (!cfg.loop_enable[LoopGain]) reason_next[LoopGain] = ReasonDisabled;
    else if (clipping) reason_next[LoopGain] = ReasonClipping;
    else if (low_power) reason_next[LoopGain] = ReasonLowPower;
    else if (spread_hit) reason_next[LoopGain] = ReasonSpread;

    if (!cfg.loop_enable[LoopSkew]) reason_next[LoopSkew] = ReasonDisabled;
    else if (clipping) reason_next[LoopSkew] = ReasonClipping;
    else if (low_power) reason_next[LoopSkew] = ReasonLowPower;
    else if (spread_hit) reason_next[LoopSkew] = ReasonSpread;
    else if (nyquist) reason_next[LoopSkew] = ReasonNyquist;
    else if (near_dc) reason_next[LoopSkew] = ReasonNearDc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumLoops; k++) reason[k] <= ReasonLearned;
      learn <= '0;
    end else if (state == LoopDecide) begin
      reason <= reason_next;
      for (int k = 0; k < NumLoops; k++) learn[k] <= reason_next[k] == ReasonLearned;
    end
  end

  // Datapath
  tic_loop_calc u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .op(op),
      .shift_amount(shift_amount),
      .left_amount(left_amount),
      .ram_rdata(stat.ram_rdata),
      .coef(seq.rd_data),
      .lane_sum(lane_sum[lane[LaneIdxWidth-1:0]]),
      .conc_sum(conc_sum),
      .conc_square(conc_square),
      .word_count(word_count),
      .power_floor(cfg.power_floor),
      .mul_valid(stat.mul_valid),
      .mul_a(stat.mul_a),
      .mul_b(stat.mul_b),
      .mul_product(stat.mul_product),
      .acc_negative(acc_negative),
      .hit(hit),
      .lead(lead),
      .error(error),
      .mac_issuing(mac_issuing),
      .mac_last(mac_last),
      .mac_pending(mac_pending)
  );

  assign stat.ram_we = 1'b0;
  assign stat.ram_wdata = '0;

  // Steps
  assign step_clear = start || fill_end;

  tic_loop_step u_step (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(ctrl.soft_reset),
      .clear(step_clear),
      .shift(loop_shift[loop_sel]),
      .step_max(cfg.step_max[loop_sel]),
      .leak_shift(cfg.step[loop_sel].leak_shift),
      .offset_range(loop_sel == LoopOffset),
      .launch(launch),
      .lane(lane[LaneIdxWidth-1:0]),
      .error(error),
      .coef(seq.rd_data),
      .write(step_write),
      .write_lane(step_lane),
      .write_value(step_value),
      .total(total),
      .largest(step_largest),
      .busy(step_busy)
  );

  // Fill pass: read in one cycle, write in the next
  assign range_low = loop_sel == LoopOffset ? CoefWidth'(-(2 ** (OffsetWidth - 1))) :
      CoefWidth'(-(2 ** (GainWidth - 1)));
  assign range_high = loop_sel == LoopOffset ? CoefWidth'(2 ** (OffsetWidth - 1) - 1) :
      CoefWidth'(2 ** (GainWidth - 1) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.soft_reset) fill_valid <= 1'b0;
    else fill_valid <= state == LoopFill && rd_req && seq.rd_grant;
  end

  always_ff @(posedge clk) begin
    fill_lane  <= lane[LaneIdxWidth-1:0];
    fill_value <= seq.rd_data;
  end

  // v[l] - m - (l < rest), with m = T >>> 4 and rest = T mod 16
  assign corrected = CorrectedWidth'(signed'(fill_value)) -
      CorrectedWidth'(signed'(total[VectorSumWidth-1:MeanShift])) -
      CorrectedWidth'(fill_lane < total[MeanShift-1:0]);

  always_comb begin
    fill_write = fill_value;
    if (learn[loop_sel]) begin
      if (corrected < CorrectedWidth'(range_low)) fill_write = range_low;
      else if (corrected > CorrectedWidth'(range_high)) fill_write = range_high;
      else fill_write = CoefWidth'(corrected);
    end
  end

  // Outcome of each loop, kept for the commit
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      clamped <= '0;
      largest <= '0;
    end else begin
      if (fill_valid && learn[loop_sel] &&
          (fill_write == range_low || fill_write == range_high)) begin
        clamped[loop_sel] <= 1'b1;
      end
      if (fill_end) largest[loop_sel] <= step_largest;
    end
  end

  // Bank ports
  assign seq.rd_req = rd_req;
  assign seq.rd_active = rd_active;
  assign seq.rd_kind = coef_kind_e'(loop_sel);
  assign seq.rd_lane = lane[LaneIdxWidth-1:0];
  assign seq.wr_en = step_write || fill_valid;
  assign seq.wr_kind = coef_kind_e'(loop_sel);
  assign seq.wr_lane = step_write ? step_lane : fill_lane;
  assign seq.wr_data = step_write ? step_value : fill_write;

  // Commit and mode hold
  assign seq.commit_req = state == LoopCommit && update_cycle >= CycleWidth'(CommitDelay);
  assign seq.update_busy = start || state != LoopIdle;
  assign seq.mode_hold = seq.update_busy;
  assign commit_wait = seq.commit_req && !seq.commit_take;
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
      .update_done(update_done_event),
      .learn(learn),
      .clamped(clamped),
      .largest(largest),
      .conv_threshold(cfg.conv_threshold),
      .conv_count(cfg.conv_count),
      .div_threshold(cfg.div_threshold),
      .div_count(cfg.div_count),
      .starve_limit(cal_cfg.starve_limit),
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
      .step(cfg.step),
      .restore_step(cal_cfg.step),
      .health(health),
      .gear(gear),
      .update_count(update_count)
  );

  // The window engine is idle while done is high and the host comes last,
  // so every lane RAM read of the loop is granted in its cycle
  logic unused_inputs;
  assign unused_inputs = ^{stat.ram_gnt, cal_cfg.log_windows, cal_cfg.qual_level,
                           cal_cfg.agc_holdoff, cal_cfg.rx_holdoff};

endmodule
