// Majority of three, the bit cell of tic_carry_chain

module tic_majority (
    input  logic a,
    input  logic b,
    input  logic c,
    output logic majority
);

  assign majority = (a & b) | (c & (a | b));

endmodule
