// Statistics engine: window products, lane RAM and the host's statistics reads
//
// A kept window arrives in cycle T = n+8 and owns the shared multiplier from
// T to T+31, forming P(2g), P(2g+1), R(2g), R(2g+1) for g = 0..7. Two cycles
// behind, its 32 lane RAM slots run in the same groups of four (read 2g and
// 2g+1, then write them), so a window is written by T+33 and the next one,
// at T+32 or later, never waits. The loop engine and the host get the port
// in the slots the engine leaves free.

module tic_stats
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tic_cal_ctrl_if.cal ctrl,
    tic_window_if.stats window,

    input logic [NumLanes-1:0][LaneSumWidth-1:0] lane_sum,
    input logic [CountWidth-1:0] word_count,
    input logic [ClipCountWidth-1:0] clip_count,
    input logic [ConcBlockWidth-1:0] conc_blocks,
    input logic [ConcSumWidth-1:0] conc_sum,
    input logic [ConcSquareWidth-1:0] conc_square,

    tic_stat_rd_if.stats   stat_rd,
    tic_stat_loop_if.stats loop,

    output logic [WindowCountWidth-1:0] window_count
);

  localparam int unsigned SlotWidth = $clog2(WindowProducts);
  localparam int unsigned RamLeadCycles = 2;
  localparam int unsigned WordSelWidth = $clog2(StatPairWords);

  // Fields of a lane RAM word in the statistics window
  typedef enum logic [WordSelWidth-1:0] {
    WordPowerLow  = 2'd0,
    WordPowerHigh = 2'd1,
    WordPairLow   = 2'd2,
    WordPairHigh  = 2'd3
  } stat_word_e;

  logic restart;

  // Multiplier phase
  logic mul_active;
  logic [SlotWidth-1:0] mul_step;
  logic mul_busy;
  logic [SlotWidth-1:0] mul_index;
  logic [SlotWidth-3:0] group;
  logic [TapWidth-1:0] sample_even;
  logic [TapWidth-1:0] sample_odd;
  logic [TapWidth-1:0] sample_next;
  logic [TapWidth-1:0] operand_a;
  logic [TapWidth-1:0] operand_b;
  logic loop_mul;
  logic operand_clk;
  logic [MulWidth-1:0] mul_a;
  logic [MulWidth-1:0] mul_b;
  logic [ProductWidth-1:0] mul_result;
  logic signed [ProductWidth-1:0] product;
  logic signed [ProductWidth-1:0] product_delay[RamLeadCycles];

  // RAM phase
  logic [RamLeadCycles-1:0] start_pipe;
  logic [RamLeadCycles-1:0] first_pipe;
  logic [RamLeadCycles-1:0] last_pipe;
  logic ram_start;
  logic ram_active;
  logic [SlotWidth-1:0] ram_step;
  logic ram_first;
  logic ram_last;
  logic ram_busy;
  logic [SlotWidth-1:0] ram_slot;
  logic slot_first;
  logic slot_last;
  logic engine_read;
  logic engine_write;
  logic engine_port;
  logic [LaneIdxWidth-1:0] engine_lane;
  logic engine_read_done;
  logic read_clk;
  lane_stat_t read_sums;
  lane_stat_t old_sums;
  lane_stat_t new_sums;
  logic [1:0] unused_carry;
  logic window_done;
  logic ram_valid;
  logic accumulation_done;

  // Lane RAM port
  logic ram_ce;
  logic ram_we;
  logic [LaneIdxWidth-1:0] ram_addr;
  lane_stat_t ram_wdata;
  lane_stat_t ram_rdata;
  logic loop_port;
  logic host_port;

  // Host reads
  logic host_ram_index;
  logic host_issued;
  stat_word_e host_word;
  logic host_valid;
  logic [ApbDataWidth-1:0] ram_view;
  logic [ApbDataWidth-1:0] register_view;

  // Selects are decoded one-hot and the words ORed together, which maps to
  // fewer cells than the equivalent mux trees
  function automatic logic [ApbDataWidth-1:0] pick(input logic select,
                                                   input logic [ApbDataWidth-1:0] word);
    return {ApbDataWidth{select}} & word;
  endfunction

  assign restart   = ctrl.acc_start || ctrl.soft_reset;

  // Multiplier phase: product index i is selected in cycle T+i
  assign mul_busy  = window.start || mul_active;
  assign mul_index = window.start ? '0 : mul_step;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      mul_active <= 1'b0;
      mul_step   <= '0;
    end else if (mul_busy) begin
      mul_active <= mul_index != '1;
      mul_step   <= mul_index + 1'b1;
    end
  end

  // Operands of product i: lanes 2g and 2g+1, squares first, then pairs
  assign group = mul_index[SlotWidth-1:2];

  always_comb begin
    sample_even = '0;
    sample_odd  = '0;
    sample_next = '0;
    for (int g = 0; g < NumLanes / 2; g++) begin
      sample_even |= {TapWidth{group == g[SlotWidth-3:0]}} & window.sample[2*g];
      sample_odd |= {TapWidth{group == g[SlotWidth-3:0]}} & window.sample[2*g+1];
      sample_next |= {TapWidth{group == g[SlotWidth-3:0]}} & window.sample[2*g+2];
    end
  end

  always_comb begin
    unique case (mul_index[1:0])
      2'd0: begin
        operand_a = sample_even;
        operand_b = sample_even;
      end
      2'd1: begin
        operand_a = sample_odd;
        operand_b = sample_odd;
      end
      2'd2: begin
        operand_a = sample_even;
        operand_b = sample_odd;
      end
      2'd3: begin
        operand_a = sample_odd;
        operand_b = sample_next;
      end
    endcase
  end

  // Shared multiplier, lent to the loop while no window is in flight
  assign loop_mul = loop.done && loop.mul_valid;

  tic_clock_gate u_operand_gate (
      .clk(clk),
      .enable(loop_mul || mul_busy),
      .gated_clk(operand_clk)
  );

  always_ff @(posedge operand_clk) begin
    mul_a <= loop_mul ? loop.mul_a : MulWidth'(signed'(operand_a));
    mul_b <= loop_mul ? loop.mul_b : MulWidth'(signed'(operand_b));
  end

  tic_array_multiplier #(
      .Width(MulWidth)
  ) u_multiplier (
      .a(mul_a),
      .b(mul_b),
      .product(mul_result)
  );

  always_ff @(posedge clk) begin
    product <= mul_result;
    product_delay[0] <= product;
    product_delay[1] <= product_delay[0];
  end

  assign loop.mul_product = product;

  // RAM phase, two cycles behind the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      start_pipe <= '0;
      first_pipe <= '0;
      last_pipe  <= '0;
    end else begin
      start_pipe <= {start_pipe[RamLeadCycles-2:0], window.start};
      first_pipe <= {first_pipe[RamLeadCycles-2:0], window.first};
      last_pipe  <= {last_pipe[RamLeadCycles-2:0], window.last};
    end
  end

  assign ram_start  = start_pipe[RamLeadCycles-1];
  assign ram_busy   = ram_start || ram_active;
  assign ram_slot   = ram_start ? '0 : ram_step;
  assign slot_first = ram_start ? first_pipe[RamLeadCycles-1] : ram_first;
  assign slot_last  = ram_start ? last_pipe[RamLeadCycles-1] : ram_last;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      ram_active <= 1'b0;
      ram_step   <= '0;
      ram_first  <= 1'b0;
      ram_last   <= 1'b0;
    end else if (ram_busy) begin
      ram_active <= ram_slot != '1;
      ram_step   <= ram_slot + 1'b1;
      ram_first  <= slot_first;
      ram_last   <= slot_last;
    end
  end

  // Slot 4g+k: k = 0, 1 read lanes 2g, 2g+1 and k = 2, 3 write them
  assign engine_lane  = {ram_slot[SlotWidth-1:2], ram_slot[0]};
  assign engine_read  = ram_busy && !ram_slot[1] && !slot_first;
  assign engine_write = ram_busy && ram_slot[1];
  assign engine_port  = engine_read || engine_write;
  assign window_done  = ram_busy && ram_slot == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) engine_read_done <= 1'b0;
    else engine_read_done <= engine_read;
  end

  tic_clock_gate u_read_gate (
      .clk(clk),
      .enable(engine_read_done),
      .gated_clk(read_clk)
  );

  always_ff @(posedge read_clk) read_sums <= ram_rdata;

  // In a write slot the square is two products old and the pair product new
  assign old_sums = slot_first ? '0 : read_sums;

  tic_ripple_add #(
      .Width(PowerSumWidth)
  ) u_power_add (
      .a(old_sums.power),
      .b(PowerSumWidth'(unsigned'(product_delay[1]))),
      .carry_in(1'b0),
      .sum(new_sums.power),
      .carry_out(unused_carry[0])
  );

  tic_ripple_add #(
      .Width(PairSumWidth)
  ) u_pair_add (
      .a(old_sums.pair),
      .b(PairSumWidth'(product)),
      .carry_in(1'b0),
      .sum(new_sums.pair),
      .carry_out(unused_carry[1])
  );

  // Windows written and end of accumulation
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      window_count <= '0;
      ram_valid <= 1'b0;
      accumulation_done <= 1'b0;
    end else begin
      if (window_done) begin
        window_count <= window_count + 1'b1;
        ram_valid <= 1'b1;
      end
      if (window_done && slot_last && ctrl.track) accumulation_done <= 1'b1;
      else if (!ctrl.track) accumulation_done <= 1'b0;
    end
  end

  assign loop.done = accumulation_done && ctrl.track;

  // Lane RAM port: the engine first, then the loop, then the host
  assign loop_port = loop.ram_req && loop.done && !engine_port;
  assign host_ram_index = stat_rd.index < StatIndexWidth'(StatIndexLaneSum);
  assign host_port = stat_rd.req && host_ram_index && !host_issued && !engine_port && !loop_port;

  assign ram_ce = engine_port || loop_port || host_port;
  assign ram_we = engine_write || (loop_port && loop.ram_we);

  always_comb begin
    if (engine_port) ram_addr = engine_lane;
    else if (loop_port) ram_addr = loop.ram_lane;
    else ram_addr = stat_rd.index[WordSelWidth+:LaneIdxWidth];
  end

  assign ram_wdata = engine_write ? new_sums : loop.ram_wdata;

  tic_ram_sp #(
      .AddrWidth(LaneIdxWidth),
      .DataWidth(LaneRamWidth)
  ) u_lane_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign loop.ram_gnt   = loop_port;
  assign loop.ram_rdata = ram_rdata;

  // Host reads. A lane RAM word is acknowledged in the cycle after its read
  // and reads zero until the first window of the accumulation is written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_issued <= 1'b0;
      host_word   <= WordPowerLow;
      host_valid  <= 1'b0;
    end else begin
      host_issued <= host_port;
      if (host_port) begin
        host_word  <= stat_word_e'(stat_rd.index[WordSelWidth-1:0]);
        host_valid <= ram_valid;
      end
    end
  end

  always_comb begin
    ram_view = pick(host_valid && host_word == WordPowerLow, ram_rdata.power[ApbDataWidth-1:0]);
    ram_view |= pick(
        host_valid && host_word == WordPowerHigh,
        ApbDataWidth'(ram_rdata.power[PowerSumWidth-1:ApbDataWidth])
    );
    ram_view |= pick(host_valid && host_word == WordPairLow, ram_rdata.pair[ApbDataWidth-1:0]);
    ram_view |= pick(
        host_valid && host_word == WordPairHigh,
        ApbDataWidth'(signed'(ram_rdata.pair[PairSumWidth-1:ApbDataWidth]))
    );
  end

  // The register view is only read with its ack, so the lane RAM indices
  // are left out
  always_comb begin
    register_view = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      register_view |= pick(
          stat_rd.index == StatIndexWidth'(StatIndexLaneSum + lane),
          ApbDataWidth'(signed'(lane_sum[lane]))
      );
    end
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexCount), ApbDataWidth'(word_count)
    );
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexClip), ApbDataWidth'(clip_count)
    );
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexConcBlocks), ApbDataWidth'(conc_blocks)
    );
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexConcSum), ApbDataWidth'(signed'(conc_sum))
    );
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexConcSquareLow), conc_square[ApbDataWidth-1:0]
    );
    register_view |= pick(
        stat_rd.index == StatIndexWidth'(StatIndexConcSquareHigh),
        ApbDataWidth'(conc_square[ConcSquareWidth-1:ApbDataWidth])
    );
  end

  assign stat_rd.ack   = host_issued || (stat_rd.req && !host_ram_index);
  assign stat_rd.rdata = pick(host_issued, ram_view) | pick(!host_issued, register_view);

endmodule
