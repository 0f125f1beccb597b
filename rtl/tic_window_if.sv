// Capture to statistics engine: one kept window
//
// start is a one-cycle pulse in cycle n+8 for the window at word n. The
// sixteen samples of word n hold from that cycle, and sample 16 (lane 0 of
// word n+1) from the next, until the next window's capture 32 words later
// at the earliest. first marks the first window of the accumulation and
// last the window that completes it.

interface tic_window_if;
  import tic_pkg::*;

  logic start;
  logic first;
  logic last;
  logic [WindowSamples-1:0][TapWidth-1:0] sample;

  modport capture(output start, output first, output last, output sample);

  modport stats(input start, input first, input last, input sample);
endinterface
