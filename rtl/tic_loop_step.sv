// Loop engine step pipeline: dither, shift, clamp, leakage and range
//
// Each launched lane takes its error n' and its active coefficient and, three
// cycles later, leaves its new value v[l] for the shadow bank together with
// the running vector sum T and the largest step. The dither LFSR takes its
// sixteen steps in the launch cycle, so lanes may follow each other in
// consecutive cycles.

module tic_loop_step
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    // Loop settings, held while lanes are in flight
    input logic clear,
    input logic [4:0] shift,
    input logic [15:0] step_max,
    input logic [4:0] leak_shift,
    input logic offset_range,

    input logic launch,
    input logic [LaneIdxWidth-1:0] lane,
    input logic [LoopErrorWidth-1:0] error,
    input logic [CoefWidth-1:0] coef,

    output logic write,
    output logic [LaneIdxWidth-1:0] write_lane,
    output logic [CoefWidth-1:0] write_value,
    output logic [VectorSumWidth-1:0] total,
    output logic [StepWidth-1:0] largest,
    output logic busy
);

  localparam int unsigned SumWidth = 33;
  localparam int unsigned DitherSpan = DitherWidth + 31;
  localparam int unsigned ClampWidth = StepWidth - 1;
  localparam int signed OffsetLow = -(2 ** (OffsetWidth - 1));
  localparam int signed OffsetHigh = 2 ** (OffsetWidth - 1) - 1;
  localparam int signed CoefLow = -(2 ** (GainWidth - 1));
  localparam int signed CoefHigh = 2 ** (GainWidth - 1) - 1;

  logic [DitherWidth-1:0] lfsr;

  logic a_valid;
  logic [LaneIdxWidth-1:0] a_lane;
  logic signed [LoopErrorWidth-1:0] a_error;
  logic signed [CoefWidth-1:0] a_coef;

  logic b_valid;
  logic [LaneIdxWidth-1:0] b_lane;
  logic signed [SumWidth-1:0] b_sum;
  logic signed [CoefWidth-1:0] b_coef;

  logic c_valid;
  logic [LaneIdxWidth-1:0] c_lane;
  logic signed [ClampWidth-1:0] c_step;
  logic signed [CoefWidth-1:0] c_coef;

  logic [DitherSpan-1:0] dither_span;
  logic [SumWidth-1:0] dither;
  logic signed [SumWidth-1:0] sum_shifted;
  logic signed [SumWidth-1:0] step_limit;
  logic signed [ClampWidth-1:0] clamped;
  logic signed [CoefWidth-1:0] leak;
  logic signed [StepWidth-1:0] leaked;
  logic signed [StepWidth-1:0] moved;
  logic signed [StepWidth-1:0] low;
  logic signed [StepWidth-1:0] high;
  logic [StepWidth-1:0] magnitude;

  // Sixteen steps of x^16 + x^14 + x^13 + x^11 + 1
  function automatic logic [DitherWidth-1:0] dither_advance(input logic [DitherWidth-1:0] state);
    logic [DitherWidth-1:0] next;
    next = state;
    for (int step = 0; step < DitherWidth; step++) begin
      next = {next[DitherWidth-2:0], next[15] ^ next[13] ^ next[12] ^ next[10]};
    end
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) lfsr <= DitherSeed;
    else if (launch) lfsr <= dither_advance(lfsr);
  end

  // Stage A: inputs
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
    end else begin
      a_valid <= launch;
      b_valid <= a_valid;
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      a_lane  <= lane;
      a_error <= error;
      a_coef  <= coef;
    end
  end

  // Stage B: n' + d, with d = s >> (16 - SHIFT) or s << (SHIFT - 16)
  assign dither_span = DitherSpan'(lfsr) << shift;
  assign dither = SumWidth'(dither_span[DitherSpan-1:DitherWidth]);

  always_ff @(posedge clk) begin
    b_lane <= a_lane;
    b_coef <= a_coef;
    b_sum  <= SumWidth'(a_error) + signed'(dither);
  end

  // Stage C: shift and clamp to STEP_MAX
  assign sum_shifted = b_sum >>> shift;
  assign step_limit = SumWidth'(step_max);

  always_comb begin
    if (sum_shifted > step_limit) clamped = ClampWidth'(step_limit);
    else if (sum_shifted < -step_limit) clamped = ClampWidth'(-step_limit);
    else clamped = ClampWidth'(sum_shifted);
  end

  always_ff @(posedge clk) begin
    c_lane <= b_lane;
    c_coef <= b_coef;
    c_step <= clamped;
  end

  // Stage D: leakage and the coefficient range
  always_comb begin
    if (leak_shift == '0) leak = '0;
    else leak = c_coef >>> leak_shift;
  end

  assign leaked = StepWidth'(c_step) - StepWidth'(leak);
  assign moved = StepWidth'(c_coef) + leaked;
  assign low = offset_range ? StepWidth'(OffsetLow) : StepWidth'(CoefLow);
  assign high = offset_range ? StepWidth'(OffsetHigh) : StepWidth'(CoefHigh);
  assign magnitude = leaked[StepWidth-1] ? -leaked : leaked;

  always_comb begin
    if (moved < low) write_value = CoefWidth'(low);
    else if (moved > high) write_value = CoefWidth'(high);
    else write_value = CoefWidth'(moved);
  end

  assign write = c_valid;
  assign write_lane = c_lane;

  // Vector sum and largest step of the loop
  always_ff @(posedge clk) begin
    if (clear) begin
      total   <= '0;
      largest <= '0;
    end else if (c_valid) begin
      total <= total + VectorSumWidth'(signed'(write_value));
      if (magnitude > largest) largest <= magnitude;
    end
  end

  assign busy = a_valid || b_valid || c_valid;

  logic unused_dither;
  assign unused_dither = ^dither_span[DitherWidth-1:0];

endmodule
