// Differentiator of one lane
//
// We weight r[m+j] - r[m-j] by the taps written as canonical signed digits.
// Every digit adds one sample and subtracts the other as two rows, and a
// single adder tree takes all rows, their sign corrections and the rounding
// half. Forming the eight differences first would halve the rows, but its
// eight carry-propagate subtractors cost more area and delay than the rows
// they save.

module tic_skew_diff
  import tic_pkg::*;
(
    input logic clk,

    // r[m-j] and r[m+j], element j-1 for tap j
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_early,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_late,

    output logic [DerivWidth-1:0] deriv
);

  localparam int unsigned NumDigits = 16;

  // Taps as signed powers of two, heaviest digit first
  localparam int unsigned DigitTap[NumDigits] = '{0, 1, 2, 3, 1, 4, 0, 5, 3, 4, 6, 2, 5, 0, 1, 7};
  localparam int unsigned DigitShift[NumDigits] = '{8, 7, 6, 5, 4, 4, 3, 3, 2, 2, 2, 1, 1, 0, 0, 0};
  localparam bit DigitMinus[NumDigits] = '{0, 1, 0, 1, 0, 0, 1, 1, 1, 0, 0, 1, 1, 1, 0, 1};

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

  // Sign corrections of the rows, the +1 of every subtracted row and the
  // rounding half
  function automatic logic [DiffSumWidth-1:0] sign_constant();
    logic [DiffSumWidth-1:0] value;
    value = DiffSumWidth'(1) << (DerivShift - 1);
    for (int i = 0; i < NumDigits; i++) begin
      value = value + (DiffSumWidth'(1) << DigitShift[i]);
      value = value - (DiffSumWidth'(2) << (DiffInWidth - 1 + DigitShift[i]));
    end
    return value;
  endfunction

  localparam logic [DiffSumWidth-1:0] SignConstant = sign_constant();

  for (genvar tap = 0; tap < DiffTaps; tap++) begin : g_tap_check
    if (tap_value(tap) != DiffTap[tap]) begin : g_mismatch
      $error("Signed-digit table does not match DiffTap");
    end
  end

  // The taps add up to 491 in magnitude, so |d| < 2^19 for any r and the sum
  // never wraps
  logic [DiffSumWidth-1:0] sum;

  // Weighted sum
  always_comb begin
    sum = SignConstant;
    for (int i = 0; i < NumDigits; i++) begin
      logic [DiffInWidth-1:0] added;
      logic [DiffInWidth-1:0] subtracted;

      if (DigitMinus[i]) begin
        added = r_early[DigitTap[i]];
        subtracted = ~r_late[DigitTap[i]];
      end else begin
        added = r_late[DigitTap[i]];
        subtracted = ~r_early[DigitTap[i]];
      end
      sum = sum + (DiffSumWidth'({~added[DiffInWidth-1], added[DiffInWidth-2:0]}) << DigitShift[i])
          + (DiffSumWidth'({~subtracted[DiffInWidth-1], subtracted[DiffInWidth-2:0]})
          << DigitShift[i]);
    end
  end

  always_ff @(posedge clk) begin
    deriv <= sum[DiffSumWidth-1:DerivShift];
  end

endmodule
