// Loop engine ALU: accumulator, flag, shifter and the word registers
//
// One adder serves every add, subtract and compare of an update. The
// operand comes from the source multiplexer of tic_loop, and the result
// goes back to the accumulator and, when the instruction names one, to a
// word register. A shift moves the accumulator by the operand in one cycle:
// right arithmetically, or left with saturation to 20 bits (40 bits for the
// skew loop's prefix sums). A right shift also leaves the sixteen bits
// shifted out, whose carry with the dither is the rounding of a loop step.

module tic_loop_alu
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic go,
    input loop_alu_e alu,
    input loop_neg_e neg,
    input loop_cin_e cin,
    input loop_dst_e dst,
    input logic [LoopAccWidth-1:0] operand,
    input logic [6:0] shift_operand,
    input logic [DitherWidth-1:0] dither,
    input logic fill_below,
    input logic fill_negative,

    output logic [LoopAccWidth-1:0] acc,
    output logic [LoopAccWidth-1:0] result,
    output logic flag,
    output logic [LoopBitsWidth-1:0] bits,
    output logic [LoopBitsWidth-1:0] lead,

    output logic [LoopWordWidth-1:0] tmp,
    output logic [LoopWordWidth-1:0] reg_a,
    output logic [LoopWordWidth-1:0] reg_b,
    output logic [LoopWordWidth-1:0] reg_c,
    output logic [LoopWordWidth-1:0] reg_d,
    output logic [LoopChainWidth-1:0] reg_e,
    output logic [LoopChainWidth-1:0] reg_f,
    output logic [LoopWordWidth-1:0] power_total,
    output logic [LoopWordWidth-1:0] pair_total,
    output logic [LoopWordWidth-1:0] lane_total,
    output logic compare
);

  localparam int unsigned AddWidth = LoopAccWidth + 1;
  localparam int unsigned LowWidth = 16;
  localparam int unsigned FracWidth = DitherWidth;
  localparam int unsigned FunnelWidth = LoopAccWidth + FracWidth;
  localparam int unsigned LeftWidth = 2 * LoopWordWidth;
  localparam int signed WordMax = 2 ** (LoopWordWidth - 1) - 1;
  localparam int signed WordMin = -(2 ** (LoopWordWidth - 1));
  localparam logic [LoopChainWidth-1:0] ChainMax = {1'b0, {(LoopChainWidth - 1) {1'b1}}};
  localparam logic [LoopChainWidth-1:0] ChainMin = {1'b1, {(LoopChainWidth - 1) {1'b0}}};

  logic negate;
  logic invert;
  logic carry_in;
  logic [AddWidth-1:0] add_a;
  logic [AddWidth-1:0] add_b;
  logic [AddWidth-1:0] sum;
  logic sum_carry;
  logic negative;
  logic zero;

  logic signed [6:0] amount;
  logic [FunnelWidth-1:0] funnel;
  logic [LoopAccWidth-1:0] shifted;
  logic [LoopWordWidth-1:0] saturated;
  logic [LeftWidth-1:0] left;
  logic dither_carry;
  logic round_carry;
  logic [6:0] left_amount;
  logic [LoopAccWidth-1:0] chain_left;
  logic chain_over;
  logic [LoopAccWidth-1:0] shifted_wide;
  logic word_fits;
  logic chain_fits;
  logic [LoopChainWidth-1:0] chain_saturated;

  // Adder: a + (b ^ invert) + carry_in. NegIfNegative only ever comes with
  // the accumulator as operand, so the sign is taken from acc, which keeps
  // the operand select out of the invert fan-out.
  assign negate = neg == NegAlways || (neg == NegIfNegative && acc[LoopAccWidth-1]) ||
      (neg == NegFill && fill_negative);

  always_comb begin
    invert = negate;
    if (alu == AluSub || alu == AluLess || alu == AluMore) invert = !negate;
    carry_in = invert;
    if (cin == CinDither) carry_in = round_carry;
    else if (cin == CinFill) carry_in = invert ^ fill_below;
  end

  assign add_a = alu == AluLoad ? '0 : {acc[LoopAccWidth-1], acc};
  assign add_b = {operand[LoopAccWidth-1], operand} ^ {AddWidth{invert}};

  // Carry select in three sections: the middle one is formed for both
  // carries of the low one, the high one for both carries of the middle
  localparam int unsigned MidWidth = 14;
  localparam int unsigned HighLow = LowWidth + MidWidth;
  localparam int unsigned HighWidth = AddWidth - HighLow;

  logic low_carry;
  logic [MidWidth-1:0] mid_zero;
  logic [MidWidth-1:0] mid_one;
  logic [1:0] mid_carry;
  logic [HighWidth-1:0] high_zero;
  logic [HighWidth-1:0] high_one;
  logic [1:0] high_carry;
  logic mid_out;

  tic_ripple_add #(
      .Width(LowWidth)
  ) u_add_low (
      .a(add_a[LowWidth-1:0]),
      .b(add_b[LowWidth-1:0]),
      .carry_in(carry_in),
      .sum(sum[LowWidth-1:0]),
      .carry_out(low_carry)
  );

  tic_ripple_add #(
      .Width(MidWidth)
  ) u_add_mid_zero (
      .a(add_a[HighLow-1:LowWidth]),
      .b(add_b[HighLow-1:LowWidth]),
      .carry_in(1'b0),
      .sum(mid_zero),
      .carry_out(mid_carry[0])
  );

  tic_ripple_add #(
      .Width(MidWidth)
  ) u_add_mid_one (
      .a(add_a[HighLow-1:LowWidth]),
      .b(add_b[HighLow-1:LowWidth]),
      .carry_in(1'b1),
      .sum(mid_one),
      .carry_out(mid_carry[1])
  );

  tic_ripple_add #(
      .Width(HighWidth)
  ) u_add_high_zero (
      .a(add_a[AddWidth-1:HighLow]),
      .b(add_b[AddWidth-1:HighLow]),
      .carry_in(1'b0),
      .sum(high_zero),
      .carry_out(high_carry[0])
  );

  tic_ripple_add #(
      .Width(HighWidth)
  ) u_add_high_one (
      .a(add_a[AddWidth-1:HighLow]),
      .b(add_b[AddWidth-1:HighLow]),
      .carry_in(1'b1),
      .sum(high_one),
      .carry_out(high_carry[1])
  );

  assign sum[HighLow-1:LowWidth] = low_carry ? mid_one : mid_zero;
  assign mid_out = low_carry ? mid_carry[1] : mid_carry[0];
  assign sum[AddWidth-1:HighLow] = mid_out ? high_one : high_zero;
  assign sum_carry = mid_out ? high_carry[1] : high_carry[0];

  assign negative = sum[AddWidth-1];
  assign zero = sum == '0;
  assign compare = alu == AluLess ? negative : !negative && !zero;

  // Shifter. The amount is the operand after negation, selected apart from
  // the operand so that the shifter's load stays off the adder's inputs.
  assign amount = negate ? -signed'(shift_operand) : signed'(shift_operand);

  // Saturation of acc to a word and to a chain word
  assign word_fits = acc[LoopAccWidth-1:LoopWordWidth-1] == '0 ||
      acc[LoopAccWidth-1:LoopWordWidth-1] == '1;
  assign saturated = word_fits ? acc[LoopWordWidth-1:0] :
      acc[LoopAccWidth-1] ? LoopWordWidth'(WordMin) : LoopWordWidth'(WordMax);
  assign chain_fits = acc[LoopAccWidth-1:LoopChainWidth-1] == '0 ||
      acc[LoopAccWidth-1:LoopChainWidth-1] == '1;
  assign chain_saturated = chain_fits ? acc[LoopChainWidth-1:0] :
      acc[LoopAccWidth-1] ? ChainMin : ChainMax;

  always_comb begin
    funnel = signed'({acc, FracWidth'(0)}) >>> amount[5:0];
    left = LeftWidth'(signed'(saturated)) << 5'(-amount);
    shifted = funnel[FunnelWidth-1:FracWidth];
    if (amount < 0) begin
      if (amount < -7'(LoopWordWidth - 1)) begin
        shifted = saturated == '0 ? '0 : LoopAccWidth'(signed'(saturated[LoopWordWidth-1] ?
            LoopWordWidth'(WordMin) : LoopWordWidth'(WordMax)));
      end else if (left[LeftWidth-1:LoopWordWidth-1] == '0 ||
          left[LeftWidth-1:LoopWordWidth-1] == '1) begin
        shifted = LoopAccWidth'(signed'(left[LoopWordWidth-1:0]));
      end else begin
        shifted = LoopAccWidth'(signed'(left[LeftWidth-1] ? LoopWordWidth'(WordMin) :
            LoopWordWidth'(WordMax)));
      end
    end
  end

  // Left shift of a prefix sum term. The result saturates exactly when the
  // magnitude's bits plus the amount pass 39, so no double-width shifter is
  // needed. The program shifts only q, which keeps acc below 2^29.
  assign left_amount = -amount;
  assign chain_left = acc << left_amount[5:0];
  assign chain_over = acc != '0 && (left_amount >= 7'(LoopChainWidth) ||
      7'(bits) + left_amount >= 7'(LoopChainWidth));

  always_comb begin
    shifted_wide = funnel[FunnelWidth-1:FracWidth];
    if (amount < 0) begin
      if (chain_over)
        shifted_wide = LoopAccWidth'(signed'(acc[LoopAccWidth-1] ? ChainMin : ChainMax));
      else shifted_wide = chain_left;
    end
  end

  // Carry of the sixteen bits shifted out plus the dither
  tic_carry_chain #(
      .Width(FracWidth)
  ) u_round (
      .a(amount < 0 ? FracWidth'(0) : funnel[FracWidth-1:0]),
      .b(dither),
      .carry_in(1'b0),
      .carry_out(dither_carry)
  );

  always_comb begin
    case (alu)
      AluLoad, AluAdd, AluSub: result = sum[LoopAccWidth-1:0];
      AluShift: result = shifted;
      AluSat: result = LoopAccWidth'(signed'(saturated));
      AluShiftWide: result = shifted_wide;
      AluSatWide: result = LoopAccWidth'(signed'(chain_saturated));
      default: result = acc;
    endcase
  end

  // The accumulator's gate takes the clear too, which keeps a hold
  // multiplexer out of the result path
  logic acc_clk;

  tic_clock_gate u_acc_gate (
      .clk(clk),
      .enable(!rst_n || clear || go),
      .gated_clk(acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc <= !rst_n || clear ? '0 : result;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flag <= 1'b0;
      round_carry <= 1'b0;
    end else if (go) begin
      if (alu == AluLess || alu == AluMore) flag <= compare;
      if (alu == AluSetFlag) flag <= 1'b1;
      if (alu == AluShift) round_carry <= dither_carry;
    end
  end

  // Leading one of the accumulator's magnitude
  logic [LoopAccWidth-1:0] magnitude;

  assign magnitude = acc ^ {LoopAccWidth{acc[LoopAccWidth-1]}};

  always_comb begin
    bits = '0;
    for (int b = 0; b < LoopAccWidth - 1; b++) begin
      if (magnitude[b]) bits = LoopBitsWidth'(b + 1);
    end
    lead = bits == '0 ? '0 : bits - 1'b1;
  end

  // Word registers, each behind its own clock gate. RegE and RegF hold the
  // skew loop's prefix sum and their mean, so they take two words.
  localparam int unsigned NumWords = 8;
  localparam int unsigned NumChains = 2;

  loop_dst_e [NumWords-1:0] word_dst;
  logic [NumWords-1:0][LoopWordWidth-1:0] words;
  logic [NumWords-1:0] word_clk;
  loop_dst_e [NumChains-1:0] chain_dst;
  logic [NumChains-1:0][LoopChainWidth-1:0] chains;
  logic [NumChains-1:0] chain_clk;

  assign word_dst = {
    DstLaneSum, DstPairSum, DstPowerSum, DstRegD, DstRegC, DstRegB, DstRegA, DstTmp
  };
  assign chain_dst = {DstRegF, DstRegE};

  for (genvar w = 0; w < NumWords; w++) begin : g_word
    tic_clock_gate u_gate (
        .clk(clk),
        .enable(go && dst == word_dst[w]),
        .gated_clk(word_clk[w])
    );

    always_ff @(posedge word_clk[w]) words[w] <= result[LoopWordWidth-1:0];
  end

  for (genvar w = 0; w < NumChains; w++) begin : g_chain
    tic_clock_gate u_gate (
        .clk(clk),
        .enable(go && dst == chain_dst[w]),
        .gated_clk(chain_clk[w])
    );

    always_ff @(posedge chain_clk[w]) chains[w] <= result[LoopChainWidth-1:0];
  end

  assign tmp = words[0];
  assign reg_a = words[1];
  assign reg_b = words[2];
  assign reg_c = words[3];
  assign reg_d = words[4];
  assign reg_e = chains[0];
  assign reg_f = chains[1];
  assign power_total = words[5];
  assign pair_total = words[6];
  assign lane_total = words[7];

  logic unused_carry;
  assign unused_carry = sum_carry;

endmodule
