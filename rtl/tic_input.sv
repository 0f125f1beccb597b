// Input register of the correction path

module tic_input
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic adc_valid,
    input logic [NumLanes*SampleWidth-1:0] adc_data,

    output logic [NumLanes-1:0][SampleWidth-1:0] x,
    output logic valid,
    output logic clip
);

  logic accept;
  logic [NumLanes-1:0] lane_clip;

  // Words are zeroed while invalid and during reset, so the reset flushes
  // the data pipeline without a reset on the data registers.
  assign accept = adc_valid && rst_n;

  // Raw clip codes
  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      lane_clip[k] = (adc_data[k*SampleWidth+:SampleWidth] == SampleWidth'(SampleMin))
          || (adc_data[k*SampleWidth+:SampleWidth] == SampleWidth'(SampleMax));
    end
  end

  always_ff @(posedge clk) begin
    x <= accept ? adc_data : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      clip  <= 1'b0;
    end else begin
      valid <= adc_valid;
      clip  <= adc_valid && (|lane_clip);
    end
  end

endmodule
