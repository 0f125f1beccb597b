// Sequencer: safe mode changes and exclusive lock, commit and restore

module tic_seq_formal
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input mode_e mode_req,
    input logic [NumCmds-1:0] cmd,
    input logic [31:0] restore_crc,
    input logic coef_wr,
    input logic coef_rd_active,
    input coef_kind_e coef_kind,
    input logic [LaneIdxWidth-1:0] coef_lane,
    input logic [CoefWidth-1:0] coef_wdata,
    input logic [CoefWidth-1:0] bank_rd_data,
    input logic bank_busy,
    input logic loop_commit_req,
    input logic loop_mode_hold,
    input logic loop_update_busy,
    input logic loop_rd_req,
    input logic loop_rd_active,
    input coef_kind_e loop_rd_kind,
    input logic [LaneIdxWidth-1:0] loop_rd_lane,
    input logic loop_wr_en,
    input coef_kind_e loop_wr_kind,
    input logic [LaneIdxWidth-1:0] loop_wr_lane,
    input logic [CoefWidth-1:0] loop_wr_data
);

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
  logic bank_wr_en;
  coef_kind_e bank_wr_kind;
  logic [LaneIdxWidth-1:0] bank_wr_lane;
  logic [CoefWidth-1:0] bank_wr_data;
  logic bank_rd_active;
  coef_kind_e bank_rd_kind;
  logic [LaneIdxWidth-1:0] bank_rd_lane;
  logic bank_commit;
  logic bank_reload;
  logic bank_bypass;
  logic track;
  logic cal_soft_reset;
  logic acc_start;
  logic loop_commit_take;
  logic loop_rd_grant;
  logic [CoefWidth-1:0] loop_rd_data;
  logic loop_restore_commit;

  tic_seq_layout u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_mode_req(mode_req),
      .host_cmd(cmd),
      .host_restore_crc(restore_crc),
      .host_coef_wr(coef_wr),
      .host_coef_rd_active(coef_rd_active),
      .host_coef_kind(coef_kind),
      .host_coef_lane(coef_lane),
      .host_coef_wdata(coef_wdata),
      .host_coef_rdata(coef_rdata),
      .host_coef_busy(coef_busy),
      .host_mode(mode),
      .host_commit_busy(commit_busy),
      .host_commit_start(commit_start),
      .host_restore_busy(restore_busy),
      .host_update_busy(update_busy),
      .host_snap_lock(snap_lock),
      .host_snap_valid(snap_valid),
      .host_snap_crc(snap_crc),
      .host_restore_error(restore_error),
      .host_soft_reset(soft_reset),
      .bank_wr_en(bank_wr_en),
      .bank_wr_kind(bank_wr_kind),
      .bank_wr_lane(bank_wr_lane),
      .bank_wr_data(bank_wr_data),
      .bank_rd_active(bank_rd_active),
      .bank_rd_kind(bank_rd_kind),
      .bank_rd_lane(bank_rd_lane),
      .bank_rd_data(bank_rd_data),
      .bank_commit(bank_commit),
      .bank_reload(bank_reload),
      .bank_bypass(bank_bypass),
      .bank_busy(bank_busy),
      .cal_ctrl_track(track),
      .cal_ctrl_soft_reset(cal_soft_reset),
      .cal_ctrl_acc_start(acc_start),
      .loop_commit_req(loop_commit_req),
      .loop_commit_take(loop_commit_take),
      .loop_mode_hold(loop_mode_hold),
      .loop_update_busy(loop_update_busy),
      .loop_rd_req(loop_rd_req),
      .loop_rd_active(loop_rd_active),
      .loop_rd_kind(loop_rd_kind),
      .loop_rd_lane(loop_rd_lane),
      .loop_rd_grant(loop_rd_grant),
      .loop_rd_data(loop_rd_data),
      .loop_wr_en(loop_wr_en),
      .loop_wr_kind(loop_wr_kind),
      .loop_wr_lane(loop_wr_lane),
      .loop_wr_data(loop_wr_data),
      .loop_restore_commit(loop_restore_commit)
  );

  logic initial_cycle = 1'b1;
  logic was_reset = 1'b1;
  logic [SkewCommitDelay-1:0] commit_history;
  logic blocked;
  logic window;
  logic running;
  logic last_blocked;
  logic last_window;
  logic last_reload;
  logic last_commit;
  logic last_restore_busy;
  logic last_snap_lock;
  logic [NumCmds-1:0] last_cmd;
  mode_e last_mode;
  mode_e last_mode_req;

  assign blocked = bank_busy || restore_busy || loop_mode_hold;
  assign window = commit_busy || commit_start || restore_busy;
  assign running = rst_n && !was_reset;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    was_reset <= !rst_n;
    commit_history <= {commit_history[SkewCommitDelay-2:0], rst_n && bank_commit};
    last_blocked <= blocked;
    last_window <= window;
    last_reload <= bank_reload;
    last_commit <= bank_commit;
    last_restore_busy <= restore_busy;
    last_snap_lock <= snap_lock;
    last_cmd <= cmd;
    last_mode <= mode;
    last_mode_req <= mode_req;
  end

  // Register block as its own proof shows it, the bank's busy over a commit
  // and the three cycles after it, the loop's mode hold equal to update busy
  assume property (@(posedge clk) !initial_cycle || !rst_n);
  assume property (@(posedge clk) bank_busy == (bank_commit || commit_history != '0));
  assume property (@(posedge clk) loop_mode_hold == loop_update_busy);
  assume property (@(posedge clk) (cmd & (cmd - 1'b1)) == '0);
  assume property (@(posedge clk) !running || cmd == '0 || last_cmd == '0);
  assume property (@(posedge clk) !running || cmd == '0 || !last_window);
  assume property (@(posedge clk)
      !(running && (cmd[CmdCommit] || cmd[CmdRestore])) ||
      (last_mode == ModeForeground && !last_snap_lock));
  assume property (@(posedge clk) !(running && cmd[CmdSnapshot]) || !last_snap_lock);
  assume property (@(posedge clk) !running || mode_req == last_mode_req || !last_window);

  // Mode in force
  mode_changes_when_safe :
  assert property (@(posedge clk)
      !(running && mode != last_mode) || (!last_blocked && mode == last_mode_req));

  mode_follows_when_free :
  assert property (@(posedge clk)
      !(running && last_mode != last_mode_req && !last_blocked) || mode == last_mode_req);

  foreground_edge_reloads :
  assert property (@(posedge clk)
      !(running && (mode == ModeForeground) != (last_mode == ModeForeground)) || last_reload);

  loop_commit_in_track :
  assert property (@(posedge clk) !loop_commit_take || mode == ModeTrack);

  // Snapshot lock, commit and restore
  lock_excludes_commit :
  assert property (@(posedge clk) !(rst_n && snap_lock && bank_commit));

  lock_excludes_restore :
  assert property (@(posedge clk) !(rst_n && snap_lock && restore_busy));

  restore_commits_at_decision :
  assert property (@(posedge clk) !(running && last_restore_busy && last_commit) || !restore_busy);

  // Triggers reached
  cover property (@(posedge clk) running && mode != last_mode && last_mode == ModeForeground);
  cover property (@(posedge clk) running && last_restore_busy && last_commit);
  cover property (@(posedge clk) loop_commit_take);
  cover property (@(posedge clk) running && snap_lock && loop_commit_req);

endmodule
