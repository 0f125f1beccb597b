// Lane sums: word count limit and sums within the range of their words

module tic_lane_sums_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic sums_in_range;

  // |M[l]| <= 4095 C, so no sum can have wrapped
  always_comb begin
    sums_in_range = 1'b1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (longint'(signed'(lane_sum[lane])) > longint'(TapLimit) * longint'(word_count) ||
          longint'(signed'(lane_sum[lane])) < -longint'(TapLimit) * longint'(word_count)) begin
        sums_in_range = 1'b0;
      end
    end
  end

  count_limit :
  assert property (word_count <= CountWidth'(1 << MeanCyclesLog))
  else $error("lane sums took more than 2^18 words");

  sums_bounded :
  assert property (sums_in_range)
  else $error("lane sum outside 4095 times the word count");

endmodule
