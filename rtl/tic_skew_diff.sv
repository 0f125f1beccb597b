// Differentiator of one lane
//
// We take the eight differences r[m+j] - r[m-j] first, which halves the rows
// of the antisymmetric filter, and weight them by the taps written as
// canonical signed digits. A tap whose digits are mostly negative takes the
// difference the other way round, so fewer rows need inverting. The rows,
// their sign corrections and the rounding half all meet in one adder tree.

module tic_skew_diff
  import tic_pkg::*;
(
    input logic clk,

    // r[m-j] and r[m+j], element j-1 for tap j
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_early,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_late,

    output logic [DerivWidth-1:0] deriv
);

  localparam int unsigned DiffWidth = DiffInWidth + 1;
  localparam int unsigned NumDigits = 16;

  // Taps as signed powers of two
  localparam int unsigned DigitTap[NumDigits] = '{0, 0, 0, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 7};
  localparam int unsigned DigitShift[NumDigits] = '{8, 3, 0, 7, 4, 0, 6, 1, 5, 2, 4, 2, 3, 1, 2, 0};
  localparam bit DigitMinus[NumDigits] = '{0, 1, 1, 1, 0, 0, 0, 1, 1, 1, 0, 0, 1, 1, 0, 1};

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

  function automatic logic [DiffTaps-1:0] reversed_taps();
    logic [DiffTaps-1:0] reversed;
    for (int tap = 0; tap < DiffTaps; tap++) begin
      int balance;
      balance = 0;
      for (int i = 0; i < NumDigits; i++) begin
        if (DigitTap[i] == tap) begin
          balance += DigitMinus[i] ? 1 : -1;
        end
      end
      reversed[tap] = balance > 0;
    end
    return reversed;
  endfunction

  localparam logic [DiffTaps-1:0] Reversed = reversed_taps();

  // Sign corrections of the rows and the rounding half
  function automatic logic [DiffSumWidth-1:0] sign_constant();
    logic [DiffSumWidth-1:0] value;
    value = DiffSumWidth'(1) << (DerivShift - 1);
    for (int i = 0; i < NumDigits; i++) begin
      if (DigitMinus[i] != Reversed[DigitTap[i]]) begin
        value = value + (DiffSumWidth'(1) << DigitShift[i]);
      end
      value = value - (DiffSumWidth'(1) << (DiffWidth - 1 + DigitShift[i]));
    end
    return value;
  endfunction

  localparam logic [DiffSumWidth-1:0] SignConstant = sign_constant();

  for (genvar tap = 0; tap < DiffTaps; tap++) begin : g_tap_check
    if (tap_value(tap) != DiffTap[tap]) begin : g_mismatch
      $error("Signed-digit table does not match DiffTap");
    end
  end

  logic [DiffTaps-1:0][DiffWidth-1:0] diff;
  logic [DiffSumWidth-1:0] sum;

  // Differences across the centre sample
  always_comb begin
    for (int j = 0; j < DiffTaps; j++) begin
      if (Reversed[j]) begin
        diff[j] = DiffWidth'($signed(r_early[j])) - DiffWidth'($signed(r_late[j]));
      end else begin
        diff[j] = DiffWidth'($signed(r_late[j])) - DiffWidth'($signed(r_early[j]));
      end
    end
  end

  // Weighted sum
  always_comb begin
    sum = SignConstant;
    for (int i = 0; i < NumDigits; i++) begin
      logic [DiffWidth-1:0] row;
      row = diff[DigitTap[i]];
      if (DigitMinus[i] != Reversed[DigitTap[i]]) begin
        row = ~row;
      end
      sum = sum + (DiffSumWidth'({~row[DiffWidth-1], row[DiffWidth-2:0]}) << DigitShift[i]);
    end
  end

  always_ff @(posedge clk) begin
    deriv <= sum[DiffSumWidth-1:DerivShift];
  end

endmodule
