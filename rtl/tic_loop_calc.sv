// Loop engine datapath: wide accumulator, limb multiplies and normalisation
//
// The control in tic_loop issues one operation per cycle. ACC takes one add,
// a barrel shift or a product from the shared multiplier, Y and TMP hold the
// wide operands, and a multiply walks the limbs of its two operands, one
// 14 x 14 product per cycle, adding each product at its limb offset two
// cycles after it was issued. A new multiply may start in the cycle of the
// last product of the one before. Every sum is taken modulo 2^78, so partial
// sums of a multiply may wrap as long as the result fits.

module tic_loop_calc
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input loop_calc_op_t op,
    input logic [LoopShiftWidth-1:0] shift_amount,
    input logic [4:0] left_amount,

    // Operands
    input lane_stat_t ram_rdata,
    input logic [CoefWidth-1:0] coef,
    input logic [LaneSumWidth-1:0] lane_sum,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,
    input logic [CountWidth-1:0] word_count,
    input logic [23:0] power_floor,

    // Shared multiplier
    output logic mul_valid,
    output logic [MulWidth-1:0] mul_a,
    output logic [MulWidth-1:0] mul_b,
    input logic [ProductWidth-1:0] mul_product,

    output logic acc_negative,
    output logic hit,
    output logic [LoopShiftWidth-1:0] lead,
    output logic [LoopErrorWidth-1:0] error,
    output logic mac_issuing,
    output logic mac_last,
    output logic mac_pending
);

  localparam int unsigned XWidth = MantRWidth;
  localparam int unsigned MaxLimbShift = 4;
  localparam int signed ErrorMax = 2 ** (LoopErrorWidth - 1) - 1;
  localparam int signed ErrorMin = -(2 ** (LoopErrorWidth - 1));
  localparam int signed MantRMax = 2 ** (MantRWidth - 1) - 1;
  localparam int signed MantRMin = -(2 ** (MantRWidth - 1));

  typedef logic signed [LoopAccWidth-1:0] acc_t;

  typedef struct packed {
    logic valid;
    logic [2:0] limb_shift;
    logic subtract;
  } mac_tag_t;

  acc_t acc;
  logic signed [LoopYWidth-1:0] y;
  logic signed [LoopTmpWidth-1:0] tmp;
  logic [PowerTotalWidth-1:0] power_total;
  logic signed [PairTotalWidth-1:0] pair_total;
  logic signed [LaneTotalWidth-1:0] lane_total;
  logic [MantPWidth-1:0] mant_p;
  logic signed [MantRWidth-1:0] mant_r;

  acc_t source;
  acc_t scaled;
  acc_t operand;
  acc_t base;
  acc_t sum;
  logic carry;
  acc_t shifted;
  acc_t product;
  acc_t acc_next;

  logic shifted_fits;
  logic shifted_small;
  logic [LoopErrorWidth-1:0] left_error;
  logic [LoopErrorWidth-1:0] error_next;
  logic acc_fits_mant_r;

  // Multiply state
  logic issuing;
  logic limb_x;
  logic [1:0] limb_wide;
  loop_x_e job_x;
  logic job_x_two;
  loop_wide_e job_wide;
  logic [1:0] job_wide_last;
  logic job_subtract;
  logic signed [XWidth-1:0] x_value;
  logic signed [LoopYWidth-1:0] wide_value;
  logic wide_top;
  mac_tag_t tag_issue;
  mac_tag_t tag_mid;
  mac_tag_t tag_add;

  // Operand select, sign- or zero-extended to the accumulator
  always_comb begin
    case (op.src)
      SrcZero: source = '0;
      SrcTmp: source = acc_t'(tmp);
      SrcY: source = acc_t'(y);
      SrcAcc: source = acc;
      SrcPowerTotal: source = acc_t'(power_total);
      SrcPairTotal: source = acc_t'(pair_total);
      SrcLaneTotal: source = acc_t'(lane_total);
      SrcRamPower: source = acc_t'(ram_rdata.power);
      SrcRamPair: source = acc_t'(signed'(ram_rdata.pair));
      SrcLaneSum: source = acc_t'(signed'(lane_sum));
      SrcConcSum: source = acc_t'(signed'(conc_sum));
      SrcConcSquare: source = acc_t'(conc_square[ConcSquareWidth-1:ConcMomentShift]);
      SrcMantP: source = acc_t'(mant_p);
      SrcMantR: source = acc_t'(mant_r);
      SrcFloor: source = acc_t'(power_floor);
      default: source = '0;
    endcase
  end

  always_comb begin
    case (op.scale)
      Scale1: scaled = source;
      Scale2: scaled = source <<< 1;
      Scale16: scaled = source <<< 4;
      Scale32: scaled = source <<< 5;
    endcase
  end

  // Product at its limb offset
  always_comb begin
    product = acc_t'(signed'(mul_product));
    case (tag_add.limb_shift)
      3'd0: product = product;
      3'd1: product = product <<< LimbWidth;
      3'd2: product = product <<< (2 * LimbWidth);
      3'd3: product = product <<< (3 * LimbWidth);
      default: product = product <<< (MaxLimbShift * LimbWidth);
    endcase
  end

  // One adder serves loads, adds, magnitude tests and products
  always_comb begin
    base  = acc;
    carry = 1'b0;
    if (tag_add.valid) begin
      operand = tag_add.subtract ? ~product : product;
      carry   = tag_add.subtract;
    end else if (op.acc_op == AccMagnitude) begin
      operand = acc[LoopAccWidth-1] ? scaled : ~scaled;
    end else begin
      operand = op.negate ? ~scaled : scaled;
      carry   = op.negate;
      if (op.acc_op == AccLoad) base = '0;
    end
    sum = base + operand + acc_t'(carry);
  end

  assign shifted = acc >>> shift_amount;

  always_comb begin
    acc_next = acc;
    if (tag_add.valid) begin
      acc_next = sum;
    end else begin
      case (op.acc_op)
        AccLoad, AccAdd, AccMagnitude: acc_next = sum;
        AccShift: acc_next = shifted;
        default: acc_next = acc;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    acc <= acc_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hit <= 1'b0;
    else if (op.acc_op == AccMagnitude && !tag_add.valid) begin
      hit <= acc[LoopAccWidth-1] ? sum[LoopAccWidth-1] : !sum[LoopAccWidth-1];
    end
  end

  assign acc_negative = acc[LoopAccWidth-1];

  // Wide operands and totals
  always_ff @(posedge clk) begin
    case (op.y_op)
      YHold: y <= y;
      YClear: y <= '0;
      YLoadAcc: y <= acc[LoopYWidth-1:0];
      YLoadPower: y <= LoopYWidth'(ram_rdata.power);
      YLoadPair: y <= LoopYWidth'(signed'(ram_rdata.pair));
      YAddPower: y <= y + LoopYWidth'(ram_rdata.power);
      YAddPair: y <= y + LoopYWidth'(signed'(ram_rdata.pair));
      YLoadCoef: y <= LoopYWidth'(signed'(coef));
      default: y <= y;
    endcase

    case (op.tmp_op)
      TmpLoadAcc: tmp <= acc[LoopTmpWidth-1:0];
      TmpLoadPair: tmp <= LoopTmpWidth'(signed'(ram_rdata.pair));
      default: tmp <= tmp;
    endcase

    if (op.load_power_total) power_total <= acc[PowerTotalWidth-1:0];
    if (op.load_pair_total) pair_total <= y[PairTotalWidth-1:0];
    if (op.load_lane_total) lane_total <= acc[LaneTotalWidth-1:0];
    if (op.load_mant_p) mant_p <= acc[MantPWidth-1:0];
    if (op.load_mant_r) begin
      if (acc_fits_mant_r) mant_r <= acc[MantRWidth-1:0];
      else mant_r <= acc_negative ? MantRWidth'(MantRMin) : MantRWidth'(MantRMax);
    end
  end

  assign acc_fits_mant_r = acc[LoopAccWidth-1:MantRWidth-1] == '0 ||
      acc[LoopAccWidth-1:MantRWidth-1] == '1;

  // Leading one of a positive accumulator
  always_comb begin
    lead = '0;
    for (int b = 0; b < LoopAccWidth; b++) begin
      if (acc[b]) lead = LoopShiftWidth'(b);
    end
  end

  // Normalisation to n', registered by the step pipeline. A right shift
  // keeps bits shift_amount and up. A left shift by k arrives with
  // shift_amount = 23 - k, so the value fits exactly when nothing is left
  // above bit 23 - k.
  assign shifted_fits = shifted[LoopAccWidth-1:LoopErrorWidth-1] == '0 ||
      shifted[LoopAccWidth-1:LoopErrorWidth-1] == '1;
  assign shifted_small = shifted == '0 || shifted == '1;
  assign left_error = acc[LoopErrorWidth-1:0] << left_amount;

  always_comb begin
    if (left_amount == '0) begin
      if (shifted_fits) error_next = shifted[LoopErrorWidth-1:0];
      else error_next = acc_negative ? LoopErrorWidth'(ErrorMin) : LoopErrorWidth'(ErrorMax);
    end else begin
      if (shifted_small) error_next = left_error;
      else error_next = acc_negative ? LoopErrorWidth'(ErrorMin) : LoopErrorWidth'(ErrorMax);
    end
  end

  assign error = error_next;

  // Multiply: limbs of the small operand times limbs of the wide one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      limb_x <= 1'b0;
      limb_wide <= '0;
      job_x <= XMantP;
      job_x_two <= 1'b0;
      job_wide <= WideY;
      job_wide_last <= '0;
      job_subtract <= 1'b0;
    end else if (op.mac_start) begin
      issuing <= 1'b1;
      limb_x <= 1'b0;
      limb_wide <= '0;
      job_x <= op.mac_x;
      job_x_two <= op.mac_x_two;
      job_wide <= op.mac_wide;
      job_wide_last <= op.mac_wide_limbs;
      job_subtract <= op.mac_subtract;
    end else if (issuing) begin
      if (limb_wide == job_wide_last) begin
        limb_wide <= '0;
        limb_x <= 1'b1;
        if (limb_x || !job_x_two) issuing <= 1'b0;
      end else begin
        limb_wide <= limb_wide + 1'b1;
      end
    end
  end

  always_comb begin
    case (job_x)
      XMantP: x_value = XWidth'(mant_p);
      XMantPTwice: x_value = XWidth'({mant_p, 1'b0});
      XMantR: x_value = mant_r;
      XCount: x_value = XWidth'(word_count);
      XYLow: x_value = y[XWidth-1:0];
      default: x_value = '0;
    endcase

    case (job_wide)
      WideTmp: wide_value = LoopYWidth'(tmp);
      WideLimit: wide_value = LoopYWidth'(OffsetTestLimit);
      default: wide_value = y;
    endcase
  end

  // The top limb of each operand is signed and one bit wider
  assign wide_top = limb_wide == job_wide_last;

  always_comb begin
    if (job_x_two && !limb_x) mul_a = {1'b0, x_value[LimbWidth-1:0]};
    else if (job_x_two) mul_a = x_value[LimbWidth+:MulWidth];
    else mul_a = x_value[MulWidth-1:0];

    if (wide_top) mul_b = wide_value[LimbWidth*limb_wide+:MulWidth];
    else mul_b = {1'b0, wide_value[LimbWidth*limb_wide+:LimbWidth]};
  end

  assign mul_valid = issuing;

  assign tag_issue = '{
          valid: issuing,
          limb_shift: {1'b0, limb_wide} + {2'b0, limb_x},
          subtract: job_subtract
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_mid <= '0;
      tag_add <= '0;
    end else begin
      tag_mid <= tag_issue;
      tag_add <= tag_mid;
    end
  end

  // BQ enters the tests only as BQ >> 10
  logic unused_square;
  assign unused_square = ^conc_square[ConcMomentShift-1:0];

  assign mac_issuing = issuing;
  assign mac_last = issuing && wide_top && (limb_x || !job_x_two);
  // No product left after this cycle's add, so ACC is final next cycle
  assign mac_pending = issuing || tag_mid.valid;

endmodule
