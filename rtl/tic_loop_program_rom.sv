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
      // update tests
      14: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotTests);
      end
      // clipping: CL > (2^W >> CLIP_SHIFT)
      15: begin
        instr.alu = AluLoad;
        instr.src = SrcClipLimit;
      end
      16: begin
        instr.alu = AluLess;
        instr.src = SrcClip;
        instr.test = TestClip;
      end
      // low power: SP < sh(POWER_FLOOR, e - W - 4)
      17: begin
        instr.alu = AluLoad;
        instr.src = SrcClassP;
      end
      18: begin
        instr.alu = AluSub;
        instr.src = SrcLogWindows;
      end
      19: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(4);
      end
      20: begin
        instr.alu = AluLoad;
        instr.src = SrcFloor;
      end
      21: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      22: begin
        instr.alu = AluSat;
      end
      23: begin
        instr.alu = AluMore;
        instr.src = SrcPowerSum;
        instr.test = TestPower;
      end
      // offset test: mo in b, cm in a, 20 cm in d, kc - 1 - f in tmp
      24: begin
        instr.alu = AluLoad;
      end
      25: begin
        instr.alu = AluAdd;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(25);
      end
      26: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegB;
        instr.imm = LoopImmWidth'(4);
      end
      27: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      28: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      29: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(7);
      end
      30: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      31: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
        instr.dst = DstRegA;
      end
      32: begin
        instr.mul = 1'b1;
        instr.mul_src = MulImm;
        instr.imm = LoopImmWidth'(20);
      end
      33: ;
      34: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
        instr.dst = DstRegD;
      end
      35: begin
        instr.alu = AluLoad;
        instr.src = SrcTmp;
      end
      36: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(6);
      end
      37: begin
        instr.alu = AluSub;
        instr.src = SrcClassM;
        instr.dst = DstTmp;
      end
      38: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
      end
      39: begin
        instr.alu = AluSub;
        instr.src = SrcRegB;
      end
      40: begin
        instr.mul = 1'b1;
      end
      41: ;
      42: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
      end
      43: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegE;
        instr.imm = LoopImmWidth'(7);
      end
      44: begin
        instr.alu = AluLoad;
        instr.src = SrcMantM16;
      end
      45: begin
        instr.alu = AluSub;
        instr.src = SrcLaneSum;
      end
      46: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      47: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      48: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      49: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestOffset;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(38);
      end
      // concentration test: h in e, bq then V in f
      50: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSquare;
      end
      51: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      52: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(18);
      end
      53: begin
        instr.alu = AluLess;
      end
      54: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      55: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      56: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      57: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstRegE;
        instr.imm = -LoopImmWidth'(1);
      end
      58: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSquare;
      end
      59: begin
        instr.alu = AluShift;
        instr.src = SrcRegE;
        instr.dst = DstRegF;
      end
      60: begin
        instr.alu = AluLoad;
        instr.src = SrcRegE;
      end
      61: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.dst = DstTmp;
        instr.imm = LoopImmWidth'(1);
      end
      62: begin
        instr.alu = AluLoad;
        instr.src = SrcConcSum;
      end
      63: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
        instr.dst = DstRegA;
      end
      64: begin
        instr.mul = 1'b1;
      end
      65: begin
        instr.alu = AluLoad;
        instr.src = SrcRegF;
      end
      66: begin
        instr.alu = AluSub;
        instr.src = SrcProduct;
        instr.dst = DstRegF;
      end
      67: begin
        instr.alu = AluLoad;
        instr.src = SrcLogWindows;
      end
      68: begin
        instr.alu = AluAdd;
        instr.src = SrcConcShift;
      end
      69: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      70: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(2);
      end
      71: begin
        instr.alu = AluSub;
        instr.src = SrcClassP;
        instr.dst = DstTmp;
      end
      72: begin
        instr.ram = 1'b1;
      end
      73: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP;
        instr.ram = 1'b1;
      end
      74: begin
        instr.alu = AluSub;
        instr.src = SrcMantR;
        instr.ram = 1'b1;
      end
      75: begin
        instr.alu = AluSub;
        instr.src = SrcMantR;
        instr.ram = 1'b1;
        instr.ram_next = 1'b1;
      end
      76: begin
        instr.alu = AluAdd;
        instr.src = SrcMantP;
      end
      77: begin
        instr.alu = AluShift;
        instr.src = SrcTmp;
      end
      78: begin
        instr.alu = AluLess;
        instr.src = SrcRegF;
        instr.cond = CondConcComplete;
        instr.test = TestConc;
      end
      // spread: |Dp[l]| or |Dr[l]| > SP >> SPREAD_SHIFT
      79: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      80: begin
        instr.alu = AluShift;
        instr.src = SrcSpreadShift;
        instr.dst = DstRegD;
      end
      81: begin
        instr.ram = 1'b1;
      end
      82: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      83: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      84: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      85: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestSpread;
        instr.ram = 1'b1;
      end
      86: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      87: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      88: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      89: begin
        instr.alu = AluMore;
        instr.src = SrcRegD;
        instr.test = TestSpread;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(81);
      end
      // near fs/2 and near DC
      90: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      91: begin
        instr.alu = AluAdd;
        instr.src = SrcPairSum;
      end
      92: begin
        instr.alu = AluShift;
        instr.src = SrcNyquistShift;
        instr.neg = NegAlways;
      end
      93: begin
        instr.alu = AluLess;
        instr.src = SrcPowerSum;
        instr.test = TestNyquist;
      end
      94: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      95: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      96: begin
        instr.alu = AluShift;
        instr.src = SrcDcShift;
        instr.neg = NegAlways;
      end
      97: begin
        instr.alu = AluLess;
        instr.src = SrcPowerSum;
        instr.test = TestDc;
      end
      98: begin
        instr.act = ActDecide;
      end
      // offset loop
      99: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotOffset);
      end
      100: begin
        instr.act = ActSetLoop;
      end
      101: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(112);
      end
      102: begin
        instr.alu = AluLoad;
        instr.src = SrcCount;
      end
      103: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      104: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      105: begin
        instr.alu = AluSub;
        instr.src = SrcClassM;
        instr.dst = DstRegD;
      end
      106: begin
        instr.alu = AluLoad;
        instr.src = SrcMantM16;
      end
      107: begin
        instr.alu = AluSub;
        instr.src = SrcLaneSum;
      end
      108: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(217);
      end
      109: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(106);
      end
      110: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(240);
      end
      111: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(113);
      end
      112: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(252);
      end
      // gain loop
      113: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotGain);
      end
      114: begin
        instr.act = ActSetLoop;
        instr.imm = LoopImmWidth'(1);
      end
      115: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(125);
      end
      116: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      117: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      118: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstRegD;
        instr.imm = LoopImmWidth'(15);
      end
      119: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
        instr.ram = 1'b1;
      end
      120: begin
        instr.alu = AluSub;
        instr.src = SrcMantP16;
      end
      121: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(217);
      end
      122: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(119);
      end
      123: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(240);
      end
      124: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(126);
      end
      125: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(252);
      end
      // skew loop
      126: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotSkew);
      end
      127: begin
        instr.act = ActSetLoop;
        instr.imm = LoopImmWidth'(2);
      end
      128: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(192);
      end
      // k = max(0, bits(SP) - 13), a = SP >> k, b = sat(SR >>> k, -2^13, 2^13 - 1)
      129: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      130: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      131: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(13);
      end
      132: begin
        instr.alu = AluLess;
      end
      133: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      134: begin
        instr.dst = DstRegD;
      end
      135: begin
        instr.alu = AluLoad;
        instr.src = SrcPowerSum;
      end
      136: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
        instr.dst = DstRegA;
      end
      137: begin
        instr.alu = AluLoad;
        instr.src = SrcPairSum;
      end
      138: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
      end
      139: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = -LoopImmWidth'(8192);
      end
      140: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = -LoopImmWidth'(8192);
      end
      141: begin
        instr.alu = AluMore;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(8191);
      end
      142: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(8191);
      end
      143: begin
        instr.dst = DstRegB;
      end
      // deviation shift d from the leading ones of Dp and Dr
      144: begin
        instr.alu = AluLoad;
        instr.dst = DstTmp;
      end
      145: begin
        instr.ram = 1'b1;
      end
      146: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      147: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      148: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      149: begin
        instr.alu = AluMore;
        instr.src = SrcTmp;
      end
      150: begin
        instr.cond = CondFlag;
        instr.dst = DstTmp;
        instr.ram = 1'b1;
      end
      151: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      152: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      153: begin
        instr.alu = AluLoad;
        instr.src = SrcBits;
      end
      154: begin
        instr.alu = AluMore;
        instr.src = SrcTmp;
      end
      155: begin
        instr.cond = CondFlag;
        instr.dst = DstTmp;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(145);
      end
      156: begin
        instr.alu = AluLoad;
        instr.src = SrcTmp;
      end
      157: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(13);
      end
      158: begin
        instr.alu = AluLess;
      end
      159: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      160: begin
        instr.dst = DstRegC;
      end
      // N = a ((max(0, a - b)) >> 1), sq - 4 = lead(N) + k - d - 19
      161: begin
        instr.alu = AluLoad;
        instr.src = SrcRegA;
      end
      162: begin
        instr.alu = AluSub;
        instr.src = SrcRegB;
      end
      163: begin
        instr.alu = AluLess;
      end
      164: begin
        instr.alu = AluLoad;
        instr.cond = CondFlag;
      end
      165: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(1);
      end
      166: begin
        instr.mul = 1'b1;
      end
      167: ;
      168: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
      end
      169: begin
        instr.alu = AluLoad;
        instr.src = SrcLead;
      end
      170: begin
        instr.alu = AluAdd;
        instr.src = SrcRegD;
      end
      171: begin
        instr.alu = AluSub;
        instr.src = SrcRegC;
      end
      172: begin
        instr.alu = AluSub;
        instr.src = SrcImm;
        instr.dst = DstRegD;
        instr.imm = LoopImmWidth'(19);
      end
      // first pass: pm
      173: begin
        instr.alu = AluLoad;
        instr.dst = DstRegE;
      end
      174: begin
        instr.alu = AluLoad;
        instr.dst = DstRegF;
      end
      175: begin
        instr.cond = CondLastLane;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(180);
      end
      176: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(255);
      end
      177: begin
        instr.alu = AluLoad;
        instr.src = SrcRegE;
      end
      178: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(4);
      end
      179: begin
        instr.alu = AluAdd;
        instr.src = SrcRegF;
        instr.dst = DstRegF;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(175);
      end
      180: begin
        instr.act = ActLaneZero;
      end
      // second pass: n = sat20(pm - p) >>> 4
      181: begin
        instr.alu = AluLoad;
        instr.dst = DstRegE;
      end
      182: begin
        instr.alu = AluLoad;
        instr.src = SrcRegF;
      end
      183: begin
        instr.alu = AluSub;
        instr.src = SrcRegE;
      end
      184: begin
        instr.alu = AluSat;
      end
      185: begin
        instr.alu = AluShift;
        instr.src = SrcImm;
        instr.next = NextCall;
        instr.target = LoopPcWidth'(217);
        instr.imm = LoopImmWidth'(4);
      end
      186: begin
        instr.cond = CondLastLane;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(189);
      end
      187: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(255);
      end
      188: begin
        instr.next = NextLane;
        instr.target = LoopPcWidth'(182);
      end
      189: begin
        instr.act = ActLaneZero;
      end
      190: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(240);
      end
      191: begin
        instr.next = NextJump;
        instr.target = LoopPcWidth'(193);
      end
      192: begin
        instr.next = NextCall;
        instr.target = LoopPcWidth'(252);
      end
      // monitors
      193: begin
        instr.next = NextWait;
        instr.imm = LoopImmWidth'(SlotMonitor);
      end
      194: begin
        instr.act = ActSetLoop;
      end
      195: begin
        instr.cond = CondFrozen;
        instr.next = NextBranch;
        instr.target = LoopPcWidth'(215);
      end
      196: begin
        instr.alu = AluLoad;
        instr.src = SrcLargest;
      end
      197: begin
        instr.alu = AluLess;
        instr.src = SrcConvThreshold;
      end
      198: begin
        instr.alu = AluLoad;
        instr.src = SrcConvRun;
        instr.cond = CondFlag;
      end
      199: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondNotFlag;
        instr.imm = -LoopImmWidth'(1);
      end
      200: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(255);
      end
      201: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(1);
      end
      202: begin
        instr.dst = DstConvRun;
      end
      203: begin
        instr.alu = AluLess;
        instr.src = SrcConvCount;
      end
      204: begin
        instr.dst = DstConvNext;
      end
      205: begin
        instr.alu = AluLoad;
        instr.src = SrcLargest;
      end
      206: begin
        instr.alu = AluMore;
        instr.src = SrcDivThreshold;
      end
      207: begin
        instr.alu = AluSetFlag;
        instr.cond = CondClamped;
      end
      208: begin
        instr.alu = AluLoad;
        instr.src = SrcDivRun;
        instr.cond = CondFlag;
      end
      209: begin
        instr.alu = AluLoad;
        instr.src = SrcImm;
        instr.cond = CondNotFlag;
        instr.imm = -LoopImmWidth'(1);
      end
      210: begin
        instr.alu = AluLess;
        instr.src = SrcImm;
        instr.imm = LoopImmWidth'(255);
      end
      211: begin
        instr.alu = AluAdd;
        instr.src = SrcImm;
        instr.cond = CondFlag;
        instr.imm = LoopImmWidth'(1);
      end
      212: begin
        instr.dst = DstDivRun;
      end
      213: begin
        instr.alu = AluLess;
        instr.src = SrcDivCount;
      end
      214: begin
        instr.dst = DstDivNext;
      end
      215: begin
        instr.next = NextLoop;
        instr.target = LoopPcWidth'(195);
      end
      216: begin
        instr.next = NextCommit;
      end
      // step: st = sat((n + d) >>> SHIFT, -L, L) - (c >>> LEAK_SHIFT), v = sat(c + st, lo, hi)
      217: begin
        instr.dither = 1'b1;
      end
      218: begin
        instr.alu = AluShift;
        instr.src = SrcLoopShift;
      end
      219: begin
        instr.alu = AluAdd;
        instr.cin = CinDither;
      end
      220: begin
        instr.alu = AluMore;
        instr.src = SrcLimit;
      end
      221: begin
        instr.alu = AluLoad;
        instr.src = SrcLimit;
        instr.cond = CondFlag;
      end
      222: begin
        instr.alu = AluLess;
        instr.src = SrcLimit;
        instr.neg = NegAlways;
      end
      223: begin
        instr.alu = AluLoad;
        instr.src = SrcLimit;
        instr.neg = NegAlways;
        instr.cond = CondFlag;
      end
      224: begin
        instr.dst = DstTmp;
      end
      225: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
      end
      226: begin
        instr.alu = AluShift;
        instr.src = SrcLeakShift;
      end
      227: begin
        instr.alu = AluLoad;
        instr.cond = CondNoLeak;
      end
      228: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegAlways;
      end
      229: begin
        instr.alu = AluAdd;
        instr.src = SrcTmp;
        instr.dst = DstTmp;
      end
      230: begin
        instr.alu = AluLoad;
        instr.src = SrcAcc;
        instr.neg = NegIfNegative;
      end
      231: begin
        instr.alu = AluMore;
        instr.src = SrcLargest;
      end
      232: begin
        instr.cond = CondFlag;
        instr.dst = DstLargest;
      end
      233: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
      end
      234: begin
        instr.alu = AluAdd;
        instr.src = SrcTmp;
      end
      235: begin
        instr.alu = AluLess;
        instr.src = SrcRangeLow;
      end
      236: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeLow;
        instr.cond = CondFlag;
      end
      237: begin
        instr.alu = AluMore;
        instr.src = SrcRangeHigh;
      end
      238: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeHigh;
        instr.cond = CondFlag;
      end
      239: begin
        instr.alu = AluAdd;
        instr.src = SrcTotal;
        instr.dst = DstTotal;
        instr.write = 1'b1;
        instr.next = NextReturn;
      end
      // zero-sum fill: v = sat(v - m - below, lo, hi)
      240: begin
        instr.act = ActFillStart;
      end
      241: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
        instr.shadow = 1'b1;
      end
      242: begin
        instr.alu = AluSub;
        instr.src = SrcFillMean;
        instr.cin = CinFill;
      end
      243: begin
        instr.alu = AluLess;
        instr.src = SrcRangeLow;
      end
      244: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeLow;
        instr.cond = CondFlag;
      end
      245: begin
        instr.alu = AluMore;
        instr.src = SrcRangeHigh;
      end
      246: begin
        instr.alu = AluLoad;
        instr.src = SrcRangeHigh;
        instr.cond = CondFlag;
      end
      247: begin
        instr.alu = AluMore;
        instr.src = SrcRangeLow;
        instr.write = 1'b1;
      end
      248: begin
        instr.alu = AluLess;
        instr.src = SrcRangeHigh;
        instr.act = ActMarkClamped;
      end
      249: begin
        instr.alu = AluAdd;
        instr.src = SrcTotal;
        instr.dst = DstTotal;
        instr.act = ActMarkClamped;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(241);
      end
      250: begin
        instr.next = NextPass;
        instr.target = LoopPcWidth'(240);
      end
      251: begin
        instr.next = NextReturn;
      end
      // frozen loop: copy the active values
      252: begin
        instr.alu = AluLoad;
        instr.src = SrcCoef;
        instr.coef = 1'b1;
      end
      253: begin
        instr.write = 1'b1;
        instr.next = NextLane;
        instr.target = LoopPcWidth'(252);
      end
      254: begin
        instr.next = NextReturn;
      end
      // pair statistic: q = 2 a dr - b dp - b dp'
      255: begin
        instr.ram = 1'b1;
      end
      256: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
        instr.ram = 1'b1;
      end
      257: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      258: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
        instr.dst = DstTmp;
        instr.ram = 1'b1;
      end
      259: begin
        instr.alu = AluLoad;
        instr.src = SrcMantR16;
      end
      260: begin
        instr.alu = AluSub;
        instr.src = SrcPairSum;
      end
      261: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
        instr.dst = DstLaneSum;
        instr.ram = 1'b1;
        instr.ram_next = 1'b1;
      end
      262: begin
        instr.alu = AluLoad;
        instr.src = SrcMantP16;
      end
      263: begin
        instr.alu = AluSub;
        instr.src = SrcPowerSum;
      end
      264: begin
        instr.alu = AluShift;
        instr.src = SrcRegC;
      end
      265: begin
        instr.mul = 1'b1;
        instr.mul_b = 1'b1;
      end
      266: begin
        instr.mul = 1'b1;
        instr.mul_src = MulLaneSum;
      end
      267: begin
        instr.alu = AluLoad;
        instr.src = SrcProduct;
        instr.neg = NegAlways;
        instr.mul = 1'b1;
        instr.mul_src = MulLaneSum;
      end
      268: begin
        instr.alu = AluAdd;
        instr.src = SrcProduct;
        instr.mul = 1'b1;
        instr.mul_src = MulTmp;
        instr.mul_b = 1'b1;
      end
      269: begin
        instr.alu = AluAdd;
        instr.src = SrcProduct;
      end
      270: begin
        instr.alu = AluSub;
        instr.src = SrcProduct;
      end
      271: begin
        instr.alu = AluShift;
        instr.src = SrcRegD;
      end
      272: begin
        instr.alu = AluAdd;
        instr.src = SrcRegE;
      end
      273: begin
        instr.alu = AluSat;
        instr.dst = DstRegE;
        instr.next = NextReturn;
      end
      default: ;
    endcase
  end

endmodule
