// Shared widths, number formats, register map and types

package tic_pkg;

  // Lanes and sample formats
  localparam int unsigned NumLanes = 16;
  localparam int unsigned LaneIdxWidth = 4;
  localparam int unsigned SampleWidth = 12;
  localparam int unsigned OutWidth = 14;
  localparam int unsigned TapWidth = 13;
  localparam int signed SampleMin = -2048;
  localparam int signed SampleMax = 2047;
  localparam int signed TapLimit = 4095;

  // Coefficient fields as stored in the bank
  localparam int unsigned OffsetWidth = 13;  // LSB 2^-6 input LSB
  localparam int unsigned GainWidth = 12;  // LSB 2^-16
  localparam int unsigned SkewWidth = 12;  // LSB 2^-18 Ts
  localparam int unsigned CoefWidth = 13;  // widest field, used on shared buses
  localparam int unsigned NumCoefs = 3 * NumLanes;

  // Coefficients as applied by the lanes, two bits coarser than the bank
  localparam int unsigned CoefDropBits = 2;
  localparam int unsigned GainApplyWidth = GainWidth - CoefDropBits;  // LSB 2^-14
  localparam int unsigned SkewApplyWidth = SkewWidth - CoefDropBits;  // LSB 2^-16 Ts

  // Radix-4 Booth recoding of an applied coefficient
  localparam int unsigned BoothWidth = 10;
  localparam int unsigned BoothDigits = BoothWidth / 2;

  typedef struct packed {
    logic negative;  // never set for a zero digit
    logic one;
    logic two;
  } booth_digit_t;

  typedef booth_digit_t [BoothDigits-1:0] booth_digits_t;

  // Gain and offset stage: z = 64x + p - o + 3, u = z >>> 2
  localparam int unsigned GainUnityShift = 6;  // x to the 2^-6 LSB of z
  localparam int unsigned GainRowCut = 8;  // product columns below 2^-6 LSB
  localparam int unsigned GainBias = 3;
  localparam int unsigned ZWidth = 19;
  localparam int unsigned UShift = 2;
  localparam int unsigned UWidth = ZWidth - UShift;  // LSB 1/16 input LSB

  // Differentiator
  localparam int unsigned DiffTaps = 8;
  localparam int unsigned DiffInShift = 7;  // u to 8 input LSB, floor
  localparam int unsigned DiffInWidth = UWidth - DiffInShift;
  localparam int unsigned DiffRowCut = 7;  // rows floored at 4 LSB/Ts
  localparam int unsigned DiffBias = 16;
  localparam int unsigned DiffSumWidth = 13;
  localparam int unsigned DerivShift = 1;
  localparam int unsigned DerivWidth = DiffSumWidth - DerivShift;  // LSB 8 LSB/Ts

  // Skew product and output rounding: a = 16u + q + 33, y = sat(a >>> 6)
  localparam int unsigned SkewAlignShift = 4;  // u to the 2^-8 LSB of a
  localparam int unsigned SkewRowCut = 5;  // product columns below 2^-8 LSB
  localparam int unsigned OutBias = 33;
  localparam int unsigned AccWidth = 21;
  localparam int unsigned OutRoundShift = 6;  // 2^-8 to 2^-2

  // Differentiator taps h1..h8, antisymmetric about the centre sample
  localparam int signed DiffTap[DiffTaps] = '{257, -116, 64, -36, 20, -10, 4, -1};

  // Stage numbers, counting the input register as stage 0
  localparam int unsigned StageGain = 1;
  localparam int unsigned StageSkewProduct = 4;
  localparam int unsigned SkewCommitDelay = StageSkewProduct - StageGain;  // 3
  localparam int unsigned Latency = 6;

  // Statistics engine
  localparam int unsigned WindowSamples = NumLanes + 1;
  localparam int unsigned WindowHeads = 2;  // lanes the multiplier takes from
  localparam int unsigned WindowSpacingMin = 32;
  localparam int unsigned LogWindowsMin = 12;
  localparam int unsigned LogWindowsMax = 16;
  localparam int unsigned MeanCyclesLog = 18;

  // Statistics widths
  localparam int unsigned PowerSumWidth = 40;  // P[l], unsigned
  localparam int unsigned PairSumWidth = 41;  // R[l], signed
  localparam int unsigned LaneRamWidth = PowerSumWidth + PairSumWidth;
  localparam int unsigned LaneSumWidth = 31;  // M[l], signed
  localparam int unsigned LaneLowWidth = 16;  // low part of M[l] in its lane
  localparam int unsigned LaneHighWidth = LaneSumWidth - LaneLowWidth;
  localparam int unsigned LaneCarryWidth = 2;  // carry not yet folded, -1 to +1
  localparam int unsigned CountWidth = MeanCyclesLog + 1;  // C
  localparam int unsigned ClipCountWidth = LogWindowsMax + 1;  // CL
  localparam int unsigned ConcBlockWords = 64;
  localparam int unsigned ConcBlocksLog = 10;
  localparam int unsigned ConcBlockWidth = ConcBlocksLog + 1;  // J
  localparam int unsigned ConcSumWidth = 23;  // BS, signed
  localparam int unsigned ConcSquareWidth = 36;  // BQ, unsigned
  localparam int unsigned WindowCountWidth = LogWindowsMax + 1;

  // Word flags. The input-side flags of word n are registered, so the four
  // good flags of words n-1 to n+2 are all known in cycle n+3. The tap of
  // word n is registered once more, and the statistics see it in cycle n+7.
  localparam int unsigned DecisionDelay = 3;
  localparam int unsigned SumStage = Latency + 1;
  localparam int unsigned HoldoffWidth = 16;

  // Capture schedule: x^23 + x^18 + 1, five steps per candidate, next
  // candidate 32 + s[4:0] words later
  localparam int unsigned LfsrWidth = 23;
  localparam logic [LfsrWidth-1:0] LfsrSeed = 23'h5A_5A5A;
  localparam int unsigned LfsrTapHigh = 22;
  localparam int unsigned LfsrTapLow = 17;
  localparam int unsigned LfsrStepsPerCandidate = 5;
  localparam int unsigned WindowGapBits = 5;
  localparam int unsigned FirstCandidateDelay = 2;  // c0 = r + 2

  // Level saturation
  localparam int unsigned QualLevelWidth = 12;

  // Concentration detector
  localparam int unsigned ConcDiffWidth = TapWidth + 1;  // d = s0 - s1
  localparam int unsigned ConcBlockSumWidth = 20;
  localparam int unsigned ConcAverageShift = 7;
  localparam int unsigned ConcAverageWidth = 13;
  localparam int unsigned ConcMagnitudeWidth = ConcAverageWidth - 1;
  localparam int unsigned ConcBlockWordsLog = 6;

  // Shared multiplier. The operands are one bit wider than the tap, so the
  // loop engine can feed unsigned 13-bit limbs as well as signed ones.
  localparam int unsigned MulWidth = TapWidth + 1;
  localparam int unsigned ProductWidth = 2 * MulWidth;
  localparam int unsigned WindowProducts = 2 * NumLanes;

  // Loop engine. Every statistic is read as a 15-bit mantissa through its
  // class shift, so the update's values fit a 20-bit word. The skew loop's
  // prefix sums take two words, and the accumulator holds their sum and
  // difference with a carry to spare.
  localparam int unsigned LoopWordWidth = 20;
  localparam int unsigned LoopChainWidth = 2 * LoopWordWidth;
  localparam int unsigned LoopAccWidth = LoopChainWidth + 2;
  localparam int unsigned LoopBitsWidth = 6;
  localparam int unsigned LoopImmWidth = 21;
  localparam int unsigned LoopPcWidth = 9;
  localparam int unsigned LoopCycleWidth = 13;
  localparam int unsigned MantWidth = 15;
  localparam int unsigned MantScaleShift = 4;  // 16 p[l] and friends
  localparam int unsigned ClassKeepBits = 14;
  localparam int unsigned ConcExtraBits = 3;  // X of the concentration test
  localparam int unsigned ClassBitsWidth = 6;
  localparam int unsigned ClassShiftWidth = 5;
  localparam int unsigned StepWidth = 18;  // step after leakage
  localparam int unsigned VectorSumWidth = OffsetWidth + LaneIdxWidth + 1;  // T
  localparam int unsigned ZeroSumPasses = 2;  // spread passes before the settle pass
  localparam int unsigned DitherWidth = 16;
  localparam logic [DitherWidth-1:0] DitherSeed = 16'hACE1;
  localparam int unsigned GearWidth = 5;
  localparam int unsigned GearCountWidth = 8;
  localparam int unsigned SkewLimit = 1510;  // 1 ps in 2^-18 Ts
  localparam int unsigned ConcAverageBlocks = 1 << ConcBlocksLog;
  localparam int unsigned ConcMomentShift = 10;

  // Monitors
  localparam int unsigned ThresholdWidth = 16;
  localparam int unsigned MonitorRunWidth = 8;
  localparam int unsigned StarveLimitWidth = 24;

  // Cycles of an update, counted from its start u0
  localparam int unsigned SlotTests = 256;
  localparam int unsigned SlotOffset = 1024;
  localparam int unsigned SlotGain = 2560;
  localparam int unsigned SlotSkew = 4096;
  localparam int unsigned SlotMonitor = 7936;
  localparam int unsigned CommitCycle = 8144;  // n_last + 8192

  // ALU operations. Compares set the flag from acc against the operand.
  typedef enum logic [3:0] {
    AluNone,
    AluLoad,
    AluAdd,
    AluSub,
    AluShift,    // acc >>> operand, or a saturating left shift when negative
    AluSat,      // sat20
    AluShiftWide,  // as AluShift, a left shift saturating to 40 bits
    AluSatWide,    // sat40
    AluLess,     // flag = acc < operand
    AluMore,     // flag = acc > operand
    AluSetFlag
  } loop_alu_e;

  typedef enum logic [5:0] {
    SrcZero,
    SrcImm,
    SrcAcc,
    SrcTmp,
    SrcRegA,
    SrcRegB,
    SrcRegC,
    SrcRegD,
    SrcRegE,
    SrcRegF,
    SrcPowerSum,
    SrcPairSum,
    SrcLaneSum,
    SrcMantP,
    SrcMantR,
    SrcMantP16,
    SrcMantR16,
    SrcMantM,
    SrcMantM16,
    SrcProduct,
    SrcCoef,
    SrcCount,
    SrcClip,
    SrcClipLimit,
    SrcConcSquare,
    SrcConcSum,
    SrcBits,
    SrcLead,
    SrcClassP,
    SrcClassM,
    SrcClassConc,  // max(0, e - 3)
    SrcConcP,      // P[l] >> max(0, e - 3)
    SrcConcR,      // R[l] >>> max(0, e - 3)
    SrcLogWindows,
    SrcFloor,
    SrcConcShift,
    SrcSpreadShift,
    SrcNyquistShift,
    SrcDcShift,
    SrcLoopShift,
    SrcLeakShift,
    SrcLimit,
    SrcRangeLow,
    SrcRangeHigh,
    SrcTotal,
    SrcFillTotal,
    SrcFreeCount,  // lanes that can move toward a zero sum of the current total
    SrcLargest,
    SrcConvThreshold,
    SrcDivThreshold,
    SrcConvCount,
    SrcDivCount,
    SrcConvRun,
    SrcDivRun
  } loop_src_e;

  typedef enum logic [1:0] {
    NegNone,
    NegAlways,
    NegIfNegative,
    NegFill         // when the fill total is negative
  } loop_neg_e;

  typedef enum logic [1:0] {
    CinNone,
    CinDither,   // carry of the dither add
    CinFill      // acc - q - below, or acc + q + below when negated
  } loop_cin_e;

  typedef enum logic [2:0] {
    CondAlways,
    CondFlag,
    CondNotFlag,
    CondNoLeak,
    CondFrozen,
    CondClamped,
    CondConcComplete,
    CondLastLane
  } loop_cond_e;

  typedef enum logic [4:0] {
    DstNone,
    DstTmp,
    DstRegA,
    DstRegB,
    DstRegC,
    DstRegD,
    DstRegE,
    DstRegF,
    DstPowerSum,
    DstPairSum,
    DstLaneSum,
    DstLargest,
    DstTotal,
    DstConvRun,
    DstDivRun,
    DstConvNext,  // takes !flag
    DstDivNext    // takes !flag
  } loop_dst_e;

  typedef enum logic [2:0] {
    TestNone,
    TestClip,
    TestPower,
    TestOffset,
    TestConc,
    TestSpread,
    TestNyquist,
    TestDc
  } loop_test_e;

  typedef enum logic [2:0] {
    ActNone,
    ActSetLoop,     // loop_sel from imm
    ActDecide,      // reasons and learn from the test flags
    ActFillStart,   // T to the fill total, T, CLAMPED and the lane counts cleared, lanes rotated
    ActLaneZero,
    ActClassP,      // class of the window products
    ActClassM,      // class of the lane sums
    ActFillEnd      // lanes no longer rotated
  } loop_act_e;

  typedef enum logic [3:0] {
    NextStep,
    NextLane,    // to target until lane 15, then on
    NextWait,    // hold until the slot given by imm has begun
    NextJump,
    NextBranch,  // to target when cond holds
    NextCall,
    NextReturn,
    NextPass,    // to target for each spread pass but the last
    NextLoop,    // to target for the gain and skew loop
    NextCommit
  } loop_next_e;

  typedef enum logic [1:0] {
    MulAcc,
    MulTmp,
    MulLaneSum,
    MulImm
  } loop_mul_src_e;

  typedef struct packed {
    loop_alu_e alu;
    loop_src_e src;
    loop_neg_e neg;
    loop_cin_e cin;
    loop_cond_e cond;
    loop_dst_e dst;
    loop_test_e test;
    loop_act_e act;
    logic ram;         // lane RAM read, data in the next cycle
    logic ram_next;    // of lane + 1
    logic coef;        // bank read, held until granted
    logic shadow;      // from the shadow copy
    logic write;       // shadow write of acc
    logic mul;         // multiplier: mul_src times a (RegA) or b (RegB)
    loop_mul_src_e mul_src;
    logic mul_b;
    logic dither;      // sixteen LFSR steps
    loop_next_e next;
    logic [LoopPcWidth-1:0] target;
    logic signed [LoopImmWidth-1:0] imm;
  } loop_instr_t;

  localparam loop_instr_t LoopNop = '{
      alu: AluNone,
      src: SrcZero,
      neg: NegNone,
      cin: CinNone,
      cond: CondAlways,
      dst: DstNone,
      test: TestNone,
      act: ActNone,
      ram: 1'b0,
      ram_next: 1'b0,
      coef: 1'b0,
      shadow: 1'b0,
      write: 1'b0,
      mul: 1'b0,
      mul_src: MulAcc,
      mul_b: 1'b0,
      dither: 1'b0,
      next: NextStep,
      target: '0,
      imm: '0
  };

  // One lane RAM word
  typedef struct packed {
    logic [PairSumWidth-1:0]  pair;   // R[l], signed
    logic [PowerSumWidth-1:0] power;  // P[l], unsigned
  } lane_stat_t;

  // Modes
  typedef enum logic [1:0] {
    ModeFreeze     = 2'd0,
    ModeTrack      = 2'd1,
    ModeBypass     = 2'd2,
    ModeForeground = 2'd3
  } mode_e;

  // Coefficient kinds, in bank order
  typedef enum logic [1:0] {
    CoefOffset = 2'd0,
    CoefGain   = 2'd1,
    CoefSkew   = 2'd2
  } coef_kind_e;

  // Loop order in health, gear and enable fields
  typedef enum logic [1:0] {
    LoopOffset = 2'd0,
    LoopGain   = 2'd1,
    LoopSkew   = 2'd2
  } loop_e;
  localparam int unsigned NumLoops = 3;

  // Reasons a loop did not learn in the last update
  typedef enum logic [3:0] {
    ReasonLearned      = 4'd0,
    ReasonDisabled     = 4'd1,
    ReasonMode         = 4'd2,
    ReasonLowPower     = 4'd3,
    ReasonClipping     = 4'd4,
    ReasonOffsetTone   = 4'd5,
    ReasonSpread       = 4'd6,
    ReasonNyquist      = 4'd7,
    ReasonNearDc       = 4'd8,
    ReasonSnapshotLock = 4'd9
  } reason_e;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;

  // Register offsets (byte addresses)
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegModeReq = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCmd = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegSnapCrc = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegRestoreCrc = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegUpdateCfg = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegOffsetStep = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegGainStep = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegSkewStep = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegOffsetStepMax = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegGainStepMax = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegSkewStepMax = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegQualLevel = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegPowerFloor = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegClipCfg = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegFreezeCfg = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegHoldoff = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegStarveLimit = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegConvCfg = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegDivCfg = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegHealthOffset = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegHealthGain = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegHealthSkew = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegUpdateCount = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegWindowCount = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegGear = 12'h078;
  localparam logic [ApbAddrWidth-1:0] RegShadowBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegActiveBase = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegStatBase = 12'h400;
  localparam logic [ApbAddrWidth-1:0] RegStatEnd = 12'h554;  // last mapped word

  // Statistics window: word index from RegStatBase
  localparam int unsigned StatIndexWidth = 7;
  localparam int unsigned StatPairWords = 4;  // P low, P high, R low, R high
  localparam int unsigned StatIndexLaneSum = 64;  // STAT_M[0]
  localparam int unsigned StatIndexCount = 80;
  localparam int unsigned StatIndexClip = 81;
  localparam int unsigned StatIndexConcBlocks = 82;
  localparam int unsigned StatIndexConcSum = 83;
  localparam int unsigned StatIndexConcSquareLow = 84;
  localparam int unsigned StatIndexConcSquareHigh = 85;

  // Coefficient windows: base + 0x40 * kind + 4 * lane
  localparam int unsigned CoefKindStride = 'h40;

  localparam logic [31:0] IdValue = 32'h5449_4310;  // "TIC", release 1.0

  // STATUS fields
  localparam int unsigned StatusModeLsb = 0;
  localparam int unsigned StatusCommitBusy = 2;
  localparam int unsigned StatusUpdateBusy = 3;
  localparam int unsigned StatusSnapLock = 4;
  localparam int unsigned StatusSnapValid = 5;
  localparam int unsigned StatusRestoreBusy = 6;
  localparam int unsigned StatusModePending = 7;

  // CMD bits
  localparam int unsigned CmdCommit = 0;
  localparam int unsigned CmdSoftReset = 1;
  localparam int unsigned CmdSnapshot = 2;
  localparam int unsigned CmdRelease = 3;
  localparam int unsigned CmdRestore = 4;
  localparam int unsigned NumCmds = 5;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqConvergedLsb = 0;  // one bit per loop
  localparam int unsigned IrqDivergedLsb = 4;  // one bit per loop
  localparam int unsigned IrqRestoreError = 8;
  localparam int unsigned IrqStarved = 9;
  localparam int unsigned IrqUpdateDone = 10;
  localparam logic [31:0] IrqMask = 32'h0000_0777;

  // CRC-32 over the 48 coefficients, 16 bits per step
  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  // Per-loop step configuration (OFFSET_STEP, GAIN_STEP, SKEW_STEP)
  typedef struct packed {
    logic [4:0] leak_shift;    // 0 disables leakage
    logic [7:0] gear_updates;
    logic [4:0] shift_final;
    logic [4:0] shift_start;
  } step_cfg_t;

  // Calibration configuration held by the register block
  typedef struct packed {
    logic [4:0] log_windows;
    logic [NumLoops-1:0] loop_enable;
    step_cfg_t [NumLoops-1:0] step;
    logic [NumLoops-1:0][15:0] step_max;
    logic [11:0] qual_level;
    logic [23:0] power_floor;
    logic [4:0] clip_shift;
    logic [4:0] spread_shift;
    logic [4:0] nyquist_shift;
    logic [4:0] dc_shift;
    logic [4:0] conc_shift;
    logic [15:0] agc_holdoff;
    logic [15:0] rx_holdoff;
    logic [StarveLimitWidth-1:0] starve_limit;
    logic [ThresholdWidth-1:0] conv_threshold;
    logic [MonitorRunWidth-1:0] conv_count;
    logic [ThresholdWidth-1:0] div_threshold;
    logic [MonitorRunWidth-1:0] div_count;
  } cal_cfg_t;

  // Configuration after reset, as chosen by the calibration study
  localparam step_cfg_t OffsetStepReset = '{
      leak_shift: 5'd0,
      gear_updates: 8'd4,
      shift_final: 5'd6,
      shift_start: 5'd1
  };

  localparam step_cfg_t LoopStepReset = '{
      leak_shift: 5'd0,
      gear_updates: 8'd4,
      shift_final: 5'd7,
      shift_start: 5'd1
  };

  localparam cal_cfg_t CalCfgReset = '{
      log_windows: 5'd12,
      loop_enable: 3'b111,
      step: {LoopStepReset, LoopStepReset, OffsetStepReset},
      step_max: {16'd1024, 16'd1024, 16'd1024},
      qual_level: 12'd1920,
      power_floor: 24'd4096,
      clip_shift: 5'd2,
      spread_shift: 5'd3,
      nyquist_shift: 5'd6,
      dc_shift: 5'd8,
      conc_shift: 5'd2,
      agc_holdoff: 16'd256,
      rx_holdoff: 16'd256,
      starve_limit: 24'd8192,
      conv_threshold: 16'd64,
      conv_count: 8'd4,
      div_threshold: 16'd1024,
      div_count: 8'd8
  };

  // Health of one loop as read from HEALTH_*
  typedef struct packed {
    logic [15:0] last_step;
    logic [7:0] update_count;
    logic clamped;
    logic diverged;
    logic converged;
    reason_e reason;
    logic learned;
  } health_t;

  // Status and events of the calibration side seen by the register block
  typedef struct packed {
    health_t [NumLoops-1:0] health;
    logic [31:0] update_count;
    logic [31:0] window_count;
    logic [NumLoops-1:0][4:0] gear;
    logic [NumLoops-1:0] converged_event;
    logic [NumLoops-1:0] diverged_event;
    logic starved_event;
    logic update_done_event;
  } cal_status_t;

  // Booth digits of value, or of -value when negate is set. Inverting the
  // three bits of a group negates its digit, so the top digit needs no
  // special case where -value would not fit.
  function automatic booth_digits_t booth_recode(logic [BoothWidth-1:0] value, logic negate);
    logic [BoothWidth:0] extended;
    logic [2:0] group;
    booth_digits_t digits;

    extended = {value, 1'b0};
    for (int i = 0; i < BoothDigits; i++) begin
      group = extended[2*i+:3] ^ {3{negate}};
      digits[i].negative = group[2] && !(group[1] && group[0]);
      digits[i].one = group[1] ^ group[0];
      digits[i].two = (group[2] && !group[1] && !group[0]) || (!group[2] && group[1] && group[0]);
    end
    return digits;
  endfunction

endpackage
