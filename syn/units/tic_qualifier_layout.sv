// Qualifier with flat ports for a layout of its own

module tic_qualifier_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic adc_valid,
    input logic rx_window,
    input logic agc_step,
    input logic [HoldoffWidth-1:0] rx_holdoff,
    input logic [HoldoffWidth-1:0] agc_holdoff,

    input logic ctrl_track,
    input logic ctrl_soft_reset,
    input logic ctrl_acc_start,

    input logic tap_valid,
    input logic tap_clip,
    input logic [NumLanes-1:0][TapWidth-1:0] tap_sample,

    output logic word_qualified,
    output logic word_window_ok,
    output logic [NumLanes-1:0][TapWidth-1:0] word_sample,
    output logic word_clip,
    input logic word_counted,

    output logic [ConcBlockWidth-1:0] conc_blocks,
    output logic [ConcSumWidth-1:0] conc_sum,
    output logic [ConcSquareWidth-1:0] conc_square
);

  tic_cal_ctrl_if ctrl ();
  tic_tap_if tap ();
  tic_word_if word ();

  assign ctrl.track = ctrl_track;
  assign ctrl.soft_reset = ctrl_soft_reset;
  assign ctrl.acc_start = ctrl_acc_start;

  assign tap.valid = tap_valid;
  assign tap.clip = tap_clip;
  assign tap.sample = tap_sample;

  assign word_qualified = word.qualified;
  assign word_window_ok = word.window_ok;
  assign word_sample = word.sample;
  assign word_clip = word.clip;
  assign word.counted = word_counted;

  tic_qualifier u_qualifier (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .rx_window(rx_window),
      .agc_step(agc_step),
      .rx_holdoff(rx_holdoff),
      .agc_holdoff(agc_holdoff),
      .ctrl(ctrl),
      .tap(tap),
      .word(word),
      .conc_blocks(conc_blocks),
      .conc_sum(conc_sum),
      .conc_square(conc_square)
  );

endmodule
