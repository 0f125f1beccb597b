// Skew product and output stage of one lane
//
// The first stage forms a = u * 64 + 512 - ta * dr in one adder tree: ta is
// radix-4 Booth recoded with every digit negated, which gives the rows of
// -ta * dr directly, and u and the rounding constant ride along as extra rows.
// Only the bits above the rounding shift are registered. The second stage
// saturates to the output width and zeroes words that are not kept.

module tic_skew_mac
  import tic_pkg::*;
(
    input logic clk,

    input logic [UWidth-1:0] u,
    input logic [DerivWidth-1:0] deriv,
    input logic [SkewWidth-1:0] skew,
    input logic keep,

    output logic [OutWidth-1:0] y
);

  // |a| < 2^24 for every u, ta and dr in range, so the sum needs no bit above
  // u * 64 and the held value is one bit wider than the output
  localparam int unsigned SumWidth = UWidth + SkewAlignShift;
  localparam int unsigned HeldWidth = SumWidth - OutRoundShift;
  localparam int unsigned SkewDropBits = SkewWidth - SkewApplyWidth;
  localparam int unsigned NumDigits = (SkewApplyWidth + 1) / 2;
  localparam int unsigned MultiplierWidth = 2 * NumDigits + 1;
  localparam int unsigned RowWidth = DerivWidth + 1;
  localparam int signed OutMax = 2 ** (OutWidth - 1) - 1;

  // Sign corrections: -2^(RowWidth-1) per Booth row and -2^(UWidth-1) for the
  // u row, plus the rounding half
  function automatic logic [SumWidth-1:0] sign_constant();
    logic [SumWidth-1:0] value;
    value = SumWidth'(1) << (OutRoundShift - 1);
    for (int i = 0; i < NumDigits; i++) begin
      value = value - (SumWidth'(1) << (RowWidth - 1 + 2 * i));
    end
    value = value - (SumWidth'(1) << (UWidth - 1 + SkewAlignShift));
    return value;
  endfunction

  localparam logic [SumWidth-1:0] SignConstant = sign_constant();

  logic signed [MultiplierWidth-2:0] skew_applied;
  logic [MultiplierWidth-1:0] multiplier;
  logic [RowWidth-1:0] multiplicand;
  logic [SumWidth-1:0] sum;
  logic [HeldWidth-1:0] held;
  logic overflow;
  logic unused_skew;

  // ta = t >>> 2 on whole Booth digits, with a zero below the LSB
  assign skew_applied = $signed(skew[SkewWidth-1:SkewDropBits]);
  assign multiplier   = {skew_applied, 1'b0};
  assign multiplicand = {deriv[DerivWidth-1], deriv};

  // The bank holds the skew two bits finer than the lanes apply it
  assign unused_skew  = ^skew[SkewDropBits-1:0];

  always_comb begin
    sum = SignConstant;

    // Booth rows of -ta * dr. The digit's sign bit is inverted, which negates
    // the zero digits to the same zero.
    for (int i = 0; i < NumDigits; i++) begin
      logic negative;
      logic one;
      logic two;
      logic [RowWidth-1:0] partial;

      negative = !multiplier[2*i+2];
      one = multiplier[2*i+1] ^ multiplier[2*i];
      two = (multiplier[2*i+2] && !multiplier[2*i+1] && !multiplier[2*i])
          || (!multiplier[2*i+2] && multiplier[2*i+1] && multiplier[2*i]);
      partial = ({RowWidth{one}} & multiplicand)
          | ({RowWidth{two}} & {multiplicand[RowWidth-2:0], 1'b0});
      partial = partial ^ {RowWidth{negative}};
      sum = sum + (SumWidth'({~partial[RowWidth-1], partial[RowWidth-2:0]}) << (2 * i))
          + (SumWidth'(negative) << (2 * i));
    end

    // Gain-corrected sample
    sum = sum + (SumWidth'({~u[UWidth-1], u[UWidth-2:0]}) << SkewAlignShift);
  end

  always_ff @(posedge clk) begin
    held <= sum[SumWidth-1:OutRoundShift];
  end

  // Saturation
  assign overflow = held[HeldWidth-1] != held[OutWidth-1];

  always_ff @(posedge clk) begin
    if (!keep) begin
      y <= '0;
    end else if (overflow) begin
      y <= held[HeldWidth-1] ? ~OutWidth'(OutMax) : OutWidth'(OutMax);
    end else begin
      y <= held[OutWidth-1:0];
    end
  end

endmodule
