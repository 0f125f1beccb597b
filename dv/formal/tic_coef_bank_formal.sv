// Coefficient bank: commit timing and the only way into the active copy

module tic_coef_bank_formal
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
    input logic bypass
);

  localparam int unsigned HistoryDepth = SkewCommitDelay + 1;

  // Probe, chosen by the solver and held. The read port shows the probed
  // entry of either copy, so the properties hold for all 48 coefficients.
  logic probe_active;
  coef_kind_e probe_kind;
  logic [LaneIdxWidth-1:0] probe_lane;

  always_ff @(posedge clk) begin
    probe_active <= probe_active;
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
      .bank_rd_active(probe_active),
      .bank_rd_kind  (probe_kind),
      .bank_rd_lane  (probe_lane),
      .bank_rd_data  (rd_data),
      .bank_commit   (commit),
      .bank_reload   (reload),
      .bank_bypass   (bypass),
      .bank_busy     (busy),
      .coef_offset   (coef_offset),
      .coef_gain     (coef_gain),
      .coef_skew     (coef_skew)
  );

  // History
  logic initial_cycle = 1'b1;
  logic [HistoryDepth-1:0] commit_history;
  logic [HistoryDepth-1:0] reset_history;
  logic [SkewCommitDelay-1:0] bypass_history;
  logic [HistoryDepth-1:0][CoefWidth-1:0] read_history;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    commit_history <= {commit_history[HistoryDepth-2:0], commit};
    reset_history <= {reset_history[HistoryDepth-2:0], rst_n};
    bypass_history <= {bypass_history[SkewCommitDelay-2:0], bypass};
    read_history <= {read_history[HistoryDepth-2:0], rd_data};
  end

  logic settled;
  logic front;
  logic committed;
  logic skew_committed;
  logic skew_bypassed;
  logic [CoefWidth-1:0] previous_read;
  logic [CoefWidth-1:0] read_at_commit;
  logic [CoefWidth-1:0] output_word;

  assign settled = rst_n && reset_history == '1;
  assign front = probe_kind != CoefSkew;
  assign committed = commit_history[0];
  assign skew_committed = commit_history[HistoryDepth-1];
  assign skew_bypassed = bypass_history[SkewCommitDelay-1];
  assign previous_read = read_history[0];
  assign read_at_commit = read_history[HistoryDepth-1];

  // The probed coefficient as the correction path sees it
  always_comb begin
    case (probe_kind)
      CoefOffset: output_word = coef_offset[probe_lane];
      CoefGain: output_word = CoefWidth'(signed'(coef_gain[probe_lane]));
      default: output_word = CoefWidth'(signed'(coef_skew[probe_lane]));
    endcase
  end

  // Sequencer contract
  assume property (@(posedge clk) !initial_cycle || !rst_n);
  assume property (@(posedge clk)
      probe_kind == CoefOffset || probe_kind == CoefGain || probe_kind == CoefSkew);
  assume property (@(posedge clk) !commit || commit_history[SkewCommitDelay-1:0] == '0);
  assume property (@(posedge clk) !busy || (!wr_en && !reload));
  assume property (@(posedge clk) !(commit && reload));

  // Only a commit changes the active copy: offsets and gains in the cycle
  // after the pulse, skews three cycles later
  active_front_only_by_commit :
  assert property (@(posedge clk)
      !(settled && probe_active && front && rd_data != previous_read) || committed);

  active_skew_only_by_commit :
  assert property (@(posedge clk)
      !(settled && probe_active && !front && rd_data != previous_read) || skew_committed);

  // The commit loads the shadow value of every lane on the same clock
  front_takes_shadow :
  assert property (@(posedge clk)
      !(settled && !probe_active && front && committed && !bypass) ||
      output_word == previous_read);

  skew_takes_shadow :
  assert property (@(posedge clk)
      !(settled && !probe_active && !front && skew_committed && !skew_bypassed) ||
      output_word == read_at_commit);

  // The correction path sees the active copy, or zero in bypass with the
  // skews three cycles behind
  front_output :
  assert property (@(posedge clk)
      !(probe_active && front) || output_word == (bypass ? '0 : rd_data));

  skew_output :
  assert property (@(posedge clk)
      !(settled && probe_active && !front) || output_word == (skew_bypassed ? '0 : rd_data));

  // Triggers reached
  cover property (@(posedge clk) settled && probe_active && front && rd_data != previous_read);
  cover property (@(posedge clk) settled && probe_active && !front && rd_data != previous_read);
  cover property (@(posedge clk)
      settled && !probe_active && !front && skew_committed && !skew_bypassed &&
      read_at_commit != '0);

endmodule
