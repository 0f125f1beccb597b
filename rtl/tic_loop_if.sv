// Loop engine to sequencer: bank access, commit request and mode hold
//
// The loop reads coefficients through the bank's read port when rd_grant is
// high (rd_data in the same cycle) and writes the shadow copy through the
// bank's write port. commit_take is high in the cycle a in which the
// requested commit takes effect. mode_hold keeps the mode in force and
// update_busy drives STATUS.UPDATE_BUSY. restore_commit marks the decision
// cycle of a RESTORE whose CRC matched.

interface tic_loop_if;
  import tic_pkg::*;

  logic commit_req;
  logic commit_take;
  logic mode_hold;
  logic update_busy;

  logic rd_req;
  logic rd_active;
  coef_kind_e rd_kind;
  logic [LaneIdxWidth-1:0] rd_lane;
  logic rd_grant;
  logic [CoefWidth-1:0] rd_data;

  logic wr_en;
  coef_kind_e wr_kind;
  logic [LaneIdxWidth-1:0] wr_lane;
  logic [CoefWidth-1:0] wr_data;

  logic restore_commit;

  modport seq(
      input commit_req,
      output commit_take,
      input mode_hold,
      input update_busy,
      input rd_req,
      input rd_active,
      input rd_kind,
      input rd_lane,
      output rd_grant,
      output rd_data,
      input wr_en,
      input wr_kind,
      input wr_lane,
      input wr_data,
      output restore_commit
  );

  modport loop(
      output commit_req,
      input commit_take,
      output mode_hold,
      output update_busy,
      output rd_req,
      output rd_active,
      output rd_kind,
      output rd_lane,
      input rd_grant,
      input rd_data,
      output wr_en,
      output wr_kind,
      output wr_lane,
      output wr_data,
      input restore_commit
  );
endinterface
