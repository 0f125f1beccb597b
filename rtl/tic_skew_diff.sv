// Differentiator of one lane
//
// We weight r[m+j] - r[m-j] by the taps written as fourteen signed powers of
// two. Every digit adds one sample and the one's complement of the other as
// two rows, each floored at 4 LSB/Ts, and a single adder tree takes all rows,
// their sign corrections and the bias. Forming the eight differences first
// would halve the rows, but the rows are floored one by one, so the sum would
// no longer be the specified one.

module tic_skew_diff
  import tic_pkg::*;
(
    input logic clk,

    // r[m-j] and r[m+j], element j-1 for tap j
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_early,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_late,

    output logic [DerivWidth-1:0] deriv
);

  localparam int unsigned NumDigits = 14;

  // Taps as signed powers of two, heaviest digit first. A digit of weight
  // 2^e keeps its rows whole from e = 7 up and drops 7 - e columns below.
  localparam int unsigned DigitTap[NumDigits] = '{0, 1, 2, 3, 1, 4, 5, 1, 3, 4, 6, 5, 0, 7};
  localparam int unsigned DigitShift[NumDigits] = '{8, 7, 6, 5, 4, 4, 3, 2, 2, 2, 2, 1, 0, 0};
  localparam bit DigitMinus[NumDigits] = '{0, 1, 0, 1, 0, 0, 1, 1, 1, 0, 0, 1, 0, 1};

  function automatic int signed tap_value(int unsigned tap);
    int signed value;
    value = 0;
    for (int i = 0; i < NumDigits; i++) begin
      if (DigitTap[i] == tap) begin
        value += DigitMinus[i] ? -(2 ** DigitShift[i]) : 2 ** DigitShift[i];
      end
    end
    return value;
  endfunction

  // Column of the sign bit of a row of weight 2^shift in the sum
  function automatic int unsigned sign_column(int unsigned shift);
    return DiffInWidth - 1 + shift - DiffRowCut;
  endfunction

  // Sign corrections of the two rows of every digit, and the bias
  function automatic logic [DiffSumWidth-1:0] sign_constant();
    logic [DiffSumWidth-1:0] value;
    value = DiffSumWidth'(DiffBias);
    for (int i = 0; i < NumDigits; i++) begin
      value = value - (DiffSumWidth'(2) << sign_column(DigitShift[i]));
    end
    return value;
  endfunction

  localparam logic [DiffSumWidth-1:0] SignConstant = sign_constant();

  for (genvar tap = 0; tap < DiffTaps; tap++) begin : g_tap_check
    if (tap_value(tap) != DiffTap[tap]) begin : g_mismatch
      $error("Signed-digit table does not match DiffTap");
    end
  end

  // |u| < 35,000 keeps |r| under 280, and the digits add up to 540, so
  // |d| < 2^12 and the sum never wraps
  logic [DiffSumWidth-1:0] sum;

  // Floor of a row of weight 2^shift at 2^DiffRowCut, sign bit inverted
  function automatic logic [DiffSumWidth-1:0] row(logic [DiffInWidth-1:0] value,
                                                  int unsigned shift);
    logic [DiffSumWidth-1:0] placed;
    logic [ DiffInWidth-1:0] flipped;

    flipped = {~value[DiffInWidth-1], value[DiffInWidth-2:0]};
    if (shift >= DiffRowCut) begin
      placed = DiffSumWidth'(flipped) << (shift - DiffRowCut);
    end else begin
      placed = DiffSumWidth'(flipped >> (DiffRowCut - shift));
    end
    return placed;
  endfunction

  // Weighted sum
  always_comb begin
    sum = SignConstant;
    for (int i = 0; i < NumDigits; i++) begin
      logic [DiffInWidth-1:0] added;
      logic [DiffInWidth-1:0] complemented;

      if (DigitMinus[i]) begin
        added = r_early[DigitTap[i]];
        complemented = ~r_late[DigitTap[i]];
      end else begin
        added = r_late[DigitTap[i]];
        complemented = ~r_early[DigitTap[i]];
      end
      sum = sum + row(added, DigitShift[i]) + row(complemented, DigitShift[i]);
    end
  end

  always_ff @(posedge clk) begin
    deriv <= sum[DiffSumWidth-1:DerivShift];
  end

endmodule
