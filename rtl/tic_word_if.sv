// Qualifier to capture and lane sums: word flags and the registered tap
//
// qualified and window_ok describe word n in cycle n+3: words n-1 to n+1 are
// good, and for window_ok words n-1 to n+2. sample and clip hold the tap of
// word n in cycle n+7, and counted, from the capture, marks that word as
// qualified and part of the accumulation in the same cycle.

interface tic_word_if;
  import tic_pkg::*;

  logic qualified;
  logic window_ok;
  logic [NumLanes-1:0][TapWidth-1:0] sample;
  logic clip;
  logic counted;

  modport qualifier(output qualified, output window_ok, output sample, output clip, input counted);

  modport capture(input qualified, input window_ok, input sample, input clip, output counted);

  modport sums(input sample, input counted);
endinterface
