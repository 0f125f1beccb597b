// Ripple-carry adder built from one full adder module per bit
//
// Synthesis keeps every module, so each bit maps to its own three cells. Left
// as one block of logic, the chain is rebuilt by the speed-oriented mapper
// into carry lookahead of about twice the cells, although a ripple chain of
// these widths meets the clock.

module tic_ripple_add #(
    parameter int unsigned Width = 32
) (
    input logic [Width-1:0] a,
    input logic [Width-1:0] b,
    input logic carry_in,
    output logic [Width-1:0] sum,
    output logic carry_out
);

  logic [Width:0] carry;

  assign carry[0] = carry_in;

  for (genvar i = 0; i < Width; i++) begin : g_bit
    tic_full_adder u_bit (
        .a(a[i]),
        .b(b[i]),
        .carry_in(carry[i]),
        .sum(sum[i]),
        .carry_out(carry[i+1])
    );
  end

  assign carry_out = carry[Width];

endmodule
