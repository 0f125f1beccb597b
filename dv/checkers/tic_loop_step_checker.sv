// Loop steps and zero-sum fill: vector sum and coefficient ranges, and the
// cycle of the POWER_FLOOR read

module tic_loop_step_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic clear,
    input logic take,
    input logic write,
    input coef_kind_e kind,
    input logic learning,
    input logic [CoefWidth-1:0] write_value,
    input logic [VectorSumWidth-1:0] total,
    input logic floor_read,
    input logic [LoopCycleWidth-1:0] update_cycle
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // POWER_FLOOR has no copy in the engine, so its one read must fall in the
  // named cycle
  floor_read_in_slot :
  assert property (floor_read |-> update_cycle == LoopCycleWidth'(SlotTests))
  else $error("loop engine read POWER_FLOOR outside the first cycle of the tests slot");

  localparam int signed OffsetLow = -(2 ** (OffsetWidth - 1));
  localparam int signed OffsetHigh = 2 ** (OffsetWidth - 1) - 1;
  localparam int signed CoefLow = -(2 ** (GainWidth - 1));
  localparam int signed CoefHigh = 2 ** (GainWidth - 1) - 1;
  localparam int signed SkewLow = -SkewLimit;
  localparam int signed SkewHigh = SkewLimit;

  logic counting;
  logic [VectorSumWidth-1:0] written;
  int value;

  assign value = int'(signed'(write_value));

  // Sum of the values written since the loop began or the last pass began
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      counting <= 1'b0;
      written <= '0;
    end else if (clear) begin
      counting <= 1'b1;
      written <= '0;
    end else if (write) begin
      written <= written + VectorSumWidth'(signed'(write_value));
    end
  end

  vector_sum_exact :
  assert property (take && counting && !soft_reset |-> total == written)
  else $error("vector sum T differs from the sum of the written values");

  // A frozen skew loop copies its active values, which the host may have
  // loaded anywhere in the field
  value_in_range :
  assert property (write |-> (kind == CoefOffset ? value >= OffsetLow && value <= OffsetHigh :
                              kind == CoefGain || !learning ? value >= CoefLow && value <= CoefHigh :
                              value >= SkewLow && value <= SkewHigh))
  else $error("loop wrote a value outside its coefficient range");

endmodule
