// Word qualification, registered tap and concentration detector
//
// Every input cycle gets a registered good flag from adc_valid, rx_window and
// the two hold-offs, and in cycle n+3 the flags of words n-1 to n+2 decide
// whether word n is qualified and whether a window at n may be kept. The tap
// is registered once, so word n meets the capture's counted flag in cycle
// n+7. The concentration detector squares its block averages in a
// shift-and-add squarer of its own.

module tic_qualifier
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic adc_valid,
    input logic rx_window,
    input logic agc_step,
    input logic [HoldoffWidth-1:0] rx_holdoff,
    input logic [HoldoffWidth-1:0] agc_holdoff,

    tic_cal_ctrl_if.cal ctrl,
    tic_tap_if.sink tap,
    tic_word_if.qualifier word,

    output logic [ConcBlockWidth-1:0] conc_blocks,
    output logic [ConcSumWidth-1:0] conc_sum,
    output logic [ConcSquareWidth-1:0] conc_square
);

  localparam int unsigned ConcSquareProductWidth = 2 * ConcMagnitudeWidth;

  logic restart;

  logic rx_last;
  logic rx_rise;
  logic [HoldoffWidth-1:0] rx_left;
  logic [HoldoffWidth-1:0] rx_left_next;
  logic [HoldoffWidth-1:0] rx_fresh;
  logic rx_blocked;
  logic [HoldoffWidth-1:0] agc_left;
  logic [HoldoffWidth-1:0] agc_left_next;
  logic [HoldoffWidth-1:0] agc_fresh;
  logic agc_blocked;
  logic good;
  logic [DecisionDelay:0] good_history;

  logic [ConcDiffWidth-1:0] conc_diff;
  logic [ConcBlockSumWidth-1:0] block_sum;
  logic [ConcBlockSumWidth-1:0] block_total;
  logic [ConcBlockWordsLog-1:0] block_words;
  logic conc_open;
  logic [ConcAverageWidth-1:0] average;
  logic average_valid;
  logic [ConcMagnitudeWidth-1:0] magnitude;
  logic square_busy;
  logic [ConcMagnitudeWidth-1:0] square_multiplier;
  logic [ConcSquareProductWidth-1:0] square_multiplicand;
  logic [ConcSquareProductWidth-1:0] square_acc;

  assign restart = ctrl.acc_start || ctrl.soft_reset;

  // Receive hold-off. A hold-off runs for the words r .. r+H-1 after a
  // rising edge in cycle r, with H taken at the edge, and overlapping
  // hold-offs merge. A soft reset makes rx_window count as low in its cycle.
  assign rx_rise = rx_window && !rx_last;
  assign rx_fresh = rx_holdoff - HoldoffWidth'(rx_holdoff != '0);
  assign rx_left_next = rx_left - HoldoffWidth'(rx_left != '0);
  assign rx_blocked = rx_left != '0 || (rx_rise && rx_holdoff != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_last <= 1'b0;
      rx_left <= '0;
    end else begin
      rx_last <= rx_window && !ctrl.soft_reset;
      if (rx_rise && rx_fresh > rx_left_next) rx_left <= rx_fresh;
      else rx_left <= rx_left_next;
    end
  end

  // AGC hold-off, same rule from the strobe
  assign agc_fresh = agc_holdoff - HoldoffWidth'(agc_holdoff != '0);
  assign agc_left_next = agc_left - HoldoffWidth'(agc_left != '0);
  assign agc_blocked = agc_left != '0 || (agc_step && agc_holdoff != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) agc_left <= '0;
    else if (agc_step && agc_fresh > agc_left_next) agc_left <= agc_fresh;
    else agc_left <= agc_left_next;
  end

  // Good words and their history
  assign good = adc_valid && rx_window && !rx_blocked && !agc_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) good_history <= '0;
    else good_history <= {good_history[DecisionDelay-1:0], good};
  end

  // In cycle n+3, good_history[k] holds the good flag of word n+2-k
  assign word.qualified = &good_history[DecisionDelay:1];
  assign word.window_ok = &good_history;

  // Registered tap
  always_ff @(posedge clk) begin
    word.sample <= tap.sample;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) word.clip <= 1'b0;
    else word.clip <= tap.clip;
  end

  // Concentration detector: block sums over the first 2^16 counted words
  assign conc_diff = ConcDiffWidth'(signed'(word.sample[0])) -
      ConcDiffWidth'(signed'(word.sample[1]));
  assign block_total = block_sum + ConcBlockSumWidth'(signed'(conc_diff));
  assign conc_open = !conc_blocks[ConcBlocksLog];

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      block_sum <= '0;
      block_words <= '0;
      conc_blocks <= '0;
      average_valid <= 1'b0;
    end else begin
      average_valid <= 1'b0;
      if (word.counted && conc_open) begin
        block_words <= block_words + 1'b1;
        if (block_words == '1) begin
          block_sum <= '0;
          conc_blocks <= conc_blocks + 1'b1;
          average_valid <= 1'b1;
        end else begin
          block_sum <= block_total;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word.counted && block_words == '1) begin
      average <= ConcAverageWidth'(signed'(block_total) >>> ConcAverageShift);
    end
  end

  // Block sum and square. Blocks end at least 64 cycles apart, and the
  // squarer takes one cycle per magnitude bit.
  assign magnitude = average[ConcAverageWidth-1] ? ConcMagnitudeWidth'(-average) :
      ConcMagnitudeWidth'(average);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      conc_sum <= '0;
      conc_square <= '0;
      square_busy <= 1'b0;
      square_multiplier <= '0;
      square_multiplicand <= '0;
      square_acc <= '0;
    end else if (average_valid) begin
      conc_sum <= conc_sum + ConcSumWidth'(signed'(average));
      square_busy <= 1'b1;
      square_multiplier <= magnitude;
      square_multiplicand <= ConcSquareProductWidth'(magnitude);
      square_acc <= '0;
    end else if (square_busy) begin
      if (square_multiplier == '0) begin
        conc_square <= conc_square + ConcSquareWidth'(square_acc);
        square_busy <= 1'b0;
      end else begin
        if (square_multiplier[0]) square_acc <= square_acc + square_multiplicand;
        square_multiplier   <= square_multiplier >> 1;
        square_multiplicand <= square_multiplicand << 1;
      end
    end
  end

endmodule
