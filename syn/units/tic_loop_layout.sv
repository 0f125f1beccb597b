// Loop engine with flat ports for its layout and proofs

module tic_loop_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cal_cfg_t cal_cfg,

    input logic ctrl_track,
    input logic ctrl_soft_reset,
    input logic ctrl_acc_start,

    input logic stat_done,
    output logic stat_ram_req,
    output logic stat_ram_we,
    output logic [LaneIdxWidth-1:0] stat_ram_lane,
    output lane_stat_t stat_ram_wdata,
    input logic stat_ram_gnt,
    input lane_stat_t stat_ram_rdata,
    output logic stat_mul_valid,
    output logic [MulWidth-1:0] stat_mul_a,
    output logic [MulWidth-1:0] stat_mul_b,
    input logic [ProductWidth-1:0] stat_mul_product,

    output logic seq_commit_req,
    input logic seq_commit_take,
    output logic seq_mode_hold,
    output logic seq_update_busy,
    output logic seq_rd_req,
    output logic seq_rd_active,
    output coef_kind_e seq_rd_kind,
    output logic [LaneIdxWidth-1:0] seq_rd_lane,
    input logic seq_rd_grant,
    input logic [CoefWidth-1:0] seq_rd_data,
    output logic seq_wr_en,
    output coef_kind_e seq_wr_kind,
    output logic [LaneIdxWidth-1:0] seq_wr_lane,
    output logic [CoefWidth-1:0] seq_wr_data,
    input logic seq_restore_commit,

    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    output health_t [NumLoops-1:0] health,
    output logic [31:0] update_count,
    output logic [NumLoops-1:0][GearWidth-1:0] gear,
    output logic update_done_event,
    output logic [NumLoops-1:0] converged_event,
    output logic [NumLoops-1:0] diverged_event,
    output logic starved_event
);

  tic_cal_ctrl_if ctrl ();
  tic_stat_loop_if stat ();
  tic_loop_if seq ();

  assign ctrl.track = ctrl_track;
  assign ctrl.soft_reset = ctrl_soft_reset;
  assign ctrl.acc_start = ctrl_acc_start;

  // Statistics port
  assign stat.done = stat_done;
  assign stat_ram_req = stat.ram_req;
  assign stat_ram_we = stat.ram_we;
  assign stat_ram_lane = stat.ram_lane;
  assign stat_ram_wdata = stat.ram_wdata;
  assign stat.ram_gnt = stat_ram_gnt;
  assign stat.ram_rdata = stat_ram_rdata;
  assign stat_mul_valid = stat.mul_valid;
  assign stat_mul_a = stat.mul_a;
  assign stat_mul_b = stat.mul_b;
  assign stat.mul_product = stat_mul_product;

  // Sequencer port
  assign seq_commit_req = seq.commit_req;
  assign seq.commit_take = seq_commit_take;
  assign seq_mode_hold = seq.mode_hold;
  assign seq_update_busy = seq.update_busy;
  assign seq_rd_req = seq.rd_req;
  assign seq_rd_active = seq.rd_active;
  assign seq_rd_kind = seq.rd_kind;
  assign seq_rd_lane = seq.rd_lane;
  assign seq.rd_grant = seq_rd_grant;
  assign seq.rd_data = seq_rd_data;
  assign seq_wr_en = seq.wr_en;
  assign seq_wr_kind = seq.wr_kind;
  assign seq_wr_lane = seq.wr_lane;
  assign seq_wr_data = seq.wr_data;
  assign seq.restore_commit = seq_restore_commit;

  tic_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .cal_cfg(cal_cfg),
      .ctrl(ctrl),
      .stat(stat),
      .seq(seq),
      .lane_sum(lane_sum),
      .word_count(word_count),
      .clip_count(clip_count),
      .conc_blocks(conc_blocks),
      .conc_sum(conc_sum),
      .conc_square(conc_square),
      .health(health),
      .update_count(update_count),
      .gear(gear),
      .update_done_event(update_done_event),
      .converged_event(converged_event),
      .diverged_event(diverged_event),
      .starved_event(starved_event)
  );

endmodule
