// Gain and offset stage of one lane
//
// We form u = ((x * (32768 + ga)) >>> 9) - o in a single adder tree. The gain
// ga is radix-4 Booth recoded into six rows of x, the unity gain enters as x
// shifted by 15 and the offset as -o shifted by 9, so only one carry-propagate
// adder sits behind the partial products. Every row is kept unsigned by
// inverting its sign bit, and the sign corrections of all rows are folded into
// one constant row.

module tic_lane
  import tic_pkg::*;
(
    input logic clk,

    input logic [SampleWidth-1:0] x,
    input logic [OffsetWidth-1:0] offset,
    input logic [  GainWidth-1:0] gain,

    output logic [UWidth-1:0] u
);

  // |x * (32768 + ga) - 512 * o| < 2^27, so the sum needs no bit above u
  localparam int unsigned SumWidth = UWidth + GainProductShift;
  localparam int unsigned NumDigits = (GainApplyWidth + 1) / 2;
  localparam int unsigned RowWidth = SampleWidth + 1;

  // Sign corrections: -2^(RowWidth-1) per Booth row, -2^(SampleWidth-1) for
  // the unity row and 1 - 2^(OffsetWidth-1) for the inverted offset
  function automatic logic [SumWidth-1:0] sign_constant();
    logic [SumWidth-1:0] value;
    value = '0;
    for (int i = 0; i < NumDigits; i++) begin
      value = value - (SumWidth'(1) << (RowWidth - 1 + 2 * i));
    end
    value = value - (SumWidth'(1) << (SampleWidth - 1 + GainUnityShift));
    value = value + (SumWidth'(1) << GainProductShift);
    value = value - (SumWidth'(1) << (OffsetWidth - 1 + GainProductShift));
    return value;
  endfunction

  localparam logic [SumWidth-1:0] SignConstant = sign_constant();

  logic [GainApplyWidth+1:0] multiplier;
  logic [RowWidth-1:0] multiplicand;
  logic [SumWidth-1:0] sum;

  // ga = g >>> 1, sign extended by one bit and with a zero below the LSB
  assign multiplier   = {gain[GainWidth-1], gain[GainWidth-1:1], 1'b0};
  assign multiplicand = {x[SampleWidth-1], x};

  always_comb begin
    sum = SignConstant;

    // Booth rows
    for (int i = 0; i < NumDigits; i++) begin
      logic negative;
      logic one;
      logic two;
      logic [RowWidth-1:0] partial;

      negative = multiplier[2*i+2];
      one = multiplier[2*i+1] ^ multiplier[2*i];
      two = (multiplier[2*i+2] && !multiplier[2*i+1] && !multiplier[2*i])
          || (!multiplier[2*i+2] && multiplier[2*i+1] && multiplier[2*i]);
      partial = ({RowWidth{one}} & multiplicand)
          | ({RowWidth{two}} & {multiplicand[RowWidth-2:0], 1'b0});
      partial = partial ^ {RowWidth{negative}};
      sum = sum + (SumWidth'({~partial[RowWidth-1], partial[RowWidth-2:0]}) << (2 * i))
          + (SumWidth'(negative) << (2 * i));
    end

    // Unity gain and offset
    sum = sum + (SumWidth'({~x[SampleWidth-1], x[SampleWidth-2:0]}) << GainUnityShift);
    sum = sum + (SumWidth'({offset[OffsetWidth-1], ~offset[OffsetWidth-2:0]}) << GainProductShift);
  end

  always_ff @(posedge clk) begin
    u <= sum[SumWidth-1:GainProductShift];
  end

endmodule
