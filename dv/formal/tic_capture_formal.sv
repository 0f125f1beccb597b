// Capture schedule: candidate spacing and kept windows

module tic_capture_formal
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [4:0] log_windows,
    input logic [QualLevelWidth-1:0] qual_level,
    input logic track,
    input logic soft_reset,
    input logic acc_start,
    input logic qualified,
    input logic window_ok,
    input logic [NumLanes-1:0][TapWidth-1:0] sample,
    input logic clip,
    input logic window_shift
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned GapMax = WindowSpacingMin + (1 << WindowGapBits) - 1;
  localparam int unsigned WindowDelay = SumStage + 1;  // candidate n to start in n+8
  localparam int unsigned KeptToStart = WindowDelay - DecisionDelay;
  localparam int unsigned CountedDelay = SumStage - DecisionDelay;

  logic counted;
  logic window_start;
  logic window_first;
  logic window_last;
  logic [WindowHeads-1:0][TapWidth-1:0] window_head;
  logic [ClipCountWidth-1:0] clip_count;

  tic_capture_layout u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .log_windows(log_windows),
      .qual_level(qual_level),
      .ctrl_track(track),
      .ctrl_soft_reset(soft_reset),
      .ctrl_acc_start(acc_start),
      .word_qualified(qualified),
      .word_window_ok(window_ok),
      .word_sample(sample),
      .word_clip(clip),
      .word_counted(counted),
      .window_start(window_start),
      .window_first(window_first),
      .window_last(window_last),
      .window_shift(window_shift),
      .window_head(window_head),
      .clip_count(clip_count)
  );

  // Every word qualified, chosen by the solver and held. Candidates have no
  // port, but the schedule never depends on the word flags, so with every
  // word qualified each candidate becomes a window eight cycles later.
  logic all_qualified;

  always_ff @(posedge clk) all_qualified <= all_qualified;

  logic initial_cycle = 1'b1;
  logic restart;
  logic started;
  logic ended;
  logic dropped;
  logic [CountWidth-1:0] since_start;
  logic [CountWidth-1:0] since_restart;
  logic [KeptToStart-1:0] window_ok_history;
  logic [CountedDelay-1:0] qualified_history;

  assign restart = acc_start || soft_reset;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    window_ok_history <= {window_ok_history[KeptToStart-2:0], window_ok};
    qualified_history <= {qualified_history[CountedDelay-2:0], qualified};
    if (!rst_n || restart) begin
      started <= 1'b0;
      ended <= 1'b0;
      dropped <= 1'b0;
      since_start <= '0;
      since_restart <= CountWidth'(1);
    end else begin
      if (window_start) started <= 1'b1;
      if (window_start && window_last) ended <= 1'b1;
      if (!track) dropped <= 1'b1;
      since_start <= window_start ? CountWidth'(1) :
          since_start + CountWidth'(since_start != '1);
      since_restart <= since_restart + CountWidth'(since_restart != '1);
    end
  end

  // Sequencer and register block
  assume property (@(posedge clk) !initial_cycle || !rst_n);
  assume property (@(posedge clk)
      log_windows >= 5'(LogWindowsMin) && log_windows <= 5'(LogWindowsMax));
  assume property (@(posedge clk) !all_qualified || (qualified && window_ok));

  logic was_acc_start;

  always_ff @(posedge clk) was_acc_start <= acc_start;

  assume property (@(posedge clk) !was_acc_start || track);

  // Schedule
  first_candidate :
  assert property (@(posedge clk)
      !(rst_n && all_qualified && window_start && !started && !dropped) ||
      since_restart == CountWidth'(FirstCandidateDelay + WindowDelay));

  candidates_apart :
  assert property (@(posedge clk)
      !(rst_n && window_start && started) || since_start >= CountWidth'(WindowSpacingMin));

  candidates_within :
  assert property (@(posedge clk)
      !(rst_n && all_qualified && started && !ended && !dropped) ||
      since_start <= CountWidth'(GapMax));

  // Qualification
  window_from_qualified :
  assert property (@(posedge clk) !(rst_n && window_start) || window_ok_history[KeptToStart-1]);

  counted_from_qualified :
  assert property (@(posedge clk) !(rst_n && counted) || qualified_history[CountedDelay-1]);

  // Triggers reached
  cover property (@(posedge clk) rst_n && all_qualified && window_start && started);
  cover property (@(posedge clk) rst_n && !all_qualified && window_start && started);

endmodule
