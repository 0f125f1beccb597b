// Register block to sequencer: mode request, commands and coefficient access
//
// cmd carries one-cycle pulses in the cycle after the CMD write completes.
// coef_wr is a strobe in the cycle the shadow write completes; the register
// block has already merged the byte strobes into coef_wdata. coef_busy is high
// while a CRC walk or the loop engine holds the bank's read port, so
// coef_rdata does not follow the host's address. commit_start is high in the
// cycle in which the loop's commit takes effect, one cycle before the bank
// shows busy, so the register block holds conflicting writes in it too.

interface tic_host_if;
  import tic_pkg::*;

  mode_e mode_req;
  logic [NumCmds-1:0] cmd;
  logic [31:0] restore_crc;

  logic coef_wr;
  logic coef_rd_active;
  coef_kind_e coef_kind;
  logic [LaneIdxWidth-1:0] coef_lane;
  logic [CoefWidth-1:0] coef_wdata;
  logic [CoefWidth-1:0] coef_rdata;
  logic coef_busy;

  mode_e mode;
  logic commit_busy;
  logic commit_start;
  logic restore_busy;
  logic update_busy;
  logic snap_lock;
  logic snap_valid;
  logic [31:0] snap_crc;
  logic restore_error;
  logic soft_reset;

  modport regs(
      output mode_req,
      output cmd,
      output restore_crc,
      output coef_wr,
      output coef_rd_active,
      output coef_kind,
      output coef_lane,
      output coef_wdata,
      input coef_rdata,
      input coef_busy,
      input mode,
      input commit_busy,
      input commit_start,
      input restore_busy,
      input update_busy,
      input snap_lock,
      input snap_valid,
      input snap_crc,
      input restore_error,
      input soft_reset
  );

  modport seq(
      input mode_req,
      input cmd,
      input restore_crc,
      input coef_wr,
      input coef_rd_active,
      input coef_kind,
      input coef_lane,
      input coef_wdata,
      output coef_rdata,
      output coef_busy,
      output mode,
      output commit_busy,
      output commit_start,
      output restore_busy,
      output update_busy,
      output snap_lock,
      output snap_valid,
      output snap_crc,
      output restore_error,
      output soft_reset
  );
endinterface
