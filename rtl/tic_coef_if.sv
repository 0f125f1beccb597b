// Active coefficients from the bank to the correction path
//
// Offset and gain are read by the gain stage, skew by the skew product
// stage. The bank already lines the skew copy up with the stage distance and
// forces all three to zero in bypass, so the datapath never sees a mode.

interface tic_coef_if;
  import tic_pkg::*;

  logic [NumLanes-1:0][OffsetWidth-1:0] offset;
  logic [NumLanes-1:0][  GainWidth-1:0] gain;
  logic [NumLanes-1:0][  SkewWidth-1:0] skew;

  modport bank(output offset, output gain, output skew);

  modport datapath(input offset, input gain, input skew);
endinterface
