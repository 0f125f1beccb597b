// Gain and offset stage of one lane
//
// We form z = 64x + p - o + 3 and register u = z >>> 2. The applied gain
// g >>> 2 is Booth recoded into five rows of x, the unity gain and the offset
// ride along as two more rows, and the first four rows lose their columns
// below 2^-6 LSB. Every row is kept unsigned by inverting its sign bit, the
// sign corrections are folded into one constant row, and the eight rows meet
// in a carry-save tree of whole-word compressors and one ripple adder.

module tic_lane
  import tic_pkg::*;
  import tic_csa_tree_pkg::*;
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
  localparam int unsigned UnityRow = BoothDigits;
  localparam int unsigned OffsetRow = BoothDigits + 1;
  localparam int unsigned ConstantRow = BoothDigits + 2;
  localparam int unsigned NumRows = BoothDigits + 3;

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

  // Live columns of the rows as placed
  function automatic tree_masks_t first_live();
    tree_masks_t live;
    live = '0;
    for (int i = 0; i < BoothDigits; i++) begin
      live[i] = TreeMaxWidth'({RowWidth{1'b1}} >> row_cut(i));
    end
    live[UnityRow] = (TreeMaxWidth'({SampleWidth{1'b1}}) << GainUnityShift) | TreeMaxWidth'(1);
    live[OffsetRow] = TreeMaxWidth'({OffsetWidth{1'b1}});
    return live;
  endfunction

  booth_digits_t digits;
  logic [RowWidth:0] multiplicand;
  logic [NumRows-1:0][ZWidth-1:0] rows;
  logic [UWidth-1:0] u_next;
  logic unused_gain;

  assign digits = booth_recode(gain[GainWidth-1:CoefDropBits], 1'b0);
  // A zero below the LSB is the bit a whole row's doubling shifts in
  assign multiplicand = {x[SampleWidth-1], x, 1'b0};

  // The bank holds the gain two bits finer than the lanes apply it
  assign unused_gain = ^gain[CoefDropBits-1:0];

  // Booth rows. A negative row is the one's complement of its multiple, and
  // only the last row, kept whole, gets the +1 that completes the negation.
  // That +1 rides in the empty LSB of the unity row.
  for (genvar i = 0; i < BoothDigits; i++) begin : g_row
    localparam int unsigned Cut = row_cut(i);

    logic [RowWidth-Cut-1:0] row;

    tic_booth_row #(
        .Width(RowWidth),
        .Cut  (Cut)
    ) u_row (
        .multiplicand(multiplicand[RowWidth:Cut+1]),
        .below(multiplicand[Cut]),
        .digit(digits[i]),
        .row(row)
    );

    assign rows[i] = ZWidth'(row);
  end

  // Unity gain, offset and constant
  assign rows[UnityRow] = (ZWidth'({~x[SampleWidth-1], x[SampleWidth-2:0]}) << GainUnityShift)
      | ZWidth'(digits[LastDigit].negative);
  assign rows[OffsetRow] = ZWidth'({offset[OffsetWidth-1], ~offset[OffsetWidth-2:0]});
  assign rows[ConstantRow] = SignConstant;

  // Carry-save tree and adder, of which the columns below u give only a carry
  tic_csa_tree #(
      .Rows(NumRows),
      .Width(ZWidth),
      .Dropped(UShift),
      .RowLive(first_live()),
      .RowOnes(tree_constant_row(ConstantRow, TreeMaxWidth'(SignConstant)))
  ) u_tree (
      .rows(rows),
      .result(u_next)
  );

  always_ff @(posedge clk) begin
    u <= u_next;
  end

endmodule
