// Good flags, hold-offs, tap alignment and the concentration detector

module tic_qualifier_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic rx_window,
    input logic agc_step,
    input logic [HoldoffWidth-1:0] rx_holdoff,
    input logic [HoldoffWidth-1:0] agc_holdoff,
    input logic soft_reset,
    input logic restart,
    input logic good,
    input logic qualified,
    input logic window_ok,
    input logic tap_valid,
    input logic average_valid,
    input logic square_busy,
    input logic [ConcBlockWidth-1:0] conc_blocks
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned CycleWidth = 64;
  localparam int unsigned TapDistance = Latency - DecisionDelay;
  localparam int unsigned SquareCyclesMax = ConcMagnitudeWidth + 1;

  // Hold-offs as the first free cycle in absolute time, an independent
  // formulation of the qualifier's down-counters
  logic [CycleWidth-1:0] now;
  logic rx_previous;
  logic [CycleWidth-1:0] rx_free;
  logic [CycleWidth-1:0] agc_free;
  logic [CycleWidth-1:0] rx_free_now;
  logic [CycleWidth-1:0] agc_free_now;
  logic rx_edge;
  logic good_expected;

  assign rx_edge = rx_window && !rx_previous;
  assign rx_free_now = rx_edge && now + CycleWidth'(rx_holdoff) > rx_free ?
      now + CycleWidth'(rx_holdoff) : rx_free;
  assign agc_free_now = agc_step && now + CycleWidth'(agc_holdoff) > agc_free ?
      now + CycleWidth'(agc_holdoff) : agc_free;
  assign good_expected = adc_valid && rx_window && now >= rx_free_now && now >= agc_free_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      rx_previous <= 1'b0;
      rx_free <= '0;
      agc_free <= '0;
    end else begin
      now <= now + 1'b1;
      rx_previous <= rx_window && !soft_reset;
      rx_free <= rx_free_now;
      agc_free <= agc_free_now;
    end
  end

  good_follows_holdoffs :
  assert property (good == good_expected)
  else $error("good flag disagrees with adc_valid, rx_window and the hold-offs");

  // The qualifier's flags of word n in cycle n+3 meet the tap of word n in
  // cycle n+6, so a qualified word must show a valid tap three cycles later
  qualified_on_valid_tap :
  assert property (qualified |-> ##TapDistance tap_valid)
  else $error("qualified word without a valid tap word");

  window_on_valid_taps :
  assert property (window_ok |-> qualified ##TapDistance tap_valid ##1 tap_valid)
  else $error("kept window without two valid tap words");

  // Concentration detector
  blocks_in_range :
  assert property (conc_blocks <= ConcBlockWidth'(1 << ConcBlocksLog))
  else $error("more than 1024 concentration blocks");

  squarer_free_for_next_block :
  assert property (average_valid |-> !square_busy)
  else $error("block average arrived while the squarer was busy");

  squarer_bounded :
  assert property (disable iff (!rst_n || restart)
      average_valid |=> ##[0:SquareCyclesMax] !square_busy)
  else $error("block square took too long");

  hold_off_seen :
  cover property (rx_edge && rx_holdoff != '0 ##1 rx_window [* 4]);

endmodule
