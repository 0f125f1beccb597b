// Latency, reset flush, tap and coefficient alignment of the correction path

module tic_datapath_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [NumLanes*SampleWidth-1:0] adc_data,
    input logic out_valid,
    input logic [NumLanes*OutWidth-1:0] out_data,
    input logic tap_valid,
    input logic tap_clip,
    input logic [NumLanes-1:0][TapWidth-1:0] tap_sample,

    // Coefficient bus and the coefficients as applied by the lanes, offset
    // and gain in stage 1 and skew in stage 4
    input logic [NumLanes-1:0][OffsetWidth-1:0] coef_offset,
    input logic [NumLanes-1:0][  GainWidth-1:0] coef_gain,
    input logic [NumLanes-1:0][  SkewWidth-1:0] coef_skew,
    input logic [NumLanes-1:0][OffsetWidth-1:0] offset_applied,
    input logic [NumLanes-1:0][  GainWidth-1:0] gain_applied,
    input logic [NumLanes-1:0][  SkewWidth-1:0] skew_applied
);

  default clocking @(posedge clk);
  endclocking

  localparam int unsigned RunWidth = $clog2(Latency + 1);

  logic reset_seen;
  logic [RunWidth-1:0] run;
  logic [NumLanes-1:0][OutWidth-1:0] y;
  logic [NumLanes-1:0][TapWidth-1:0] tap_expected;

  // The checks after reset wait for the first reset, and run counts the
  // cycles since rst_n was last low, up to the latency.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      run <= '0;
    end else if (run < RunWidth'(Latency)) begin
      run <= run + 1'b1;
    end
  end

  logic valid_expected;
  logic outputs_unknown;

  assign valid_expected  = run == RunWidth'(Latency) && $past(adc_valid, Latency);
  assign outputs_unknown = $isunknown({out_valid, out_data, tap_valid, tap_clip, tap_sample});

  // Reset flush. Every edge that samples rst_n low clears the outputs.
  outputs_cleared_by_reset :
  assert property (!rst_n |=> !out_valid && out_data == '0 && !tap_valid && !tap_clip
      && tap_sample == '0)
  else $error("output not cleared by the reset");

  outputs_known_in_reset :
  assert property (!rst_n |=> !outputs_unknown)
  else $error("unknown value on out_valid, out_data or the tap during reset");

  // Latency
  valid_latency :
  assert property (disable iff (!rst_n) reset_seen |-> out_valid == valid_expected)
  else $error("out_valid is not adc_valid delayed by %0d cycles", Latency);

  outputs_known :
  assert property (disable iff (!rst_n) reset_seen |-> !outputs_unknown)
  else $error("unknown value on out_valid, out_data or the tap");

  data_zero_when_invalid :
  assert property (disable iff (!rst_n) reset_seen && !out_valid |-> out_data == '0)
  else $error("out_data non-zero while out_valid is low");

  // Statistics tap
  assign y = out_data;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      if ($signed(y[k]) < OutWidth'(-2 * TapLimit)) begin
        tap_expected[k] = TapWidth'(-TapLimit);
      end else begin
        tap_expected[k] = TapWidth'($signed(y[k]) >>> 1);
      end
    end
  end

  tap_follows_output :
  assert property (disable iff (!rst_n) reset_seen |-> tap_valid == out_valid
      && tap_sample == tap_expected)
  else $error("tap does not follow the output word");

  tap_clip_valid :
  assert property (disable iff (!rst_n) reset_seen && tap_clip |-> tap_valid)
  else $error("tap clip flag on an invalid word");

  // Zero coefficients give exactly 4x, whatever the neighbouring words hold,
  // because a zero skew takes nothing from the derivative
  logic [NumLanes-1:0][OutWidth-1:0] quadrupled;
  logic front_zero;
  logic skew_zero;
  logic identity;

  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      quadrupled[k] = {adc_data[k*SampleWidth+:SampleWidth], 2'b00};
    end
  end

  assign front_zero = $past(coef_offset == '0 && coef_gain == '0, Latency - StageGain);
  assign skew_zero  = $past(coef_skew == '0, Latency - StageSkewProduct);
  assign identity   = out_valid && front_zero && skew_zero;

  zero_coefficients_give_4x :
  assert property (disable iff (!rst_n) identity |-> out_data == $past(quadrupled, Latency))
  else $error("zero coefficients do not give exactly 4x");

  zero_coefficients_seen :
  cover property (disable iff (!rst_n) identity && out_data != '0);

  // Every lane applies the bus value of the current cycle, so all sixteen
  // lanes move to a new set on the same word
  lanes_read_bus :
  assert property (disable iff (!rst_n) offset_applied == coef_offset
      && gain_applied == coef_gain && skew_applied == coef_skew)
  else $error("a lane applies coefficients from another cycle");

  // Offsets and gains and the skews of one set reach the same word. A change
  // of the applied offsets or gains in cycle t starts a new set with word
  // t-1, and a change of the applied skews with word t-4, so we carry the
  // first marker down to stage 4 to meet the second. A set may change only
  // one kind, but the bank spaces a commit from any other change by more than
  // three words, and the two changes of one BYPASS toggle share their kinds.
  // A change that finds no partner in its own word must therefore not find an
  // unpartnered change of the other kind in the three words before it.
  logic set_change;
  logic skew_change;
  logic [SkewCommitDelay:1] set_history;
  logic set_alone;
  logic skew_alone;
  logic [SkewCommitDelay:1] set_alone_history;
  logic [SkewCommitDelay:1] skew_alone_history;

  assign set_change  = {offset_applied, gain_applied} != $past({offset_applied, gain_applied});
  assign skew_change = skew_applied != $past(skew_applied);
  assign set_alone   = set_history[SkewCommitDelay] && !skew_change;
  assign skew_alone  = skew_change && !set_history[SkewCommitDelay];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_history <= '0;
      set_alone_history <= '0;
      skew_alone_history <= '0;
    end else begin
      set_history <= {set_history[SkewCommitDelay-1:1], set_change};
      set_alone_history <= {set_alone_history[SkewCommitDelay-1:1], set_alone};
      skew_alone_history <= {skew_alone_history[SkewCommitDelay-1:1], skew_alone};
    end
  end

  set_without_skew_partner :
  assert property (disable iff (!rst_n) set_alone |-> skew_alone_history == '0)
  else $error("skews switched on an earlier word than the offsets and gains");

  skew_without_set_partner :
  assert property (disable iff (!rst_n) skew_alone |-> set_alone_history == '0)
  else $error("skews switched on a later word than the offsets and gains");

  set_switch_seen :
  cover property (disable iff (!rst_n) set_history[SkewCommitDelay] && skew_change);

endmodule
