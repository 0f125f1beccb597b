// Loop engine program table, written by rtl/gen_loop_program.py; do not edit

module tic_loop_program_rom
  import tic_pkg::*;
(
    input logic [LoopPcWidth-1:0] pc,
    output loop_instr_t instr
);

  always_comb begin
    instr = LoopNop;
    case (pc)
      // class shifts: OR of the magnitudes, by leading ones
      0: begin
        instr.ram = 1'b1;
      end
      1: begin
        instr.act = ActClassP;
      end
      2: begin
        instr.act = ActClassM;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(0);
      end
      // SP, SR and SM
      3: begin
        instr.alu = AluLoad;
      end
      4: begin
        instr.ram = 1'b1;
      end
      5: begin
        instr.alu = AluAdd;
        instr.src = SrcMantP;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(4);
      end
      6: begin
        instr.dst = DstPowerSum;
      end
      7: begin
        instr.alu = AluLoad;
      end
      8: begin
        instr.ram = 1'b1;
      end
      9: begin
        instr.alu = AluAdd;
        instr.src = SrcMantR;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(8);
      end
      10: begin
        instr.dst = DstPairSum;
      end
      11: begin
        instr.alu = AluLoad;
      end
      12: begin
        instr.alu = AluAdd;
        instr.src = SrcMantM;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(12);
      end
      13: begin
        instr.dst = DstLaneSum;
      end
      // low power: SP < sh(POWER_FLOOR, e - W - 4)
      14: begin
        instr.alu = AluLoad;
        instr.src = SrcClassP;
      end
      15: begin
        instr.alu = AluSub;
        instr.src = SrcLogWindows;
      end
      16: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(4);
      end
      17: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotTests - 2);
      end
      18: begin
        instr.alu = AluLoad;
        instr.src = SrcFloor;
      end
      19: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      20: begin
        instr.alu = AluSat;
      end
      21: begin
        instr.alu = AluMore;
        instr.src = SrcPowerSum;
        instr.test = TestPower;
      end
      // clipping: CL > (2^W >> CLIP_SHIFT)
      22: begin
        instr.alu = AluLoad;
        instr.src = SrcClipLimit;
      end
      23: begin
        instr.alu = AluLess;
        instr.src = SrcClip;
        instr.test = TestClip;
      end
      // offset test: mo in b, cm in a, 20 cm in d, kc - 1 - f in tmp
      24: begin
        instr.alu = AluLoad;
      end
      25: begin
        instr.coef = 1'b1;
      end
      26: begin
        instr.alu = AluAdd;
        instr.src = SrcCoef;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(25);
      end
      27: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegB;
        instr.imm = LoopImmWidth'(4);
      end
      28: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      29: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      30: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(7);
      end
      31: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      32: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
        instr.dst = DstRegA;
      end
      33: begin
        instr.mul = 1'b1;
        instr.mul_src = MulImm;
        instr.imm = LoopImmWidth'(20);
      end
      34: ;
      35: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
        instr.dst = DstRegD;
      end
      36: begin
        instr.alu = AluLoad;
        instr.src = SrcTmp;
      end
      37: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(6);
      end
      38: begin
        instr.alu = AluSub;
        instr.src = SrcClassM;
        instr.dst = DstTmp;
      end
      39: begin
        instr.coef = 1'b1;
      end
      40: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      41: begin
        instr.alu = AluSub;
        instr.src = SrcRegB;
      end
      42: begin
        instr.mul = 1'b1;
      end
      43: ;
      44: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
      end
      45: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegE;
        instr.imm = LoopImmWidth'(7);
      end
      46: begin
        instr.alu = AluLoad;
        instr.src = SrcMantM16;
      end
      47: begin
        instr.alu = AluSub;
        instr.src = SrcLaneSum;
      end
      48: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      49: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      50: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      51: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestOffset;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(39);
      end
      // concentration test: h in e, bq then V in f
      52: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSquare;
      end
      53: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      54: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(18);
      end
      55: begin
        instr.alu = AluLess;
      end
      56: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      57: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      58: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      59: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegE;
        instr.imm = -LoopImmWidth'(1);
      end
      60: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSquare;
      end
      61: begin
        instr.alu = AluShift;
        instr.src = SrcRegE;
        instr.dst = DstRegF;
      end
      62: begin
        instr.alu = AluLoad;
        instr.src = SrcRegE;
      end
      63: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(1);
      end
      64: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSum;
      end
      65: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
        instr.dst = DstRegA;
      end
      66: begin
        instr.mul = 1'b1;
      end
      67: begin
        instr.alu = AluLoad;
        instr.src = SrcRegF;
      end
      68: begin
        instr.alu = AluSub;
        instr.src = SrcProduct;
        instr.dst = DstRegF;
      end
      69: begin
        instr.alu = AluLoad;
        instr.src = SrcLogWindows;
      end
      70: begin
        instr.alu = AluAdd;
        instr.src = SrcConcShift;
      end
      71: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      72: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(2);
      end
      73: begin
        instr.alu = AluSub;
        instr.src = SrcClassConc;
        instr.dst = DstTmp;
      end
      // X = (P[0] + P[1] - 2 R[0]) >>> max(0, e - 3)
      74: begin
        instr.ram = 1'b1;
      end
      75: begin
        instr.alu = AluLoad;
        instr.src = SrcConcP;
        instr.ram = 1'b1;
      end
      76: begin
        instr.alu = AluSub;
        instr.src = SrcConcR;
        instr.ram = 1'b1;
      end
      77: begin
        instr.alu = AluSub;
        instr.src = SrcConcR;
        instr.ram = 1'b1;
        instr.ram_next = 1'b1;
      end
      78: begin
        instr.alu = AluAdd;
        instr.src = SrcConcP;
      end
      79: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      80: begin
        instr.alu = AluLess;
        instr.src = SrcRegF;
        instr.cond = CondConcComplete;
        instr.test = TestConc;
      end
      // spread: |Dp[l]| or |Dr[l]| > SP >> SPREAD_SHIFT
      81: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      82: begin
        instr.alu = AluShift;
        instr.src = SrcSpreadShift;
        instr.dst = DstRegD;
      end
      83: begin
        instr.ram = 1'b1;
      end
      84: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      85: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      86: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      87: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestSpread;
        instr.ram = 1'b1;
      end
      88: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      89: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      90: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      91: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestSpread;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(83);
      end
      // near fs/2 and near DC
      92: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      93: begin
        instr.alu = AluAdd;
        instr.src = SrcPairSum;
      end
      94: begin
        instr.alu = AluShift;
        instr.src = SrcNyquistShift;
        instr.neg = NegAlways;
      end
      95: begin
        instr.alu = AluLess;
        instr.src = SrcPowerSum;
        instr.test = TestNyquist;
      end
      96: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      97: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      98: begin
        instr.alu = AluShift;
        instr.src = SrcDcShift;
        instr.neg = NegAlways;
      end
      99: begin
        instr.alu = AluLess;
        instr.src = SrcPowerSum;
        instr.test = TestDc;
      end
      100: begin
        instr.act = ActDecide;
      end
      // offset loop
      101: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotOffset);
      end
      102: begin
        instr.act = ActSetLoop;
      end
      103: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(114);
      end
      104: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      105: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      106: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      107: begin
        instr.alu = AluSub;
        instr.src = SrcClassM;
        instr.dst = DstRegD;
      end
      108: begin
        instr.alu = AluLoad;
        instr.src = SrcMantM16;
      end
      109: begin
        instr.alu = AluSub;
        instr.src = SrcLaneSum;
      end
      110: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(220);
      end
      111: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(108);
      end
      112: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(243);
      end
      113: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(115);
      end
      114: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(277);
      end
      // gain loop
      115: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotGain);
      end
      116: begin
        instr.act = ActSetLoop;
        instr.imm = LoopImmWidth'(1);
      end
      117: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(127);
      end
      118: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      119: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      120: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstRegD;
        instr.imm = LoopImmWidth'(15);
      end
      121: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
        instr.ram = 1'b1;
      end
      122: begin
        instr.alu = AluSub;
        instr.src = SrcMantP16;
      end
      123: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(220);
      end
      124: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(121);
      end
      125: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(243);
      end
      126: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(128);
      end
      127: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(277);
      end
      // skew loop
      128: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotSkew);
      end
      129: begin
        instr.act = ActSetLoop;
        instr.imm = LoopImmWidth'(2);
      end
      130: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(195);
      end
      // k = max(0, bits(SP) - 13), a = SP >> k, b = sat(SR >>> k, -2^13, 2^13 - 1)
      131: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      132: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      133: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(13);
      end
      134: begin
        instr.alu = AluLess;
      end
      135: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      136: begin
        instr.dst = DstRegD;
      end
      137: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      138: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.dst = DstRegA;
      end
      139: begin
        instr.alu = AluLoad;
        instr.src = SrcPairSum;
      end
      140: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
      end
      141: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = -LoopImmWidth'(8192);
      end
      142: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = -LoopImmWidth'(8192);
      end
      143: begin
        instr.alu = AluMore;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(8191);
      end
      144: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(8191);
      end
      145: begin
        instr.dst = DstRegB;
      end
      // deviation shift d from the leading ones of Dp and Dr
      146: begin
        instr.alu = AluLoad;
        instr.dst = DstTmp;
      end
      147: begin
        instr.ram = 1'b1;
      end
      148: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      149: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      150: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      151: begin
        instr.alu = AluMore;
        instr.src = SrcTmp;
      end
      152: begin
        instr.cond = CondFlag;
        instr.dst = DstTmp;
        instr.ram = 1'b1;
      end
      153: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      154: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      155: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      156: begin
        instr.alu = AluMore;
        instr.src = SrcTmp;
      end
      157: begin
        instr.cond = CondFlag;
        instr.dst = DstTmp;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(147);
      end
      158: begin
        instr.alu = AluLoad;
        instr.src = SrcTmp;
      end
      159: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(13);
      end
      160: begin
        instr.alu = AluLess;
      end
      161: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      162: begin
        instr.dst = DstRegC;
      end
      // N = a ((max(0, a - b)) >> 1), sq - 4 = lead(N) + k - d - 19
      163: begin
        instr.alu = AluLoad;
        instr.src = SrcRegA;
      end
      164: begin
        instr.alu = AluSub;
        instr.src = SrcRegB;
      end
      165: begin
        instr.alu = AluLess;
      end
      166: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      167: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      168: begin
        instr.mul = 1'b1;
      end
      169: ;
      170: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
      end
      171: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      172: begin
        instr.alu = AluAdd;
        instr.src = SrcRegD;
      end
      173: begin
        instr.alu = AluSub;
        instr.src = SrcRegC;
      end
      174: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstRegD;
        instr.imm = LoopImmWidth'(19);
      end
      // first pass: pm
      175: begin
        instr.alu = AluLoad;
        instr.dst = DstRegE;
      end
      176: begin
        instr.alu = AluLoad;
        instr.dst = DstRegF;
      end
      177: begin
        instr.cond = CondLastLane;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(182);
      end
      178: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(281);
      end
      179: begin
        instr.alu = AluLoad;
        instr.src = SrcRegE;
      end
      180: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(4);
      end
      181: begin
        instr.alu = AluAdd;
        instr.src = SrcRegF;
        instr.dst = DstRegF;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(177);
      end
      182: begin
        instr.act = ActLaneZero;
      end
      // second pass: n = sat20(sat40(pm - p) >>> 4)
      183: begin
        instr.alu = AluLoad;
        instr.dst = DstRegE;
      end
      184: begin
        instr.alu = AluLoad;
        instr.src = SrcRegF;
      end
      185: begin
        instr.alu = AluSub;
        instr.src = SrcRegE;
      end
      186: begin
        instr.alu = AluSatWide;
      end
      187: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(4);
      end
      188: begin
        instr.alu = AluSat;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(220);
      end
      189: begin
        instr.cond = CondLastLane;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(192);
      end
      190: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(281);
      end
      191: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(184);
      end
      192: begin
        instr.act = ActLaneZero;
      end
      193: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(243);
      end
      194: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(196);
      end
      195: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(277);
      end
      // monitors
      196: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotMonitor);
      end
      197: begin
        instr.act = ActSetLoop;
      end
      198: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(218);
      end
      199: begin
        instr.alu = AluLoad;
        instr.src = SrcLargest;
      end
      200: begin
        instr.alu = AluLess;
        instr.src = SrcConvThreshold;
      end
      201: begin
        instr.alu = AluLoad;
        instr.src = SrcConvRun;
        instr.cond = CondFlag;
      end
      202: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondNotFlag;
        instr.imm = -LoopImmWidth'(1);
      end
      203: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(255);
      end
      204: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(1);
      end
      205: begin
        instr.dst = DstConvRun;
      end
      206: begin
        instr.alu = AluLess;
        instr.src = SrcConvCount;
      end
      207: begin
        instr.dst = DstConvNext;
      end
      208: begin
        instr.alu = AluLoad;
        instr.src = SrcLargest;
      end
      209: begin
        instr.alu = AluMore;
        instr.src = SrcDivThreshold;
      end
      210: begin
        instr.alu = AluSetFlag;
        instr.cond = CondClamped;
      end
      211: begin
        instr.alu = AluLoad;
        instr.src = SrcDivRun;
        instr.cond = CondFlag;
      end
      212: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondNotFlag;
        instr.imm = -LoopImmWidth'(1);
      end
      213: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(255);
      end
      214: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(1);
      end
      215: begin
        instr.dst = DstDivRun;
      end
      216: begin
        instr.alu = AluLess;
        instr.src = SrcDivCount;
      end
      217: begin
        instr.dst = DstDivNext;
      end
      218: begin
        instr.next = NextLoop;
        instr.target = LoopPcWidth'(198);
      end
      219: begin
        instr.next = NextCommit;
      end
      // step: st = sat((n + d) >>> SHIFT, -L, L) - (c >>> LEAK_SHIFT), v = sat(c + st, lo, hi)
      220: begin
        instr.dither = 1'b1;
      end
      221: begin
        instr.alu = AluShift;
        instr.src = SrcLoopShift;
      end
      222: begin
        instr.alu = AluAdd;
        instr.cin = CinDither;
      end
      223: begin
        instr.alu = AluMore;
        instr.src = SrcLimit;
      end
      224: begin
        instr.alu = AluLoad;
        instr.src = SrcLimit;
        instr.cond = CondFlag;
      end
      225: begin
        instr.alu = AluLess;
        instr.src = SrcLimit;
        instr.neg = NegAlways;
      end
      226: begin
        instr.alu = AluLoad;
        instr.src = SrcLimit;
        instr.neg = NegAlways;
        instr.cond = CondFlag;
      end
      227: begin
        instr.dst = DstTmp;
        instr.coef = 1'b1;
      end
      228: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      229: begin
        instr.alu = AluShift;
        instr.src = SrcLeakShift;
      end
      230: begin
        instr.alu = AluLoad;
        instr.cond = CondNoLeak;
      end
      231: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegAlways;
      end
      232: begin
        instr.alu = AluAdd;
        instr.src = SrcTmp;
        instr.dst = DstTmp;
      end
      233: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      234: begin
        instr.alu = AluMore;
        instr.src = SrcLargest;
      end
      235: begin
        instr.cond = CondFlag;
        instr.dst = DstLargest;
        instr.coef = 1'b1;
      end
      236: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      237: begin
        instr.alu = AluAdd;
        instr.src = SrcTmp;
      end
      238: begin
        instr.alu = AluLess;
        instr.src = SrcRangeLow;
      end
      239: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeLow;
        instr.cond = CondFlag;
      end
      240: begin
        instr.alu = AluMore;
        instr.src = SrcRangeHigh;
      end
      241: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeHigh;
        instr.cond = CondFlag;
      end
      242: begin
        instr.alu = AluAdd;
        instr.src = SrcTotal;
        instr.dst = DstTotal;
        instr.write = 1'b1;
        instr.next = NextReturn;
      end
      // spread: q = |T| / n in b, rest in tmp
      243: begin
        instr.alu = AluLoad;
        instr.src = SrcFreeCount;
      end
      244: begin
        instr.alu = AluShiftWide;
        instr.src = SrcImm;
        instr.imm = -LoopImmWidth'(16);
      end
      245: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstRegE;
        instr.imm = LoopImmWidth'(1);
      end
      246: begin
        instr.alu = AluLoad;
        instr.src = SrcTotal;
      end
      247: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      248: begin
        instr.alu = AluShiftWide;
        instr.src = SrcImm;
        instr.imm = -LoopImmWidth'(1);
      end
      249: begin
        instr.alu = AluMore;
        instr.src = SrcRegE;
      end
      250: begin
        instr.alu = AluSub;
        instr.src = SrcRegE;
        instr.cond = CondFlag;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(248);
      end
      251: begin
        instr.dst = DstRegE;
      end
      252: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(16);
      end
      253: begin
        instr.alu = AluShiftWide;
        instr.src = SrcImm;
        instr.imm = -LoopImmWidth'(16);
      end
      254: begin
        instr.alu = AluSub;
        instr.src = SrcRegE;
      end
      255: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegAlways;
        instr.dst = DstRegB;
      end
      // v = sat(v - sign(T) (q + below), lo, hi)
      256: begin
        instr.act = ActFillStart;
      end
      257: begin
        instr.coef = 1'b1;
        instr.shadow = 1'b1;
      end
      258: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      259: begin
        instr.alu = AluSub;
        instr.src = SrcRegB;
        instr.neg = NegFill;
        instr.cin = CinFill;
      end
      260: begin
        instr.alu = AluLess;
        instr.src = SrcRangeLow;
      end
      261: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeLow;
        instr.cond = CondFlag;
      end
      262: begin
        instr.alu = AluMore;
        instr.src = SrcRangeHigh;
      end
      263: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeHigh;
        instr.cond = CondFlag;
      end
      264: begin
        instr.alu = AluAdd;
        instr.src = SrcTotal;
        instr.dst = DstTotal;
        instr.write = 1'b1;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(257);
      end
      265: begin
        instr.next = NextPass;
        instr.target = LoopPcWidth'(243);
      end
      // settle: v' = sat(v - R, lo, hi), R = R + v' - v
      266: begin
        instr.act = ActFillStart;
      end
      267: begin
        instr.alu = AluLoad;
        instr.src = SrcFillTotal;
        instr.dst = DstTotal;
      end
      268: begin
        instr.coef = 1'b1;
        instr.shadow = 1'b1;
      end
      269: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      270: begin
        instr.alu = AluSub;
        instr.src = SrcTotal;
        instr.dst = DstTmp;
      end
      271: begin
        instr.alu = AluLess;
        instr.src = SrcRangeLow;
      end
      272: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeLow;
        instr.cond = CondFlag;
      end
      273: begin
        instr.alu = AluMore;
        instr.src = SrcRangeHigh;
      end
      274: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeHigh;
        instr.cond = CondFlag;
      end
      275: begin
        instr.alu = AluSub;
        instr.src = SrcTmp;
        instr.dst = DstTotal;
        instr.write = 1'b1;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(268);
      end
      276: begin
        instr.act = ActFillEnd;
        instr.next = NextReturn;
      end
      // frozen loop: copy the active values
      277: begin
        instr.coef = 1'b1;
      end
      278: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
      end
      279: begin
        instr.write = 1'b1;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(277);
      end
      280: begin
        instr.next = NextReturn;
      end
      // pair statistic: q = 2 a dr - b dp - b dp'
      281: begin
        instr.ram = 1'b1;
      end
      282: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
        instr.ram = 1'b1;
      end
      283: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      284: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
        instr.dst = DstTmp;
        instr.ram = 1'b1;
      end
      285: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      286: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      287: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
        instr.dst = DstLaneSum;
        instr.ram = 1'b1;
        instr.ram_next = 1'b1;
      end
      288: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      289: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      290: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
      end
      291: begin
        instr.mul = 1'b1;
        instr.mul_b = 1'b1;
      end
      292: begin
        instr.mul = 1'b1;
        instr.mul_src = MulLaneSum;
      end
      293: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
        instr.neg = NegAlways;
        instr.mul = 1'b1;
        instr.mul_src = MulLaneSum;
      end
      294: begin
        instr.alu = AluAdd;
        instr.src = SrcProduct;
        instr.mul = 1'b1;
        instr.mul_src = MulTmp;
        instr.mul_b = 1'b1;
      end
      295: begin
        instr.alu = AluAdd;
        instr.src = SrcProduct;
      end
      296: begin
        instr.alu = AluSub;
        instr.src = SrcProduct;
      end
      297: begin
        instr.alu = AluShiftWide;
        instr.src = SrcRegD;
      end
      298: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      299: begin
        instr.alu = AluSatWide;
        instr.dst = DstRegE;
        instr.next = NextReturn;
      end
      default: ;
    endcase
  end

endmodule
