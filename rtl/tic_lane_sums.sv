// Full-rate lane sums M[l] and their word count C
//
// Every counted word adds its sixteen registered tap samples, before the
// level saturation, until C reaches 2^18. The sums include word n from cycle
// n+8. The sums and C sit behind one clock gate and are cleared through the
// data path, which the gate lets through while rst_n is low or at a restart.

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

  logic clear;
  logic full;
  logic load;
  logic sums_clk;
  logic [NumLanes-1:0][LaneSumWidth-1:0] lane_total;
  logic [NumLanes-1:0] unused_carry;
  logic [CountWidth-1:0] count_next;

  assign clear = !rst_n || ctrl.acc_start || ctrl.soft_reset;
  assign full  = word_count[MeanCyclesLog];
  assign load  = clear || (word.counted && !full);

  // Lane adders
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    tic_ripple_add #(
        .Width(LaneSumWidth)
    ) u_add (
        .a(lane_sum[lane]),
        .b(LaneSumWidth'(signed'(word.sample[lane]))),
        .carry_in(1'b0),
        .sum(lane_total[lane]),
        .carry_out(unused_carry[lane])
    );
  end

  // Word count, a ripple increment
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
      count_next[bit_index] = word_count[bit_index] ^ carry;
      carry = word_count[bit_index] & carry;
    end
  end

  tic_clock_gate u_sums_gate (
      .clk(clk),
      .enable(load),
      .gated_clk(sums_clk)
  );

  always_ff @(posedge sums_clk) begin
    lane_sum   <= clear ? '0 : lane_total;
    word_count <= clear ? '0 : count_next;
  end

endmodule
