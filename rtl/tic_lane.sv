// Gain and offset stage of one lane
//
// We form z = 64x + p - o + 3 in a single adder tree and register u = z >>> 2.
// The applied gain g >>> 2 is Booth recoded into five rows of x, the unity
// gain and the offset ride along as two more rows, and the first four rows
// lose their columns below 2^-6 LSB. Every row is kept unsigned by inverting
// its sign bit, and the sign corrections are folded into one constant row.

module tic_lane
  import tic_pkg::*;
(
    input logic clk,

    input logic [SampleWidth-1:0] x,
    input logic [OffsetWidth-1:0] offset,
    input logic [  GainWidth-1:0] gain,

    output logic [UWidth-1:0] u
);

  // |z| < 2^18 for every x, g and o in range, so the sum never wraps
  localparam int unsigned RowWidth = SampleWidth + 1;
  localparam int unsigned LastDigit = BoothDigits - 1;

  // Columns a row keeps: rows 0 to 3 start at 2^8 of the full product
  function automatic int unsigned row_cut(int unsigned digit);
    return digit == LastDigit ? 0 : GainRowCut - 2 * digit;
  endfunction

  // Sign corrections of the rows, of the unity row and of the inverted
  // offset, with its +1, and the bias
  function automatic logic [ZWidth-1:0] sign_constant();
    logic [ZWidth-1:0] value;
    value = ZWidth'(GainBias);
    for (int i = 0; i < BoothDigits; i++) begin
      value = value - (ZWidth'(1) << (RowWidth - 1 - row_cut(i)));
    end
    value = value - (ZWidth'(1) << (SampleWidth - 1 + GainUnityShift));
    value = value + 1'b1 - (ZWidth'(1) << (OffsetWidth - 1));
    return value;
  endfunction

  localparam logic [ZWidth-1:0] SignConstant = sign_constant();

  booth_digits_t digits;
  logic [RowWidth-1:0] multiplicand;
  logic [ZWidth-1:0] sum;
  logic unused_gain;

  assign digits = booth_recode(gain[GainWidth-1:CoefDropBits], 1'b0);
  assign multiplicand = {x[SampleWidth-1], x};

  // The bank holds the gain two bits finer than the lanes apply it
  assign unused_gain = ^gain[CoefDropBits-1:0];

  always_comb begin
    sum = SignConstant;

    // Booth rows. A negative row is the one's complement of its multiple, and
    // only the last row, kept whole, gets the +1 that completes the negation.
    for (int i = 0; i < BoothDigits; i++) begin
      logic [RowWidth-1:0] partial;
      logic [RowWidth-1:0] flipped;

      partial = ({RowWidth{digits[i].one}} & multiplicand)
          | ({RowWidth{digits[i].two}} & {multiplicand[RowWidth-2:0], 1'b0});
      partial = partial ^ {RowWidth{digits[i].negative}};
      flipped = {~partial[RowWidth-1], partial[RowWidth-2:0]};
      sum = sum + ZWidth'(flipped >> row_cut(i));
    end
    sum = sum + ZWidth'(digits[LastDigit].negative);

    // Unity gain and offset
    sum = sum + (ZWidth'({~x[SampleWidth-1], x[SampleWidth-2:0]}) << GainUnityShift);
    sum = sum + ZWidth'({offset[OffsetWidth-1], ~offset[OffsetWidth-2:0]});
  end

  always_ff @(posedge clk) begin
    u <= sum[ZWidth-1:UShift];
  end

endmodule
