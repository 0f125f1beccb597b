// Loop engine with flat ports for the proofs

module tic_loop_flat
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cal_cfg_t cal_cfg,

    // Sequencer
    input logic track,
    input logic soft_reset,
    input logic acc_start,
    output logic commit_req,
    input logic commit_take,
    output logic mode_hold,
    output logic update_busy,
    output logic rd_req,
    output logic rd_active,
    output coef_kind_e rd_kind,
    output logic [LaneIdxWidth-1:0] rd_lane,
    input logic rd_grant,
    input logic [CoefWidth-1:0] rd_data,
    output logic wr_en,
    output coef_kind_e wr_kind,
    output logic [LaneIdxWidth-1:0] wr_lane,
    output logic [CoefWidth-1:0] wr_data,
    input logic restore_commit,

    // Statistics engine
    input logic done,
    output logic ram_req,
    output logic [LaneIdxWidth-1:0] ram_lane,
    input logic ram_gnt,
    input lane_stat_t ram_rdata,
    output logic mul_valid,
    output logic [MulWidth-1:0] mul_a,
    output logic [MulWidth-1:0] mul_b,
    input logic [ProductWidth-1:0] mul_product,

    // Lane sums and concentration detector
    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    // Status and events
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

  // Sequencer
  assign ctrl.track = track;
  assign ctrl.soft_reset = soft_reset;
  assign ctrl.acc_start = acc_start;

  assign commit_req = seq.commit_req;
  assign seq.commit_take = commit_take;
  assign mode_hold = seq.mode_hold;
  assign update_busy = seq.update_busy;
  assign rd_req = seq.rd_req;
  assign rd_active = seq.rd_active;
  assign rd_kind = seq.rd_kind;
  assign rd_lane = seq.rd_lane;
  assign seq.rd_grant = rd_grant;
  assign seq.rd_data = rd_data;
  assign wr_en = seq.wr_en;
  assign wr_kind = seq.wr_kind;
  assign wr_lane = seq.wr_lane;
  assign wr_data = seq.wr_data;
  assign seq.restore_commit = restore_commit;

  // Statistics engine. The loop never writes the lane RAM.
  assign stat.done = done;
  assign ram_req = stat.ram_req;
  assign ram_lane = stat.ram_lane;
  assign stat.ram_gnt = ram_gnt;
  assign stat.ram_rdata = ram_rdata;
  assign mul_valid = stat.mul_valid;
  assign mul_a = stat.mul_a;
  assign mul_b = stat.mul_b;
  assign stat.mul_product = mul_product;

  logic unused_ram_write;
  assign unused_ram_write = ^{stat.ram_we, stat.ram_wdata};

  tic_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_cfg          (cal_cfg),
      .ctrl             (ctrl),
      .stat             (stat),
      .seq              (seq),
      .lane_sum         (lane_sum),
      .word_count       (word_count),
      .clip_count       (clip_count),
      .conc_blocks      (conc_blocks),
      .conc_sum         (conc_sum),
      .conc_square      (conc_square),
      .health           (health),
      .update_count     (update_count),
      .gear             (gear),
      .update_done_event(update_done_event),
      .converged_event  (converged_event),
      .diverged_event   (diverged_event),
      .starved_event    (starved_event)
  );

endmodule
