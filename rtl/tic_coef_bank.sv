// Coefficient bank: shadow and active copies of the 48 lane coefficients
//
// A commit pulse copies the shadow offsets and gains into the active copy at
// the end of its own cycle and the shadow skews three cycles later, which is
// the distance between the gain stage and the skew product stage of the
// correction path. busy covers the pulse and the delayed skew copy, and the
// sequencer keeps the shadow copy still for that long. In bypass the outputs
// are forced to zero with the same stage offset, so every word is corrected
// entirely one way.

module tic_coef_bank
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tic_bank_if.bank bank,
    tic_coef_if.bank coef
);

  logic [NumLanes-1:0][OffsetWidth-1:0] shadow_offset;
  logic [NumLanes-1:0][GainWidth-1:0] shadow_gain;
  logic [NumLanes-1:0][SkewWidth-1:0] shadow_skew;
  logic [NumLanes-1:0][OffsetWidth-1:0] active_offset;
  logic [NumLanes-1:0][GainWidth-1:0] active_gain;
  logic [NumLanes-1:0][SkewWidth-1:0] active_skew;

  logic [SkewCommitDelay-1:0] skew_commit;
  logic [SkewCommitDelay-1:0] skew_bypass;
  logic load_front;
  logic load_skew;
  logic reload;
  logic [CoefWidth-1:0] write_data;
  logic [NumLanes-1:0] write_offset;
  logic [NumLanes-1:0] write_gain;
  logic [NumLanes-1:0] write_skew;
  logic [NumLanes-1:0] shadow_load_offset;
  logic [NumLanes-1:0] shadow_load_gain;
  logic [NumLanes-1:0] shadow_load_skew;
  logic active_offset_clk;
  logic active_gain_clk;
  logic active_skew_clk;
  logic read_offset;
  logic read_gain;
  logic read_skew;
  logic active_hit;
  logic shadow_hit;
  logic [CoefWidth-1:0] read_data;

  // Commit and bypass delay lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skew_commit <= '0;
      skew_bypass <= '0;
    end else begin
      skew_commit <= {skew_commit[SkewCommitDelay-2:0], bank.commit};
      skew_bypass <= {skew_bypass[SkewCommitDelay-2:0], bank.bypass};
    end
  end

  assign bank.busy = bank.commit || (skew_commit != '0);

  // The coefficients are cleared through the data path to save a reset gate
  // per bit. While rst_n is low every clock gate is open, every shadow entry
  // is written with zero and the active copy loads the shadow every cycle, so
  // both copies read zero from the second reset cycle on.
  assign load_front = bank.commit || !rst_n;
  assign load_skew = skew_commit[SkewCommitDelay-1] || !rst_n;
  assign reload = bank.reload && rst_n;
  assign write_data = rst_n ? bank.wr_data : '0;

  // Write decode
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      write_offset[lane] = !rst_n || (bank.wr_en && bank.wr_kind == CoefOffset &&
                                      bank.wr_lane == lane[LaneIdxWidth-1:0]);
      write_gain[lane] = !rst_n || (bank.wr_en && bank.wr_kind == CoefGain &&
                                    bank.wr_lane == lane[LaneIdxWidth-1:0]);
      write_skew[lane] = !rst_n || (bank.wr_en && bank.wr_kind == CoefSkew &&
                                    bank.wr_lane == lane[LaneIdxWidth-1:0]);
    end
  end

  // Shadow copy
  //
  // Every entry loads behind its own clock gate. A reload copies the whole
  // active copy back, so it opens every gate and steers every entry to its
  // active word.
  assign shadow_load_offset = write_offset | {NumLanes{reload}};
  assign shadow_load_gain   = write_gain | {NumLanes{reload}};
  assign shadow_load_skew   = write_skew | {NumLanes{reload}};

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_shadow
    logic offset_clk;
    logic gain_clk;
    logic skew_clk;
    logic [OffsetWidth-1:0] offset;
    logic [GainWidth-1:0] gain;
    logic [SkewWidth-1:0] skew;

    tic_clock_gate u_offset_gate (
        .clk(clk),
        .enable(shadow_load_offset[lane]),
        .gated_clk(offset_clk)
    );

    tic_clock_gate u_gain_gate (
        .clk(clk),
        .enable(shadow_load_gain[lane]),
        .gated_clk(gain_clk)
    );

    tic_clock_gate u_skew_gate (
        .clk(clk),
        .enable(shadow_load_skew[lane]),
        .gated_clk(skew_clk)
    );

    always_ff @(posedge offset_clk)
      offset <= reload ? active_offset[lane] : write_data[OffsetWidth-1:0];
    always_ff @(posedge gain_clk) gain <= reload ? active_gain[lane] : write_data[GainWidth-1:0];
    always_ff @(posedge skew_clk) skew <= reload ? active_skew[lane] : write_data[SkewWidth-1:0];

    assign shadow_offset[lane] = offset;
    assign shadow_gain[lane]   = gain;
    assign shadow_skew[lane]   = skew;
  end

  // Active copy, one clock gate per kind
  tic_clock_gate u_active_offset_gate (
      .clk(clk),
      .enable(load_front),
      .gated_clk(active_offset_clk)
  );

  tic_clock_gate u_active_gain_gate (
      .clk(clk),
      .enable(load_front),
      .gated_clk(active_gain_clk)
  );

  tic_clock_gate u_active_skew_gate (
      .clk(clk),
      .enable(load_skew),
      .gated_clk(active_skew_clk)
  );

  always_ff @(posedge active_offset_clk) active_offset <= shadow_offset;
  always_ff @(posedge active_gain_clk) active_gain <= shadow_gain;
  always_ff @(posedge active_skew_clk) active_skew <= shadow_skew;

  // Read port, sign-extended to the bus width. The selects are decoded
  // one-hot and the words ORed together, which maps to about 1,000 fewer
  // cells than the equivalent mux tree.
  function automatic logic [CoefWidth-1:0] pick(input logic select,
                                                input logic [CoefWidth-1:0] word);
    return {CoefWidth{select}} & word;
  endfunction

  function automatic logic [CoefWidth-1:0] gain_word(input logic [GainWidth-1:0] gain);
    return CoefWidth'(signed'(gain));
  endfunction

  function automatic logic [CoefWidth-1:0] skew_word(input logic [SkewWidth-1:0] skew);
    return CoefWidth'(signed'(skew));
  endfunction

  assign read_offset = bank.rd_kind == CoefOffset;
  assign read_gain   = bank.rd_kind == CoefGain;
  assign read_skew   = bank.rd_kind == CoefSkew;

  always_comb begin
    read_data = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      active_hit = bank.rd_lane == lane[LaneIdxWidth-1:0] && bank.rd_active;
      shadow_hit = bank.rd_lane == lane[LaneIdxWidth-1:0] && !bank.rd_active;
      read_data |= pick(active_hit && read_offset, active_offset[lane]);
      read_data |= pick(shadow_hit && read_offset, shadow_offset[lane]);
      read_data |= pick(active_hit && read_gain, gain_word(active_gain[lane]));
      read_data |= pick(shadow_hit && read_gain, gain_word(shadow_gain[lane]));
      read_data |= pick(active_hit && read_skew, skew_word(active_skew[lane]));
      read_data |= pick(shadow_hit && read_skew, skew_word(shadow_skew[lane]));
    end
  end

  assign bank.rd_data = read_data;

  // Outputs to the correction path
  assign coef.offset = bank.bypass ? '0 : active_offset;
  assign coef.gain = bank.bypass ? '0 : active_gain;
  assign coef.skew = skew_bypass[SkewCommitDelay-1] ? '0 : active_skew;

endmodule
