// Equivalence miter of the capture unit against a mutant copy
//
// Free names the registers the mutant may hold apart from the unit: "gap",
// "pending" (the pending start and the open schedule) or "candidate" (the
// candidate pipe). Every other register must match in every cycle.

module tic_capture_equiv
  import tic_pkg::*;
#(
    parameter string Free = "gap"
) (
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

    input logic shift
);

  logic initial_cycle = 1'b1;

  logic [ClipCountWidth-1:0] clip_count_original;
  logic [ClipCountWidth-1:0] clip_count_mutant;
  logic same_shared;
  logic same_gap;
  logic same_pending;
  logic same_open;
  logic same_candidates;
  logic same_state;
  logic rst_n_before;
  logic track_before;
  logic acc_start_before;

  // Shared inputs
  tic_cal_ctrl_if ctrl ();
  tic_word_if word_original ();
  tic_word_if word_mutant ();
  tic_window_if window_original ();
  tic_window_if window_mutant ();

  assign ctrl.track = track;
  assign ctrl.soft_reset = soft_reset;
  assign ctrl.acc_start = acc_start;

  assign word_original.qualified = qualified;
  assign word_original.window_ok = window_ok;
  assign word_original.sample = sample;
  assign word_original.clip = clip;
  assign word_mutant.qualified = qualified;
  assign word_mutant.window_ok = window_ok;
  assign word_mutant.sample = sample;
  assign word_mutant.clip = clip;

  assign window_original.shift = shift;
  assign window_mutant.shift = shift;

  tic_capture u_original (
      .clk        (clk),
      .rst_n      (rst_n),
      .log_windows(log_windows),
      .qual_level (qual_level),
      .ctrl       (ctrl),
      .word       (word_original),
      .window     (window_original),
      .clip_count (clip_count_original)
  );

  tic_capture_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .log_windows(log_windows),
      .qual_level (qual_level),
      .ctrl       (ctrl),
      .word       (word_mutant),
      .window     (window_mutant),
      .clip_count (clip_count_mutant)
  );

  // Reset in the first cycle
  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Every register that no Free setting names
  assign same_shared =
      u_original.lfsr == u_mutant.lfsr &&
      u_original.level == u_mutant.level &&
      u_original.windows_mask == u_mutant.windows_mask &&
      u_original.open_pipe == u_mutant.open_pipe &&
      u_original.kept_total == u_mutant.kept_total &&
      u_original.ended == u_mutant.ended &&
      u_original.counted_pipe == u_mutant.counted_pipe &&
      u_original.kept_pipe == u_mutant.kept_pipe &&
      u_original.first_pipe == u_mutant.first_pipe &&
      u_original.last_pipe == u_mutant.last_pipe &&
      u_original.clip_held == u_mutant.clip_held &&
      window_original.start == window_mutant.start &&
      window_original.first == window_mutant.first &&
      window_original.last == window_mutant.last &&
      u_original.captured_lanes == u_mutant.captured_lanes &&
      u_original.captured_guard == u_mutant.captured_guard &&
      u_original.lane_pointer == u_mutant.lane_pointer &&
      clip_count_original == clip_count_mutant;

  assign same_gap = u_original.gap == u_mutant.gap;
  assign same_pending = u_original.start_pending == u_mutant.start_pending;
  assign same_open = u_original.open == u_mutant.open;
  assign same_candidates = u_original.candidate_pipe == u_mutant.candidate_pipe;

  // Every register outside the Free set
  assign same_state = same_shared && (Free == "gap" || same_gap) &&
      (Free == "pending" || same_pending && same_open) &&
      (Free == "candidate" || same_candidates);

  always_ff @(posedge clk) begin
    rst_n_before <= rst_n;
    track_before <= track;
    acc_start_before <= acc_start;
  end

  // Both copies power up in the same state, then rst_n is free
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
      assume (same_shared && same_gap && same_pending && same_open && same_candidates);
    end
  end

  always_comb begin
    assert (same_state);
  end

  if (Free == "gap") begin : g_gap
    // The gaps may differ only while no schedule is open or about to open
    always_comb begin
      assert (same_gap || !u_original.open && !u_original.start_pending);
    end
  end else if (Free == "pending") begin : g_pending
    // Sequencer contract, which tic_capture_checker asserts in every test:
    // TRACK is out of force in the cycle after rst_n, and it comes into force
    // only in the cycle after a start. The cycles with rst_n low are left
    // out, as in the checker, because the unit then ignores TRACK.
    always_comb begin
      if (!initial_cycle && rst_n) begin
        assume (!track || rst_n_before && (track_before || acc_start_before));
      end
    end

    // The mutant's start is pending only in the cycle after rst_n, and the
    // schedule it opens lives for the one cycle after that, with TRACK low in
    // both.
    always_comb begin
      assert (same_pending || !rst_n_before && u_mutant.start_pending && !u_original.open &&
              !u_mutant.open);
      assert (same_open || rst_n_before && !track_before && !acc_start_before &&
              u_mutant.open && !u_original.start_pending && same_pending);
    end
  end else if (Free == "candidate") begin : g_candidate
    // A stage of the candidate pipe may differ only where the open pipe is
    // clear. Both are cleared at the same edge and shift together, so the
    // ones the mutant leaves behind never meet an open word.
    always_comb begin
      assert (((u_original.candidate_pipe ^ u_mutant.candidate_pipe) & u_original.open_pipe) == '0);
    end
  end else begin : g_unknown
    $error("Free names no register set");
  end

  // Outputs
  always_comb begin
    assert (word_original.counted == word_mutant.counted);
    assert (window_original.start == window_mutant.start);
    assert (window_original.first == window_mutant.first);
    assert (window_original.last == window_mutant.last);
    assert (window_original.head == window_mutant.head);
    assert (clip_count_original == clip_count_mutant);
  end

endmodule
