// Mode sequencer with flat ports for its layout and proofs

module tic_seq_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mode_e host_mode_req,
    input logic [NumCmds-1:0] host_cmd,
    input logic [31:0] host_restore_crc,
    input logic host_coef_wr,
    input logic host_coef_rd_active,
    input coef_kind_e host_coef_kind,
    input logic [LaneIdxWidth-1:0] host_coef_lane,
    input logic [CoefWidth-1:0] host_coef_wdata,
    output logic [CoefWidth-1:0] host_coef_rdata,
    output logic host_coef_busy,
    output mode_e host_mode,
    output logic host_commit_busy,
    output logic host_commit_start,
    output logic host_restore_busy,
    output logic host_update_busy,
    output logic host_snap_lock,
    output logic host_snap_valid,
    output logic [31:0] host_snap_crc,
    output logic host_restore_error,
    output logic host_soft_reset,

    output logic bank_wr_en,
    output coef_kind_e bank_wr_kind,
    output logic [LaneIdxWidth-1:0] bank_wr_lane,
    output logic [CoefWidth-1:0] bank_wr_data,
    output logic bank_rd_active,
    output coef_kind_e bank_rd_kind,
    output logic [LaneIdxWidth-1:0] bank_rd_lane,
    input logic [CoefWidth-1:0] bank_rd_data,
    output logic bank_commit,
    output logic bank_reload,
    output logic bank_bypass,
    input logic bank_busy,

    output logic cal_ctrl_track,
    output logic cal_ctrl_soft_reset,
    output logic cal_ctrl_acc_start,

    input logic loop_commit_req,
    output logic loop_commit_take,
    input logic loop_mode_hold,
    input logic loop_update_busy,
    input logic loop_rd_req,
    input logic loop_rd_active,
    input coef_kind_e loop_rd_kind,
    input logic [LaneIdxWidth-1:0] loop_rd_lane,
    output logic loop_rd_grant,
    output logic [CoefWidth-1:0] loop_rd_data,
    input logic loop_wr_en,
    input coef_kind_e loop_wr_kind,
    input logic [LaneIdxWidth-1:0] loop_wr_lane,
    input logic [CoefWidth-1:0] loop_wr_data,
    output logic loop_restore_commit
);

  tic_host_if host ();
  tic_bank_if bank ();
  tic_cal_ctrl_if cal_ctrl ();
  tic_loop_if loop ();

  // Host requests and status
  assign host.mode_req = host_mode_req;
  assign host.cmd = host_cmd;
  assign host.restore_crc = host_restore_crc;
  assign host.coef_wr = host_coef_wr;
  assign host.coef_rd_active = host_coef_rd_active;
  assign host.coef_kind = host_coef_kind;
  assign host.coef_lane = host_coef_lane;
  assign host.coef_wdata = host_coef_wdata;
  assign host_coef_rdata = host.coef_rdata;
  assign host_coef_busy = host.coef_busy;
  assign host_mode = host.mode;
  assign host_commit_busy = host.commit_busy;
  assign host_commit_start = host.commit_start;
  assign host_restore_busy = host.restore_busy;
  assign host_update_busy = host.update_busy;
  assign host_snap_lock = host.snap_lock;
  assign host_snap_valid = host.snap_valid;
  assign host_snap_crc = host.snap_crc;
  assign host_restore_error = host.restore_error;
  assign host_soft_reset = host.soft_reset;

  // Bank port
  assign bank_wr_en = bank.wr_en;
  assign bank_wr_kind = bank.wr_kind;
  assign bank_wr_lane = bank.wr_lane;
  assign bank_wr_data = bank.wr_data;
  assign bank_rd_active = bank.rd_active;
  assign bank_rd_kind = bank.rd_kind;
  assign bank_rd_lane = bank.rd_lane;
  assign bank.rd_data = bank_rd_data;
  assign bank_commit = bank.commit;
  assign bank_reload = bank.reload;
  assign bank_bypass = bank.bypass;
  assign bank.busy = bank_busy;

  assign cal_ctrl_track = cal_ctrl.track;
  assign cal_ctrl_soft_reset = cal_ctrl.soft_reset;
  assign cal_ctrl_acc_start = cal_ctrl.acc_start;

  // Loop engine port
  assign loop.commit_req = loop_commit_req;
  assign loop_commit_take = loop.commit_take;
  assign loop.mode_hold = loop_mode_hold;
  assign loop.update_busy = loop_update_busy;
  assign loop.rd_req = loop_rd_req;
  assign loop.rd_active = loop_rd_active;
  assign loop.rd_kind = loop_rd_kind;
  assign loop.rd_lane = loop_rd_lane;
  assign loop_rd_grant = loop.rd_grant;
  assign loop_rd_data = loop.rd_data;
  assign loop.wr_en = loop_wr_en;
  assign loop.wr_kind = loop_wr_kind;
  assign loop.wr_lane = loop_wr_lane;
  assign loop.wr_data = loop_wr_data;
  assign loop_restore_commit = loop.restore_commit;

  tic_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .host(host),
      .bank(bank),
      .cal_ctrl(cal_ctrl),
      .loop(loop)
  );

endmodule
