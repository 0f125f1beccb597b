// Frozen loop at the bank: a frozen loop's coefficient stays bit-exact

module tic_frozen_formal
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input coef_kind_e wr_kind,
    input logic [LaneIdxWidth-1:0] wr_lane,
    input logic [CoefWidth-1:0] wr_data,
    input logic commit,
    input logic reload,
    input logic host_write,
    input logic foreground
);

  localparam int unsigned HistoryDepth = SkewCommitDelay + 1;

  // Probe, chosen by the solver and held
  coef_kind_e probe_kind;
  logic [LaneIdxWidth-1:0] probe_lane;

  always_ff @(posedge clk) begin
    probe_kind <= probe_kind;
    probe_lane <= probe_lane;
  end

  logic [CoefWidth-1:0] rd_data;
  logic busy;
  logic [NumLanes-1:0][OffsetWidth-1:0] coef_offset;
  logic [NumLanes-1:0][GainWidth-1:0] coef_gain;
  logic [NumLanes-1:0][SkewWidth-1:0] coef_skew;

  tic_coef_bank_layout u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_wr_en    (wr_en),
      .bank_wr_kind  (wr_kind),
      .bank_wr_lane  (wr_lane),
      .bank_wr_data  (wr_data),
      .bank_rd_active(1'b0),
      .bank_rd_kind  (probe_kind),
      .bank_rd_lane  (probe_lane),
      .bank_rd_data  (rd_data),
      .bank_commit   (commit),
      .bank_reload   (reload),
      .bank_bypass   (1'b0),  // so the outputs show the active copy
      .bank_busy     (busy),
      .coef_offset   (coef_offset),
      .coef_gain     (coef_gain),
      .coef_skew     (coef_skew)
  );

  // Active words at the outputs
  function automatic logic [CoefWidth-1:0] active_word(input coef_kind_e kind,
                                                       input logic [LaneIdxWidth-1:0] lane);
    case (kind)
      CoefOffset: return coef_offset[lane];
      CoefGain: return CoefWidth'(signed'(coef_gain[lane]));
      default: return CoefWidth'(signed'(coef_skew[lane]));
    endcase
  endfunction

  logic loop_write;
  logic probe_written;
  logic front;
  logic [CoefWidth-1:0] active;

  assign loop_write = wr_en && !host_write;
  assign probe_written = wr_en && host_write && wr_kind == probe_kind && wr_lane == probe_lane;
  assign front = probe_kind != CoefSkew;
  assign active = active_word(probe_kind, probe_lane);

  // History. edited marks a host value in the probed shadow entry that no
  // commit or reload has yet consumed.
  logic [1:0] initial_cycles = 2'b11;
  logic edited = 1'b0;
  logic [HistoryDepth-1:0] commit_history = '0;
  logic [HistoryDepth-1:0] edited_history = '0;
  logic [HistoryDepth-1:0] reset_history = '0;
  logic loop_wrote_probe;
  logic last_reload;
  logic last_probe_written;
  logic last_foreground;
  logic [CoefWidth-1:0] last_shadow;
  logic [CoefWidth-1:0] last_active;

  always_ff @(posedge clk) begin
    initial_cycles <= {initial_cycles[0], 1'b0};
    if (!rst_n || reload || (commit && front)) edited <= 1'b0;
    else if (commit_history[SkewCommitDelay-1] && !front) edited <= 1'b0;
    else if (probe_written) edited <= 1'b1;
    commit_history <= rst_n ? {commit_history[HistoryDepth-2:0], commit} : '0;
    edited_history <= {edited_history[HistoryDepth-2:0], edited};
    reset_history <= {reset_history[HistoryDepth-2:0], rst_n};
    if (!rst_n || reload) loop_wrote_probe <= 1'b0;
    else if (loop_write && wr_kind == probe_kind && wr_lane == probe_lane) loop_wrote_probe <= 1'b1;
    last_reload <= reload;
    last_probe_written <= probe_written;
    last_foreground <= foreground;
    last_shadow <= rd_data;
    last_active <= active;
  end

  logic settled;
  logic skew_pending;

  assign settled = rst_n && reset_history[0];
  assign skew_pending = !front && commit_history[SkewCommitDelay-2:0] != '0;

  // Bank contract, as in the bank proof, and rst_n low for two cycles
  assume property (@(posedge clk) initial_cycles == '0 || !rst_n);
  assume property (@(posedge clk) !(rst_n && !reset_history[0]) || !reset_history[1]);
  assume property (@(posedge clk)
      probe_kind == CoefOffset || probe_kind == CoefGain || probe_kind == CoefSkew);
  assume property (@(posedge clk) !commit || commit_history[SkewCommitDelay-1:0] == '0);
  assume property (@(posedge clk) !busy || (!wr_en && !reload));
  assume property (@(posedge clk) !(commit && reload));

  // Modes: the host writes only in FOREGROUND, the loop engine only outside
  // it, and entering or leaving FOREGROUND reloads the shadow copy
  assume property (@(posedge clk) !(wr_en && host_write) || foreground);
  assume property (@(posedge clk) !loop_write || !foreground);
  assume property (@(posedge clk)
      initial_cycles[0] || foreground == last_foreground || last_reload);

  // The probed loop is frozen: its writes carry the lane's active value.
  // Set loop proves this on the engine (frozen_write_active).
  assume property (@(posedge clk)
      !(loop_write && wr_kind == probe_kind) || wr_data == active_word(probe_kind, wr_lane));

  // A host value pending means FOREGROUND, which makes the step inductive
  edited_in_foreground :
  assert property (@(posedge clk) !edited || foreground);

  // Without a host value pending the shadow entry equals the active one
  shadow_equals_active :
  assert property (@(posedge clk) !(rst_n && !edited && !skew_pending) || rd_data == active);

  // The shadow entry changes only by a host write or a reload
  shadow_only_by_host :
  assert property (@(posedge clk)
      !(settled && rd_data != last_shadow) || last_probe_written || last_reload);

  // The active entry changes only by a commit of a host value
  active_front_only_by_host :
  assert property (@(posedge clk)
      !(settled && front && active != last_active) || (commit_history[0] && edited_history[0]));

  active_skew_only_by_host :
  assert property (@(posedge clk)
      !(settled && !front && active != last_active) ||
      (commit_history[HistoryDepth-1] && edited_history[HistoryDepth-1]));

  // Triggers reached
  cover property (@(posedge clk) settled && commit && loop_wrote_probe && !edited);
  cover property (@(posedge clk) settled && !front && active != last_active);
  cover property (@(posedge clk) settled && !edited && commit && active != '0);

endmodule
