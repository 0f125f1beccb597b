// Mode sequencer: mode in force, commits, shadow reloads and the CRC walks
//
// The mode in force follows MODE_REQ at the first cycle free of commit
// windows, restore checks and loop steps, and entering or leaving FOREGROUND
// reloads the shadow copy at the same edge. SNAPSHOT and RESTORE walk the 48
// coefficients through the bank's read port in bank order, one word per
// cycle, while the host's coefficient accesses wait on coef_busy. A snapshot
// publishes its CRC at the fixed cycle a+52, two cycles after its walk.

module tic_seq
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tic_host_if.seq host,
    tic_bank_if.ctrl bank,
    tic_cal_ctrl_if.seq cal_ctrl,
    tic_loop_if.seq loop
);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqSnapshotWalk,
    SeqSnapshotWait,
    SeqRestoreWalk,
    SeqRestoreCheck
  } seq_state_e;

  localparam int unsigned WordWidth = 6;
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(NumCoefs - 1);
  localparam logic [WordWidth-1:0] LastWait = WordWidth'(1);
  localparam int unsigned CrcWordWidth = 16;

  seq_state_e state;
  seq_state_e state_next;
  logic [WordWidth-1:0] word;
  mode_e mode;
  logic snap_lock;
  logic snap_valid;
  logic [31:0] snap_crc;

  logic cmd_commit;
  logic cmd_soft_reset;
  logic cmd_snapshot;
  logic cmd_release;
  logic cmd_restore;

  logic walk;
  logic walk_last;
  logic snapshot_run;
  logic snapshot_abort;
  logic snapshot_done;
  logic restore_busy;
  logic restore_check;
  logic restore_match;
  logic [CrcWordWidth-1:0] crc_data;
  logic [31:0] crc;

  logic lock_now;
  logic mode_blocked;
  logic mode_change;
  logic foreground_edge;
  logic track_next;

  // Calibration loop side of the bank. The loop requests a commit once its
  // shadow set is written, and the request takes effect in the cycle it is
  // granted, so the bank sees the commit pulse one cycle later exactly as
  // for a host COMMIT. loop_mode_hold covers the update's compute and commit
  // steps. The loop reads the bank only when no CRC walk needs the port.
  logic loop_commit_req;
  logic loop_commit_take;
  logic loop_commit_granted;
  logic loop_commit_fire;
  logic loop_mode_hold;
  logic loop_update_busy;
  logic loop_rd_req;
  logic loop_rd_active;
  coef_kind_e loop_rd_kind;
  logic [LaneIdxWidth-1:0] loop_rd_lane;
  logic loop_rd_grant;
  logic loop_wr_en;
  coef_kind_e loop_wr_kind;
  logic [LaneIdxWidth-1:0] loop_wr_lane;
  logic [CoefWidth-1:0] loop_wr_data;

  assign loop_commit_req = loop.commit_req;
  assign loop_mode_hold = loop.mode_hold;
  assign loop_update_busy = loop.update_busy;
  assign loop_rd_req = loop.rd_req;
  assign loop_rd_active = loop.rd_active;
  assign loop_rd_kind = loop.rd_kind;
  assign loop_rd_lane = loop.rd_lane;
  assign loop_wr_en = loop.wr_en;
  assign loop_wr_kind = loop.wr_kind;
  assign loop_wr_lane = loop.wr_lane;
  assign loop_wr_data = loop.wr_data;

  // Command pulses
  assign cmd_commit = host.cmd[CmdCommit];
  assign cmd_soft_reset = host.cmd[CmdSoftReset];
  assign cmd_snapshot = host.cmd[CmdSnapshot];
  assign cmd_release = host.cmd[CmdRelease];
  assign cmd_restore = host.cmd[CmdRestore];

  // Walk control
  assign walk = state == SeqSnapshotWalk || state == SeqRestoreWalk ||
      (state == SeqIdle && cmd_restore);
  assign walk_last = walk && word == LastWord;
  assign snapshot_run = state == SeqSnapshotWalk || state == SeqSnapshotWait;
  assign snapshot_abort = snapshot_run && (cmd_release || cmd_soft_reset);
  assign snapshot_done = state == SeqSnapshotWait && word == LastWait && !snapshot_abort;
  assign restore_check = state == SeqRestoreCheck;
  assign restore_busy = restore_check || state == SeqRestoreWalk ||
      (state == SeqIdle && cmd_restore);
  assign restore_match = crc == host.restore_crc;

  always_comb begin
    state_next = state;
    unique case (state)
      SeqIdle: begin
        if (cmd_snapshot) state_next = SeqSnapshotWalk;
        else if (cmd_restore) state_next = SeqRestoreWalk;
      end
      SeqSnapshotWalk: begin
        if (snapshot_abort) state_next = SeqIdle;
        else if (walk_last) state_next = SeqSnapshotWait;
      end
      SeqSnapshotWait: begin
        if (snapshot_abort || word == LastWait) state_next = SeqIdle;
      end
      SeqRestoreWalk: begin
        if (walk_last) state_next = SeqRestoreCheck;
      end
      SeqRestoreCheck: state_next = SeqIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SeqIdle;
      word  <= '0;
    end else begin
      state <= state_next;
      if (snapshot_abort) begin
        word <= '0;
      end else if ((walk && !walk_last) || (state == SeqSnapshotWait && word != LastWait)) begin
        word <= word + 1'b1;
      end else begin
        word <= '0;
      end
    end
  end

  // CRC of the walked words, each sign-extended to 16 bits
  assign crc_data = CrcWordWidth'(signed'(bank.rd_data));

  tic_crc u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(!walk && !snapshot_run),
      .step (walk),
      .data (crc_data),
      .crc  (crc)
  );

  // Snapshot lock and result
  assign lock_now = snap_lock || cmd_snapshot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_lock  <= 1'b0;
      snap_valid <= 1'b0;
      snap_crc   <= '0;
    end else begin
      if (cmd_release || cmd_soft_reset) begin
        snap_lock  <= 1'b0;
        snap_valid <= 1'b0;
      end else begin
        if (cmd_snapshot) snap_lock <= 1'b1;
        if (snapshot_done) snap_valid <= 1'b1;
      end
      if (snapshot_done) snap_crc <= crc;
    end
  end

  // Mode in force
  assign mode_blocked = bank.busy || restore_busy || loop_mode_hold;
  assign mode_change = host.mode_req != mode && !mode_blocked;
  assign foreground_edge = mode_change && (mode == ModeForeground ||
                                           host.mode_req == ModeForeground);

  always_ff @(posedge clk) begin
    if (!rst_n) mode <= ModeFreeze;
    else if (mode_change) mode <= host.mode_req;
  end

  // Loop commit grant, refused while any commit or check is in flight
  assign loop_commit_take = loop_commit_req && !loop_commit_granted && mode == ModeTrack &&
      !mode_change && !lock_now && !bank.busy && !restore_busy && !cmd_soft_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) loop_commit_granted <= 1'b0;
    else loop_commit_granted <= loop_commit_take;
  end

  // A soft reset discards an update whose commit was granted in the same
  // cycle as the CMD write, so the commit never meets the reload.
  assign loop_commit_fire = loop_commit_granted && !cmd_soft_reset;

  // Bank control
  assign bank.commit = cmd_commit || (restore_check && restore_match) || loop_commit_fire;
  assign bank.reload = foreground_edge || cmd_soft_reset || (restore_check && !restore_match);
  assign bank.bypass = mode == ModeBypass;

  // Read port: CRC walk, then the loop, then the host
  assign loop_rd_grant = loop_rd_req && !walk;

  always_comb begin
    if (walk) begin
      bank.rd_active = state == SeqSnapshotWalk;
      bank.rd_kind   = coef_kind_e'(word[WordWidth-1:LaneIdxWidth]);
      bank.rd_lane   = word[LaneIdxWidth-1:0];
    end else if (loop_rd_grant) begin
      bank.rd_active = loop_rd_active;
      bank.rd_kind   = loop_rd_kind;
      bank.rd_lane   = loop_rd_lane;
    end else begin
      bank.rd_active = host.coef_rd_active;
      bank.rd_kind   = host.coef_kind;
      bank.rd_lane   = host.coef_lane;
    end
  end

  // Shadow write port: the host in FOREGROUND, the loop in TRACK
  assign bank.wr_en = host.coef_wr || loop_wr_en;
  assign bank.wr_kind = host.coef_wr ? host.coef_kind : loop_wr_kind;
  assign bank.wr_lane = host.coef_wr ? host.coef_lane : loop_wr_lane;
  assign bank.wr_data = host.coef_wr ? host.coef_wdata : loop_wr_data;

  // Host status
  assign host.coef_rdata = bank.rd_data;
  assign host.coef_busy = walk || loop_rd_grant;
  assign host.mode = mode;
  assign host.commit_busy = bank.busy;
  assign host.commit_start = loop_commit_take;
  assign host.restore_busy = restore_busy;
  assign host.update_busy = loop_update_busy;
  assign host.snap_lock = snap_lock;
  assign host.snap_valid = snap_valid;
  assign host.snap_crc = snap_crc;
  assign host.restore_error = restore_check && !restore_match;
  assign host.soft_reset = cmd_soft_reset;

  // Calibration side. An accumulation starts when TRACK comes into force,
  // when a soft reset acts with TRACK in force after it, and in the cycle
  // the loop's commit takes effect.
  assign track_next = mode_change ? host.mode_req == ModeTrack : mode == ModeTrack;

  assign cal_ctrl.track = mode == ModeTrack;
  assign cal_ctrl.soft_reset = cmd_soft_reset;
  assign cal_ctrl.acc_start = track_next &&
      (mode != ModeTrack || cmd_soft_reset || loop_commit_take);

  // Loop side
  assign loop.commit_take = loop_commit_take;
  assign loop.rd_grant = loop_rd_grant;
  assign loop.rd_data = bank.rd_data;
  assign loop.restore_commit = restore_check && restore_match;

endmodule
