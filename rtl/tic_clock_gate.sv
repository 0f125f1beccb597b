// Clock gate with the enable latched while the clock is low
//
// The synthesis build takes the platform's integrated clock gate cell. Every
// other build models it as a latch and an AND gate, which the elaboration
// check accepts as the one intended latch of the design.

module tic_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef TIC_ASAP7_CELLS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

`else

  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable;
  end

  assign gated_clk = clk && enable_latched;

`endif

endmodule
