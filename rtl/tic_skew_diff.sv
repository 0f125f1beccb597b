// Differentiator of one lane
//
// We weight r[m+j] - r[m-j] by the taps written as fourteen signed powers of
// two. Every digit adds one sample and the one's complement of the other as
// two rows, each floored at 4 LSB/Ts, and one carry-save tree of whole-word
// compressors takes all rows, their sign corrections and the bias. Forming
// the eight differences first would halve the rows, but the rows are floored
// one by one, so the sum would no longer be the specified one. The samples
// arrive with their sign bit inverted and also wholly inverted, because the
// datapath forms both once for the sixteen lanes that share each sample.

module tic_skew_diff
  import tic_pkg::*;
  import tic_csa_tree_pkg::*;
(
    input logic clk,

    // r[m-j] and r[m+j], element j-1 for tap j, sign bit inverted, and the
    // same words inverted
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_early,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_late,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_early_inverted,
    input logic [DiffTaps-1:0][DiffInWidth-1:0] r_late_inverted,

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
  localparam int unsigned ConstantRow = 2 * NumDigits;
  localparam int unsigned NumRows = 2 * NumDigits + 1;

  // Floor of a row of weight 2^shift at 2^DiffRowCut
  function automatic logic [DiffSumWidth-1:0] placed_row(logic [DiffInWidth-1:0] value,
                                                         int unsigned shift);
    logic [DiffSumWidth-1:0] placed;

    if (shift >= DiffRowCut) begin
      placed = DiffSumWidth'(value) << (shift - DiffRowCut);
    end else begin
      placed = DiffSumWidth'(value >> (DiffRowCut - shift));
    end
    return placed;
  endfunction

  // Live columns of the rows as placed
  function automatic tree_masks_t first_live();
    tree_masks_t live;
    live = '0;
    for (int i = 0; i < NumDigits; i++) begin
      live[2*i] = TreeMaxWidth'(placed_row('1, DigitShift[i]));
      live[2*i+1] = live[2*i];
    end
    return live;
  endfunction

  for (genvar tap = 0; tap < DiffTaps; tap++) begin : g_tap_check
    if (tap_value(tap) != DiffTap[tap]) begin : g_mismatch
      $error("Signed-digit table does not match DiffTap");
    end
  end

  // Whether a tap has a digit of either sign
  function automatic bit has_digit(int unsigned tap, bit minus);
    for (int i = 0; i < NumDigits; i++) begin
      if (DigitTap[i] == tap && DigitMinus[i] == minus) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Forms of a sample that no digit of its tap reads
  for (genvar tap = 0; tap < DiffTaps; tap++) begin : g_forms
    if (!has_digit(tap, 1'b0)) begin : g_no_plus
      logic unused_forms;
      assign unused_forms = ^{r_late[tap], r_early_inverted[tap]};
    end
    if (!has_digit(tap, 1'b1)) begin : g_no_minus
      logic unused_forms;
      assign unused_forms = ^{r_early[tap], r_late_inverted[tap]};
    end
  end

  // |u| < 35,000 keeps |r| under 280, and the digits add up to 540, so
  // |d| < 2^12 and the sum never wraps
  logic [NumRows-1:0][DiffSumWidth-1:0] rows;
  logic [DerivWidth-1:0] deriv_next;

  // Two rows for every digit
  always_comb begin
    for (int i = 0; i < NumDigits; i++) begin
      logic [DiffInWidth-1:0] added;
      logic [DiffInWidth-1:0] complemented;

      if (DigitMinus[i]) begin
        added = r_early[DigitTap[i]];
        complemented = r_late_inverted[DigitTap[i]];
      end else begin
        added = r_late[DigitTap[i]];
        complemented = r_early_inverted[DigitTap[i]];
      end
      rows[2*i]   = placed_row(added, DigitShift[i]);
      rows[2*i+1] = placed_row(complemented, DigitShift[i]);
    end
    rows[ConstantRow] = SignConstant;
  end

  // Carry-save tree and adder, of which the rounded-off column gives only a carry
  tic_csa_tree #(
      .Rows(NumRows),
      .Width(DiffSumWidth),
      .Dropped(DerivShift),
      .RowLive(first_live()),
      .RowOnes(tree_constant_row(ConstantRow, TreeMaxWidth'(SignConstant)))
  ) u_tree (
      .rows(rows),
      .result(deriv_next)
  );

  always_ff @(posedge clk) begin
    deriv <= deriv_next;
  end

endmodule
