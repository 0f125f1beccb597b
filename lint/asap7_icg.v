// Port view of the ASAP7 clock gate cell for the synthesis-build lint, with
// the pins of ICGx1_ASAP7_75t_R in the platform's Liberty files

module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule
