// Skew product and output stage of one lane
//
// The first stage forms a = 16u + q + 33: ta = t >>> 2 is Booth recoded with
// every digit negated, which gives the rows of q directly, and u rides along
// as an extra row. The first three rows lose their columns below 2^-8 LSB.
// The seven rows meet in a carry-save tree of whole-word compressors and one
// ripple adder, and only the bits above the rounding shift are registered. The second stage
// saturates to the output width and zeroes words that are not kept.

module tic_skew_mac
  import tic_pkg::*;
  import tic_csa_tree_pkg::*;
(
    input logic clk,

    input logic [UWidth-1:0] u,
    input logic [DerivWidth-1:0] deriv,
    input logic [SkewWidth-1:0] skew,
    input logic keep,

    output logic [OutWidth-1:0] y
);

  // |a| < 2^20 for every u, ta and dr in range, so the sum needs no bit above
  // 16u and the held value is one bit wider than the output
  localparam int unsigned HeldWidth = AccWidth - OutRoundShift;
  localparam int unsigned RowWidth = DerivWidth + 1;
  localparam int unsigned FirstWholeDigit = (SkewRowCut + 1) / 2;
  localparam int signed OutMax = 2 ** (OutWidth - 1) - 1;
  localparam int unsigned SampleRow = BoothDigits;
  localparam int unsigned ConstantRow = BoothDigits + 1;
  localparam int unsigned NumRows = BoothDigits + 2;

  // Rows 0 to 2 are floored at 2^5 of the full product, and rows 3 and 4 are
  // kept whole, one and three columns up
  function automatic int unsigned row_cut(int unsigned digit);
    return digit < FirstWholeDigit ? SkewRowCut - 2 * digit : 0;
  endfunction

  function automatic int unsigned row_left(int unsigned digit);
    return digit < FirstWholeDigit ? 0 : 2 * digit - SkewRowCut;
  endfunction

  function automatic int unsigned sign_column(int unsigned digit);
    return RowWidth - 1 + row_left(digit) - row_cut(digit);
  endfunction

  // Sign corrections of the Booth rows and of the u row, and the bias
  function automatic logic [AccWidth-1:0] sign_constant();
    logic [AccWidth-1:0] value;
    value = AccWidth'(OutBias);
    for (int i = 0; i < BoothDigits; i++) begin
      value = value - (AccWidth'(1) << sign_column(i));
    end
    value = value - (AccWidth'(1) << (UWidth - 1 + SkewAlignShift));
    return value;
  endfunction

  localparam logic [AccWidth-1:0] SignConstant = sign_constant();

  // Live columns of the rows as placed
  function automatic tree_masks_t first_live();
    tree_masks_t live;
    live = '0;
    for (int i = 0; i < BoothDigits; i++) begin
      live[i] = TreeMaxWidth'(AccWidth'({RowWidth{1'b1}} >> row_cut(i)) << row_left(i));
    end
    live[SampleRow] = TreeMaxWidth'(AccWidth'({UWidth{1'b1}}) << SkewAlignShift);
    for (int i = FirstWholeDigit; i < BoothDigits; i++) begin
      live[SampleRow][row_left(i)] = 1'b1;
    end
    return live;
  endfunction

  booth_digits_t digits;
  logic [RowWidth:0] multiplicand;
  logic [NumRows-1:0][AccWidth-1:0] rows;
  logic [AccWidth-1:0] carry_ins;
  logic [HeldWidth-1:0] held_next;
  logic [HeldWidth-1:0] held;
  logic overflow;
  logic unused_skew;

  assign digits = booth_recode(skew[SkewWidth-1:CoefDropBits], 1'b1);
  // A zero below the LSB is the bit a whole row's doubling shifts in
  assign multiplicand = {deriv[DerivWidth-1], deriv, 1'b0};

  // The bank holds the skew two bits finer than the lanes apply it
  assign unused_skew = ^skew[CoefDropBits-1:0];

  // Booth rows of q. A negative row is the one's complement of its multiple,
  // and the rows kept whole get the +1 that completes it.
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

    assign rows[i] = AccWidth'(row) << row_left(i);
  end

  always_comb begin
    carry_ins = '0;
    for (int i = FirstWholeDigit; i < BoothDigits; i++) begin
      carry_ins |= AccWidth'(digits[i].negative) << row_left(i);
    end
  end

  // Gain-corrected sample. The +1s of the whole rows sit in its empty low
  // columns.
  assign rows[SampleRow] = (AccWidth'({~u[UWidth-1], u[UWidth-2:0]}) << SkewAlignShift)
      | carry_ins;
  assign rows[ConstantRow] = SignConstant;

  for (genvar i = FirstWholeDigit; i < BoothDigits; i++) begin : g_carry_in_check
    if (row_left(i) >= SkewAlignShift) begin : g_overlap
      $error("Carry-in of a whole Booth row overlaps the u row");
    end
  end

  // Carry-save tree and adder, of which the rounded-off columns give only a carry
  tic_csa_tree #(
      .Rows(NumRows),
      .Width(AccWidth),
      .Dropped(OutRoundShift),
      .RowLive(first_live()),
      .RowOnes(tree_constant_row(ConstantRow, TreeMaxWidth'(SignConstant)))
  ) u_tree (
      .rows(rows),
      .result(held_next)
  );

  always_ff @(posedge clk) begin
    held <= held_next;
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
