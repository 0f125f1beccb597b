// Loop steps and zero-sum fill: vector sum, lanes of a pass, coefficient
// ranges and the fill result, the cycle of the POWER_FLOOR read and the
// spacing of bank reads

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
    input logic [LaneIdxWidth-1:0] write_lane,
    input logic learning,
    input logic clamped,
    input logic fill_done,
    input logic [CoefWidth-1:0] write_value,
    input logic [VectorSumWidth-1:0] total,
    input logic floor_read,
    input logic read,
    input logic read_grant,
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

  bank_reads_spaced :
  assert property (read && read_grant |=> !read)
  else $error("loop engine asked for the bank's read port in the cycle after a read");

  localparam int signed OffsetLow = -(2 ** (OffsetWidth - 1));
  localparam int signed OffsetHigh = 2 ** (OffsetWidth - 1) - 1;
  localparam int signed CoefLow = -(2 ** (GainWidth - 1));
  localparam int signed CoefHigh = 2 ** (GainWidth - 1) - 1;
  localparam int signed SkewLow = -SkewLimit;
  localparam int signed SkewHigh = SkewLimit;

  logic counting;
  logic [VectorSumWidth-1:0] written;
  logic [NumLanes-1:0] lanes_written;
  logic [NumLanes-1:0][CoefWidth-1:0] pass_values;
  int value;

  assign value = int'(signed'(write_value));

  // Sum, lanes and values written since the loop began or the last pass began
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      counting <= 1'b0;
      written <= '0;
      lanes_written <= '0;
    end else if (clear) begin
      counting <= 1'b1;
      written <= '0;
      lanes_written <= '0;
    end else if (write) begin
      written <= written + VectorSumWidth'(signed'(write_value));
      lanes_written[write_lane] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write) pass_values[write_lane] <= write_value;
  end

  function automatic int pass_total(input logic [NumLanes-1:0][CoefWidth-1:0] values);
    int sum;
    sum = 0;
    for (int lane = 0; lane < NumLanes; lane++) sum += int'(signed'(values[lane]));
    return sum;
  endfunction

  vector_sum_exact :
  assert property (take && counting && !soft_reset |-> total == written)
  else $error("vector sum T differs from the sum of the written values");

  // Formal twins (sets loop and loop_zero)
  formal_lane_written_once :
  assert property (write && counting |-> !lanes_written[write_lane])
  else $error("loop wrote a lane twice in one pass");

  formal_pass_complete :
  assert property (take && learning && counting |-> lanes_written == '1)
  else $error("zero-sum pass started before every lane of the vector was written");

  // The last fill pass wrote every lane, so its values are the vector
  formal_fill_sums_zero :
  assert property (fill_done && learning && counting |->
                   lanes_written == '1 && pass_total(pass_values) == 0)
  else $error("zero-sum fill returned a vector that does not sum to zero");

  clamped_fill_seen :
  cover property (fill_done && learning && clamped && counting);

  // A frozen skew loop copies its active values, which the host may have
  // loaded anywhere in the field
  value_in_range :
  assert property (write |-> (kind == CoefOffset ? value >= OffsetLow && value <= OffsetHigh :
                              kind == CoefGain || !learning ? value >= CoefLow && value <= CoefHigh :
                              value >= SkewLow && value <= SkewHigh))
  else $error("loop wrote a value outside its coefficient range");

endmodule
