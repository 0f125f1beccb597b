// Capture unit with flat ports for its layout and proofs

module tic_capture_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [4:0] log_windows,
    input logic [QualLevelWidth-1:0] qual_level,

    input logic ctrl_track,
    input logic ctrl_soft_reset,
    input logic ctrl_acc_start,

    input logic word_qualified,
    input logic word_window_ok,
    input logic [NumLanes-1:0][TapWidth-1:0] word_sample,
    input logic word_clip,
    output logic word_counted,

    output logic window_start,
    output logic window_first,
    output logic window_last,
    input logic window_shift,
    output logic [WindowHeads-1:0][TapWidth-1:0] window_head,

    output logic [ClipCountWidth-1:0] clip_count
);

  tic_cal_ctrl_if ctrl ();
  tic_word_if word ();
  tic_window_if window ();

  assign ctrl.track = ctrl_track;
  assign ctrl.soft_reset = ctrl_soft_reset;
  assign ctrl.acc_start = ctrl_acc_start;

  assign word.qualified = word_qualified;
  assign word.window_ok = word_window_ok;
  assign word.sample = word_sample;
  assign word.clip = word_clip;
  assign word_counted = word.counted;

  assign window_start = window.start;
  assign window_first = window.first;
  assign window_last = window.last;
  assign window.shift = window_shift;
  assign window_head = window.head;

  tic_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .log_windows(log_windows),
      .qual_level(qual_level),
      .ctrl(ctrl),
      .word(word),
      .window(window),
      .clip_count(clip_count)
  );

endmodule
