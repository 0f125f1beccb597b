// CRC-32 over 16-bit words, most significant bit first
//
// The register restarts from CrcInit whenever clear is high and takes one
// word per cycle while step is high. The polynomial is not reflected and the
// result is not inverted, so crc is the value the host compares directly.

module tic_crc
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic step,
    input logic [15:0] data,
    output logic [31:0] crc
);

  // Sixteen bit steps of the serial divider, unrolled
  function automatic logic [31:0] crc_word(input logic [31:0] state, input logic [15:0] word);
    logic [31:0] remainder;
    remainder = state;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (remainder[31] ^ word[bit_index]) remainder = {remainder[30:0], 1'b0} ^ CrcPoly;
      else remainder = {remainder[30:0], 1'b0};
    end
    return remainder;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) crc <= CrcInit;
    else if (step) crc <= crc_word(crc, data);
  end

endmodule
