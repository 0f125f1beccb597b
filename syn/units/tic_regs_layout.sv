// Register block with flat ports for a layout of its own

module tic_regs_layout
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ApbAddrWidth-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [ApbStrbWidth-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic pready,
    output logic pslverr,

    output mode_e host_mode_req,
    output logic [NumCmds-1:0] host_cmd,
    output logic [31:0] host_restore_crc,
    output logic host_coef_wr,
    output logic host_coef_rd_active,
    output coef_kind_e host_coef_kind,
    output logic [LaneIdxWidth-1:0] host_coef_lane,
    output logic [CoefWidth-1:0] host_coef_wdata,
    input logic [CoefWidth-1:0] host_coef_rdata,
    input logic host_coef_busy,
    input mode_e host_mode,
    input logic host_commit_busy,
    input logic host_commit_start,
    input logic host_restore_busy,
    input logic host_update_busy,
    input logic host_snap_lock,
    input logic host_snap_valid,
    input logic [31:0] host_snap_crc,
    input logic host_restore_error,
    input logic host_soft_reset,

    output logic stat_rd_req,
    output logic [StatIndexWidth-1:0] stat_rd_index,
    input logic stat_rd_ack,
    input logic [ApbDataWidth-1:0] stat_rd_rdata,

    output cal_cfg_t cal_cfg,
    input cal_status_t cal_status,
    output logic irq
);

  tic_apb_if apb ();
  tic_host_if host ();
  tic_stat_rd_if stat_rd ();

  // APB pins
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // Host requests and status
  assign host_mode_req = host.mode_req;
  assign host_cmd = host.cmd;
  assign host_restore_crc = host.restore_crc;
  assign host_coef_wr = host.coef_wr;
  assign host_coef_rd_active = host.coef_rd_active;
  assign host_coef_kind = host.coef_kind;
  assign host_coef_lane = host.coef_lane;
  assign host_coef_wdata = host.coef_wdata;
  assign host.coef_rdata = host_coef_rdata;
  assign host.coef_busy = host_coef_busy;
  assign host.mode = host_mode;
  assign host.commit_busy = host_commit_busy;
  assign host.commit_start = host_commit_start;
  assign host.restore_busy = host_restore_busy;
  assign host.update_busy = host_update_busy;
  assign host.snap_lock = host_snap_lock;
  assign host.snap_valid = host_snap_valid;
  assign host.snap_crc = host_snap_crc;
  assign host.restore_error = host_restore_error;
  assign host.soft_reset = host_soft_reset;

  assign stat_rd_req = stat_rd.req;
  assign stat_rd_index = stat_rd.index;
  assign stat_rd.ack = stat_rd_ack;
  assign stat_rd.rdata = stat_rd_rdata;

  tic_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .host(host),
      .stat_rd(stat_rd),
      .cal_cfg(cal_cfg),
      .cal_status(cal_status),
      .irq(irq)
  );

endmodule
