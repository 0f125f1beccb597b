// Full-rate lane sums M[l] and their word count C
//
// Every counted word adds its sixteen registered tap samples, before the
// level saturation, until C reaches 2^18. The sums include word n from cycle
// n+8.

module tic_lane_sums
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tic_cal_ctrl_if.cal ctrl,
    tic_word_if.sums word,

    output logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    output logic [CountWidth-1:0] word_count
);

  logic restart;
  logic full;

  assign restart = ctrl.acc_start || ctrl.soft_reset;
  assign full = word_count[MeanCyclesLog];

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      lane_sum   <= '0;
      word_count <= '0;
    end else if (word.counted && !full) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_sum[lane] <= lane_sum[lane] + LaneSumWidth'(signed'(word.sample[lane]));
      end
      word_count <= word_count + 1'b1;
    end
  end

endmodule
