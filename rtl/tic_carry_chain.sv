// Carry out of a + b + carry_in, one majority module per bit
//
// With b inverted this is a comparator: the carry out of a + ~b is set
// exactly when a > b, and of a + ~b + 1 when a >= b. Like tic_ripple_add,
// the chain is built from kept modules so synthesis does not widen it.

module tic_carry_chain #(
    parameter int unsigned Width = 12
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic             carry_out
);

  logic [Width:0] carry;

  assign carry[0] = carry_in;

  for (genvar i = 0; i < Width; i++) begin : g_bit
    tic_majority u_bit (
        .a(a[i]),
        .b(b[i]),
        .c(carry[i]),
        .majority(carry[i+1])
    );
  end

  assign carry_out = carry[Width];

endmodule
