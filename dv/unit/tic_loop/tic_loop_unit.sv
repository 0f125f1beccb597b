// Unit testbench top of the loop engine, with flat ports for Verilator

module tic_loop_unit
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration, one port per field and loop
    input logic [4:0] cfg_log_windows,
    input logic [NumLoops-1:0] cfg_loop_enable,
    input logic [NumLoops*5-1:0] cfg_shift_start,
    input logic [NumLoops*5-1:0] cfg_shift_final,
    input logic [NumLoops*8-1:0] cfg_gear_updates,
    input logic [NumLoops*5-1:0] cfg_leak_shift,
    input logic [NumLoops*16-1:0] cfg_step_max,
    input logic [11:0] cfg_qual_level,
    input logic [23:0] cfg_power_floor,
    input logic [4:0] cfg_clip_shift,
    input logic [4:0] cfg_spread_shift,
    input logic [4:0] cfg_nyquist_shift,
    input logic [4:0] cfg_dc_shift,
    input logic [4:0] cfg_conc_shift,
    input logic [15:0] cfg_agc_holdoff,
    input logic [15:0] cfg_rx_holdoff,
    input logic [StarveLimitWidth-1:0] cfg_starve_limit,
    input logic [ThresholdWidth-1:0] cfg_conv_threshold,
    input logic [MonitorRunWidth-1:0] cfg_conv_count,
    input logic [ThresholdWidth-1:0] cfg_div_threshold,
    input logic [MonitorRunWidth-1:0] cfg_div_count,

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
    output logic [1:0] rd_kind,
    output logic [LaneIdxWidth-1:0] rd_lane,
    input logic rd_grant,
    input logic [CoefWidth-1:0] rd_data,
    output logic wr_en,
    output logic [1:0] wr_kind,
    output logic [LaneIdxWidth-1:0] wr_lane,
    output logic [CoefWidth-1:0] wr_data,
    input logic restore_commit,

    // Statistics engine
    input logic done,
    output logic ram_req,
    output logic ram_we,
    output logic [LaneIdxWidth-1:0] ram_lane,
    output logic [PowerSumWidth-1:0] ram_wdata_power,
    output logic [PairSumWidth-1:0] ram_wdata_pair,
    input logic ram_gnt,
    input logic [PowerSumWidth-1:0] ram_rdata_power,
    input logic [PairSumWidth-1:0] ram_rdata_pair,
    output logic mul_valid,
    output logic [MulWidth-1:0] mul_a,
    output logic [MulWidth-1:0] mul_b,
    input logic [ProductWidth-1:0] mul_product,

    // Lane sums and concentration detector
    input logic [NumLanes*LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    // Status and events
    output logic [NumLoops*$bits(health_t)-1:0] health,
    output logic [31:0] update_count,
    output logic [NumLoops*GearWidth-1:0] gear,
    output logic update_done_event,
    output logic [NumLoops-1:0] converged_event,
    output logic [NumLoops-1:0] diverged_event,
    output logic starved_event
);

  tic_cal_ctrl_if ctrl ();
  tic_stat_loop_if stat ();
  tic_loop_if seq ();

  cal_cfg_t cal_cfg;
  health_t [NumLoops-1:0] loop_health;
  logic [NumLoops-1:0][GearWidth-1:0] loop_gear;

  // Configuration
  always_comb begin
    cal_cfg = '0;
    cal_cfg.log_windows = cfg_log_windows;
    cal_cfg.loop_enable = cfg_loop_enable;
    for (int loop = 0; loop < NumLoops; loop++) begin
      cal_cfg.step[loop].shift_start = cfg_shift_start[5*loop+:5];
      cal_cfg.step[loop].shift_final = cfg_shift_final[5*loop+:5];
      cal_cfg.step[loop].gear_updates = cfg_gear_updates[8*loop+:8];
      cal_cfg.step[loop].leak_shift = cfg_leak_shift[5*loop+:5];
      cal_cfg.step_max[loop] = cfg_step_max[16*loop+:16];
    end
    cal_cfg.qual_level = cfg_qual_level;
    cal_cfg.power_floor = cfg_power_floor;
    cal_cfg.clip_shift = cfg_clip_shift;
    cal_cfg.spread_shift = cfg_spread_shift;
    cal_cfg.nyquist_shift = cfg_nyquist_shift;
    cal_cfg.dc_shift = cfg_dc_shift;
    cal_cfg.conc_shift = cfg_conc_shift;
    cal_cfg.agc_holdoff = cfg_agc_holdoff;
    cal_cfg.rx_holdoff = cfg_rx_holdoff;
    cal_cfg.starve_limit = cfg_starve_limit;
    cal_cfg.conv_threshold = cfg_conv_threshold;
    cal_cfg.conv_count = cfg_conv_count;
    cal_cfg.div_threshold = cfg_div_threshold;
    cal_cfg.div_count = cfg_div_count;
  end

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

  // Statistics engine
  assign stat.done = done;
  assign ram_req = stat.ram_req;
  assign ram_we = stat.ram_we;
  assign ram_lane = stat.ram_lane;
  assign ram_wdata_power = stat.ram_wdata.power;
  assign ram_wdata_pair = stat.ram_wdata.pair;
  assign stat.ram_gnt = ram_gnt;
  assign stat.ram_rdata = '{pair: ram_rdata_pair, power: ram_rdata_power};
  assign mul_valid = stat.mul_valid;
  assign mul_a = stat.mul_a;
  assign mul_b = stat.mul_b;
  assign stat.mul_product = mul_product;

  // Status
  assign health = loop_health;
  assign gear = loop_gear;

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
      .health(loop_health),
      .update_count(update_count),
      .gear(loop_gear),
      .update_done_event(update_done_event),
      .converged_event(converged_event),
      .diverged_event(diverged_event),
      .starved_event(starved_event)
  );

endmodule
