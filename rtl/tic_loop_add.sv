// Carry-select adder of the loop engine, built from ripple blocks
//
// The lowest block ripples from carry_in, and every block above it is
// formed twice, for a carry in of zero and of one, and picked by the carry
// of the block below. A 78-bit add then takes the delay of one block and a
// multiplexer per block, at a little over twice the cells of a ripple chain
// and well under those of the prefix adder the mapper would build.

module tic_loop_add #(
    parameter int unsigned Width = 78,
    parameter int unsigned BlockWidth = 26
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned Blocks = (Width + BlockWidth - 1) / BlockWidth;
  localparam int unsigned LowWidth = Width - (Blocks - 1) * BlockWidth;

  logic [Blocks:0] carry;

  assign carry[0] = carry_in;

  // Lowest block, which also takes any remainder of the width
  tic_ripple_add #(
      .Width(LowWidth)
  ) u_low (
      .a(a[LowWidth-1:0]),
      .b(b[LowWidth-1:0]),
      .carry_in(carry_in),
      .sum(sum[LowWidth-1:0]),
      .carry_out(carry[1])
  );

  for (genvar k = 1; k < Blocks; k++) begin : g_block
    localparam int unsigned Lsb = LowWidth + (k - 1) * BlockWidth;

    logic [BlockWidth-1:0] sum_zero;
    logic [BlockWidth-1:0] sum_one;
    logic carry_zero;
    logic carry_one;

    tic_ripple_add #(
        .Width(BlockWidth)
    ) u_zero (
        .a(a[Lsb+:BlockWidth]),
        .b(b[Lsb+:BlockWidth]),
        .carry_in(1'b0),
        .sum(sum_zero),
        .carry_out(carry_zero)
    );

    tic_ripple_add #(
        .Width(BlockWidth)
    ) u_one (
        .a(a[Lsb+:BlockWidth]),
        .b(b[Lsb+:BlockWidth]),
        .carry_in(1'b1),
        .sum(sum_one),
        .carry_out(carry_one)
    );

    assign sum[Lsb+:BlockWidth] = carry[k] ? sum_one : sum_zero;
    assign carry[k+1] = carry[k] ? carry_one : carry_zero;
  end

  logic unused_carry;
  assign unused_carry = carry[Blocks];

endmodule
