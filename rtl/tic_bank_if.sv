// Sequencer access to the coefficient bank
//
// One shadow write port, one combinational read port over both copies,
// commit and reload strobes. busy covers the commit cycle and the delayed
// skew copy that follows it.

interface tic_bank_if;
  import tic_pkg::*;

  logic wr_en;
  coef_kind_e wr_kind;
  logic [LaneIdxWidth-1:0] wr_lane;
  logic [CoefWidth-1:0] wr_data;

  logic rd_active;
  coef_kind_e rd_kind;
  logic [LaneIdxWidth-1:0] rd_lane;
  logic [CoefWidth-1:0] rd_data;

  logic commit;
  logic reload;
  logic bypass;
  logic busy;

  modport bank(
      input wr_en,
      input wr_kind,
      input wr_lane,
      input wr_data,
      input rd_active,
      input rd_kind,
      input rd_lane,
      output rd_data,
      input commit,
      input reload,
      input bypass,
      output busy
  );

  modport ctrl(
      output wr_en,
      output wr_kind,
      output wr_lane,
      output wr_data,
      output rd_active,
      output rd_kind,
      output rd_lane,
      input rd_data,
      output commit,
      output reload,
      output bypass,
      input busy
  );
endinterface
