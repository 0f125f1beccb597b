// Sequencer to calibration side: mode in force and accumulation starts
//
// track is high in every cycle in which the mode in force is TRACK.
// soft_reset is the one-cycle pulse in the cycle at whose end the soft reset
// acts. acc_start is high in cycle r when an accumulation starts in r: the
// mode in force becomes TRACK at the end of r, a soft reset acts at the end
// of r with TRACK in force after it, or the loop's commit takes effect in r.

interface tic_cal_ctrl_if;

  logic track;
  logic soft_reset;
  logic acc_start;

  modport seq(output track, output soft_reset, output acc_start);

  modport cal(input track, input soft_reset, input acc_start);
endinterface
