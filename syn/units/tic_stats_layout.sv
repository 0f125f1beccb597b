// Statistics engine with flat ports for a layout of its own

module tic_stats_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_track,
    input logic ctrl_soft_reset,
    input logic ctrl_acc_start,

    input logic window_start,
    input logic window_first,
    input logic window_last,
    output logic window_shift,
    input logic [WindowHeads-1:0][TapWidth-1:0] window_head,

    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [NumLanes-1:0][LaneCarryWidth-1:0] lane_carry,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    input logic stat_rd_req,
    input logic [StatIndexWidth-1:0] stat_rd_index,
    output logic stat_rd_ack,
    output logic [ApbDataWidth-1:0] stat_rd_rdata,

    output logic loop_done,
    input logic loop_ram_req,
    input logic loop_ram_we,
    input logic [LaneIdxWidth-1:0] loop_ram_lane,
    input lane_stat_t loop_ram_wdata,
    output logic loop_ram_gnt,
    output lane_stat_t loop_ram_rdata,
    input logic loop_mul_valid,
    input logic [MulWidth-1:0] loop_mul_a,
    input logic [MulWidth-1:0] loop_mul_b,
    output logic [ProductWidth-1:0] loop_mul_product,

    output logic [WindowCountWidth-1:0] window_count
);

  tic_cal_ctrl_if ctrl ();
  tic_window_if window ();
  tic_stat_rd_if stat_rd ();
  tic_stat_loop_if loop ();

  assign ctrl.track = ctrl_track;
  assign ctrl.soft_reset = ctrl_soft_reset;
  assign ctrl.acc_start = ctrl_acc_start;

  assign window.start = window_start;
  assign window.first = window_first;
  assign window.last = window_last;
  assign window_shift = window.shift;
  assign window.head = window_head;

  assign stat_rd.req = stat_rd_req;
  assign stat_rd.index = stat_rd_index;
  assign stat_rd_ack = stat_rd.ack;
  assign stat_rd_rdata = stat_rd.rdata;

  // Loop engine port
  assign loop_done = loop.done;
  assign loop.ram_req = loop_ram_req;
  assign loop.ram_we = loop_ram_we;
  assign loop.ram_lane = loop_ram_lane;
  assign loop.ram_wdata = loop_ram_wdata;
  assign loop_ram_gnt = loop.ram_gnt;
  assign loop_ram_rdata = loop.ram_rdata;
  assign loop.mul_valid = loop_mul_valid;
  assign loop.mul_a = loop_mul_a;
  assign loop.mul_b = loop_mul_b;
  assign loop_mul_product = loop.mul_product;

  tic_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .window(window),
      .lane_sum(lane_sum),
      .lane_carry(lane_carry),
      .word_count(word_count),
      .clip_count(clip_count),
      .conc_blocks(conc_blocks),
      .conc_sum(conc_sum),
      .conc_square(conc_square),
      .stat_rd(stat_rd),
      .loop(loop),
      .window_count(window_count)
  );

endmodule
