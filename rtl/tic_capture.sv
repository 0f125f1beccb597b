// Capture schedule, accumulation control and window capture
//
// The schedule runs in input time from the first candidate r+2, and three
// cycles after each candidate the qualifier's flags decide whether its window
// is kept, the N-th kept window closing the accumulation. When the window's
// word reaches the registered tap we capture its sixteen raw samples and then
// lane 0 of the next word, each behind a clock gate. The samples stay put,
// and a one-hot lane pointer moves down one lane at each of the statistics
// engine's shifts, so only the two lanes it picks are saturated at the level.
// A start or soft reset flushes every flag in flight, since those words
// belong to the old accumulation.

module tic_capture
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [4:0] log_windows,
    input logic [QualLevelWidth-1:0] qual_level,

    tic_cal_ctrl_if.cal   ctrl,
    tic_word_if.capture   word,
    tic_window_if.capture window,

    output logic [ClipCountWidth-1:0] clip_count
);

  localparam int unsigned CaptureDelay = SumStage - DecisionDelay;
  localparam logic [TapWidth-1:0] LevelMax = TapWidth'(TapLimit);
  localparam logic [TapWidth-1:0] LevelReset = TapWidth'(2 * CalCfgReset.qual_level);
  localparam int unsigned KeptWidth = LogWindowsMax;
  localparam int unsigned WindowsMaskWidth = LogWindowsMax - LogWindowsMin;
  localparam logic [WindowsMaskWidth-1:0] WindowsMaskReset =
      WindowsMaskWidth'((1 << (int'(CalCfgReset.log_windows) - LogWindowsMin)) - 1);

  logic restart;
  logic lfsr_clk;
  logic start_clk;

  logic [LfsrWidth-1:0] lfsr;
  logic [LfsrWidth-1:0] lfsr_next;
  logic start_pending;
  logic open;
  logic [WindowGapBits:0] gap;
  logic word_open;
  logic candidate;

  logic [TapWidth-1:0] level;
  logic [TapWidth-1:0] level_next;
  logic [TapWidth-1:0] level_negative;
  logic [WindowsMaskWidth-1:0] windows_mask;
  logic [WindowsMaskWidth-1:0] windows_mask_next;

  logic [DecisionDelay-1:0] open_pipe;
  logic [DecisionDelay-1:0] candidate_pipe;
  logic in_accumulation;
  logic counted;
  logic kept;
  logic kept_first;
  logic kept_last;
  logic [KeptWidth-1:0] kept_total;
  logic ended;

  logic [CaptureDelay-1:0] counted_pipe;
  logic [CaptureDelay-1:0] kept_pipe;
  logic [CaptureDelay-1:0] first_pipe;
  logic [CaptureDelay-1:0] last_pipe;
  logic capture_word;
  logic [TapWidth-2:0] level_inverted;
  logic lanes_clk;
  logic guard_clk;
  logic [NumLanes-1:0][TapWidth-1:0] captured_lanes;
  logic [TapWidth-1:0] captured_guard;
  logic [NumLanes:0][TapWidth-1:0] window_lanes;
  logic [NumLanes:0] lane_pointer;
  logic [WindowHeads-1:0][TapWidth-1:0] picked;
  logic [WindowHeads-1:0][TapWidth-1:0] head;
  logic clip_held;

  // Five LFSR steps, b = s[22] ^ s[17] shifted in at the bottom
  function automatic logic [LfsrWidth-1:0] lfsr_advance(input logic [LfsrWidth-1:0] state);
    logic [LfsrWidth-1:0] next;
    next = state;
    for (int step = 0; step < LfsrStepsPerCandidate; step++) begin
      next = {next[LfsrWidth-2:0], next[LfsrTapHigh] ^ next[LfsrTapLow]};
    end
    return next;
  endfunction

  // Ripple-carry increments, far smaller than the prefix adder of a + 1
  function automatic logic [KeptWidth-1:0] kept_increment(input logic [KeptWidth-1:0] value);
    logic [KeptWidth-1:0] sum;
    logic carry;
    carry = 1'b1;
    for (int bit_index = 0; bit_index < KeptWidth; bit_index++) begin
      sum[bit_index] = value[bit_index] ^ carry;
      carry = value[bit_index] & carry;
    end
    return sum;
  endfunction

  function automatic logic [ClipCountWidth-1:0] clip_increment(
      input logic [ClipCountWidth-1:0] value);
    logic [ClipCountWidth-1:0] sum;
    logic carry;
    carry = 1'b1;
    for (int bit_index = 0; bit_index < ClipCountWidth; bit_index++) begin
      sum[bit_index] = value[bit_index] ^ carry;
      carry = value[bit_index] & carry;
    end
    return sum;
  endfunction

  assign restart   = ctrl.acc_start || ctrl.soft_reset;

  // Schedule
  assign lfsr_next = lfsr_advance(lfsr);
  assign word_open = open && ctrl.track;
  assign candidate = word_open && gap == '0;

  // The LFSR and the values taken at a start sit behind clock gates and are
  // reset through the data path, which the gates let through while rst_n is
  // low
  tic_clock_gate u_lfsr_gate (
      .clk(clk),
      .enable(!rst_n || ctrl.soft_reset || candidate),
      .gated_clk(lfsr_clk)
  );

  always_ff @(posedge lfsr_clk) lfsr <= !rst_n || ctrl.soft_reset ? LfsrSeed : lfsr_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
      open <= 1'b0;
      gap <= '0;
    end else begin
      start_pending <= ctrl.acc_start;

      if (restart) open <= 1'b0;
      else if (start_pending) open <= 1'b1;
      else if (!ctrl.track || (kept && kept_last)) open <= 1'b0;

      if (ctrl.acc_start) begin
        gap <= (WindowGapBits + 1)'(FirstCandidateDelay - 1);
      end else if (candidate) begin
        gap <= (WindowGapBits + 1)'(WindowSpacingMin - 1) + (WindowGapBits + 1)'(
            lfsr_next[WindowGapBits-1:0]);
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
    end
  end

  // LOG_WINDOWS and QUAL_LEVEL are taken when the accumulation starts
  assign level_next = qual_level[QualLevelWidth-1] ? LevelMax : {qual_level, 1'b0};

  // N - 1 has its low 12 bits set and the bits 12 .. W-1 given by the mask
  always_comb begin
    for (int bit_index = 0; bit_index < WindowsMaskWidth; bit_index++) begin
      windows_mask_next[bit_index] = bit_index + LogWindowsMin < int'(log_windows);
    end
  end

  tic_clock_gate u_start_gate (
      .clk(clk),
      .enable(!rst_n || ctrl.acc_start),
      .gated_clk(start_clk)
  );

  always_ff @(posedge start_clk) begin
    level <= rst_n ? level_next : LevelReset;
    windows_mask <= rst_n ? windows_mask_next : WindowsMaskReset;
  end

  // Decision in cycle n+3
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      open_pipe <= '0;
      candidate_pipe <= '0;
    end else begin
      open_pipe <= {open_pipe[DecisionDelay-2:0], word_open};
      candidate_pipe <= {candidate_pipe[DecisionDelay-2:0], candidate};
    end
  end

  assign in_accumulation = open_pipe[DecisionDelay-1] && !ended;
  assign counted = in_accumulation && word.qualified;
  assign kept = candidate_pipe[DecisionDelay-1] && in_accumulation && word.window_ok;
  assign kept_first = kept_total == '0;
  assign kept_last = &kept_total[LogWindowsMin-1:0] &&
      kept_total[KeptWidth-1:LogWindowsMin] == windows_mask;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      kept_total <= '0;
      ended <= 1'b0;
    end else if (kept) begin
      kept_total <= kept_increment(kept_total);
      if (kept_last) ended <= 1'b1;
    end
  end

  // On to the registered tap in cycle n+7
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      counted_pipe <= '0;
      kept_pipe <= '0;
      first_pipe <= '0;
      last_pipe <= '0;
    end else begin
      counted_pipe <= {counted_pipe[CaptureDelay-2:0], counted};
      kept_pipe <= {kept_pipe[CaptureDelay-2:0], kept};
      first_pipe <= {first_pipe[CaptureDelay-2:0], kept && kept_first};
      last_pipe <= {last_pipe[CaptureDelay-2:0], kept && kept_last};
    end
  end

  assign word.counted = counted_pipe[CaptureDelay-1];
  assign capture_word = kept_pipe[CaptureDelay-1];

  // -level as ~level + 1, one ripple chain for all saturators
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int bit_index = 0; bit_index < TapWidth; bit_index++) begin
      level_negative[bit_index] = ~level[bit_index] ^ carry;
      carry = ~level[bit_index] & carry;
    end
  end

  // Capture register: word n in cycle n+7, lane 0 of word n+1 in cycle n+8
  tic_clock_gate u_lanes_gate (
      .clk(clk),
      .enable(capture_word),
      .gated_clk(lanes_clk)
  );

  tic_clock_gate u_guard_gate (
      .clk(clk),
      .enable(window.start),
      .gated_clk(guard_clk)
  );

  always_ff @(posedge lanes_clk) captured_lanes <= word.sample;

  always_ff @(posedge guard_clk) captured_guard <= word.sample[0];

  assign window_lanes = {captured_guard, captured_lanes};

  // Lane pointer: lane 0 at a capture, one lane down at every shift, and it
  // stays on the guard lane once there. A capture wins over the last shift
  // of the window before.
  always_ff @(posedge clk) begin
    if (!rst_n) lane_pointer <= '0;
    else if (capture_word) lane_pointer <= (NumLanes + 1)'(1);
    else if (window.shift)
      lane_pointer <= {
        lane_pointer[NumLanes] || lane_pointer[NumLanes-1], lane_pointer[NumLanes-2:0], 1'b0
      };
  end

  // Lanes k and k+1 for pointer k, both the guard lane at the end
  always_comb begin
    picked = '0;
    for (int lane = 0; lane <= NumLanes; lane++) begin
      picked[0] |= {TapWidth{lane_pointer[lane]}} & window_lanes[lane];
      picked[1] |= {TapWidth{lane_pointer[lane]}} & window_lanes[lane==NumLanes?lane : lane+1];
    end
  end

  // Level saturation of the two picked lanes. The magnitude of a negative
  // sample is taken as its complement, which is one short, and the sign goes
  // in as the carry, so the chain's carry out says |sample| > level.
  assign level_inverted = ~level[TapWidth-2:0];

  for (genvar index = 0; index < WindowHeads; index++) begin : g_saturate
    logic [TapWidth-1:0] sample;
    logic negative;
    logic [TapWidth-2:0] magnitude;
    logic over;

    assign sample = picked[index];
    assign negative = sample[TapWidth-1];
    assign magnitude = sample[TapWidth-2:0] ^ {(TapWidth - 1) {negative}};

    tic_carry_chain #(
        .Width(TapWidth - 1)
    ) u_compare (
        .a(magnitude),
        .b(level_inverted),
        .carry_in(negative),
        .carry_out(over)
    );

    // One AND-OR per bit, which maps smaller than the two muxes
    assign head[index] = ({TapWidth{!over}} & sample) |
        ({TapWidth{over && negative}} & level_negative) | ({TapWidth{over && !negative}} & level);
  end

  assign window.head = head;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      window.start <= 1'b0;
      window.first <= 1'b0;
      window.last <= 1'b0;
      clip_held <= 1'b0;
    end else begin
      window.start <= capture_word;
      window.first <= first_pipe[CaptureDelay-1];
      window.last  <= last_pipe[CaptureDelay-1];
      if (capture_word) clip_held <= word.clip;
    end
  end

  // Clip count, once the flag of word n+1 is in
  always_ff @(posedge clk) begin
    if (!rst_n || restart) clip_count <= '0;
    else if (window.start && (clip_held || word.clip)) clip_count <= clip_increment(clip_count);
  end

endmodule
