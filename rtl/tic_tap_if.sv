// Statistics tap from the correction path to the calibration side
//
// One corrected output cycle per clock, reduced to 13 bits and saturated
// symmetrically, with the raw clip flag of the same input cycle.

interface tic_tap_if;
  import tic_pkg::*;

  logic valid;
  logic clip;
  logic [NumLanes-1:0][TapWidth-1:0] sample;

  modport source(output valid, output clip, output sample);

  modport sink(input valid, input clip, input sample);
endinterface
