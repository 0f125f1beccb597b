// Lane sums with flat ports for a layout of their own

module tic_lane_sums_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_track,
    input logic ctrl_soft_reset,
    input logic ctrl_acc_start,

    input logic [NumLanes-1:0][TapWidth-1:0] word_sample,
    input logic word_counted,

    output logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    output logic [NumLanes-1:0][LaneCarryWidth-1:0] lane_carry,
    output logic [CountWidth-1:0] word_count
);

  tic_cal_ctrl_if ctrl ();
  tic_word_if word ();

  assign ctrl.track = ctrl_track;
  assign ctrl.soft_reset = ctrl_soft_reset;
  assign ctrl.acc_start = ctrl_acc_start;

  assign word.sample = word_sample;
  assign word.counted = word_counted;

  tic_lane_sums u_lane_sums (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .word(word),
      .lane_sum(lane_sum),
      .lane_carry(lane_carry),
      .word_count(word_count)
  );

endmodule
