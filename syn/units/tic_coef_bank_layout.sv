// Coefficient bank with flat ports for its layout and proofs

module tic_coef_bank_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic bank_wr_en,
    input coef_kind_e bank_wr_kind,
    input logic [LaneIdxWidth-1:0] bank_wr_lane,
    input logic [CoefWidth-1:0] bank_wr_data,
    input logic bank_rd_active,
    input coef_kind_e bank_rd_kind,
    input logic [LaneIdxWidth-1:0] bank_rd_lane,
    output logic [CoefWidth-1:0] bank_rd_data,
    input logic bank_commit,
    input logic bank_reload,
    input logic bank_bypass,
    output logic bank_busy,

    output logic [NumLanes-1:0][OffsetWidth-1:0] coef_offset,
    output logic [NumLanes-1:0][GainWidth-1:0] coef_gain,
    output logic [NumLanes-1:0][SkewWidth-1:0] coef_skew
);

  tic_bank_if bank ();
  tic_coef_if coef ();

  assign bank.wr_en = bank_wr_en;
  assign bank.wr_kind = bank_wr_kind;
  assign bank.wr_lane = bank_wr_lane;
  assign bank.wr_data = bank_wr_data;
  assign bank.rd_active = bank_rd_active;
  assign bank.rd_kind = bank_rd_kind;
  assign bank.rd_lane = bank_rd_lane;
  assign bank.commit = bank_commit;
  assign bank.reload = bank_reload;
  assign bank.bypass = bank_bypass;
  assign bank_rd_data = bank.rd_data;
  assign bank_busy = bank.busy;

  assign coef_offset = coef.offset;
  assign coef_gain = coef.gain;
  assign coef_skew = coef.skew;

  tic_coef_bank u_coef_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank),
      .coef (coef)
  );

endmodule
