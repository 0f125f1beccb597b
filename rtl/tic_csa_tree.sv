// Carry-save tree and carry-propagate adder of one correction stage
//
// The rows meet in levels of whole-word compressors until two are left, and a
// ripple adder sums those two above the dropped columns, which give it only
// a carry. Each compressor covers only the columns where two of its rows or
// more can be non-zero. RowLive and RowOnes give the columns of the input
// rows that can be non-zero and the constant ones among them, and every other
// input column must be zero.

module tic_csa_tree
  import tic_csa_tree_pkg::*;
#(
    parameter int unsigned Rows = 3,
    parameter int unsigned Width = 8,
    parameter int unsigned Dropped = 1,
    parameter tree_masks_t RowLive = '1,
    parameter tree_masks_t RowOnes = '0
) (
    input logic [Rows-1:0][Width-1:0] rows,

    output logic [Width-Dropped-1:0] result
);

  localparam int unsigned Levels = tree_levels(Rows);
  localparam tree_masks_t FirstLive = tree_clip(RowLive, Rows, Width);
  localparam tree_masks_t FirstOnes = tree_clip(RowOnes, Rows, Width);
  localparam tree_source_t Zero = tree_zero_source(FirstLive, FirstOnes, Rows, Width);
  localparam int unsigned ZeroRow = 32'(Zero.row);
  localparam int unsigned ZeroColumn = 32'(Zero.column);

  if (Rows > TreeMaxRows || Width > TreeMaxWidth) begin : g_size_check
    $error("Tree larger than tree_masks_t");
  end

  if (Zero.kind != TreeZero) begin : g_zero_check
    $error("Input rows hold no zero column");
  end

  logic low_carry;
  logic unused_carry;

  // Constant bits stay inside, where they fold, and every bit that passes a
  // compressor by is a wire. A kept module takes a constant from the input
  // bit that holds it, because a constant at its port would cost a tie cell
  // here, and takes the bits that pass the whole tree by straight from the
  // input rows.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Inputs = tree_rows_after(Rows, level);
    localparam tree_sources_t Sources = tree_sources_after(
        FirstLive, FirstOnes, Rows, Width, level
    );

    logic [Inputs-1:0][Width-1:0] in_rows;
    logic [Inputs-1:0][Width-1:0] port_rows;
    logic unused_ports;

    if (level == 0) begin : g_first
      for (genvar row = 0; row < Rows; row++) begin : g_row
        assign in_rows[row] = (rows[row] & FirstLive[row][Width-1:0]) | FirstOnes[row][Width-1:0];
      end
    end else begin : g_next
      assign in_rows = g_level[level-1].g_reduce.out_rows;
    end

    for (genvar row = 0; row < Inputs; row++) begin : g_port
      for (genvar column = 0; column < Width; column++) begin : g_column
        localparam tree_source_t Source = Sources[row][column];
        localparam int unsigned SourceRow = 32'(Source.row);
        localparam int unsigned SourceColumn = 32'(Source.column);

        if (Source.kind == TreeNet) begin : g_net
          assign port_rows[row][column] = in_rows[row][column];
        end else begin : g_input
          assign port_rows[row][column] = rows[SourceRow][SourceColumn];
        end
      end
    end

    // Only the compressor windows and the last two rows reach a port
    assign unused_ports = ^port_rows;

    if (level == Levels) begin : g_last
      logic unused_rows;
      assign unused_rows = ^in_rows;
    end else begin : g_reduce
      localparam int unsigned Groups = Inputs / 3;
      localparam int unsigned Outputs = tree_rows_after(Rows, level + 1);
      localparam tree_masks_t Live = tree_masks_after(
          FirstLive, FirstOnes, Rows, Width, level, 1'b0
      );
      localparam tree_masks_t Ones = tree_masks_after(
          FirstLive, FirstOnes, Rows, Width, level, 1'b1
      );

      logic [Outputs-1:0][Width-1:0] out_rows;

      for (genvar group = 0; group < Groups; group++) begin : g_compress
        localparam int unsigned Low = tree_group_edge(Live, Ones, group, 1'b0);
        localparam int unsigned High = tree_group_edge(Live, Ones, group, 1'b1);
        localparam int unsigned Span = High - Low + 1;
        localparam logic [Width-1:0] Window = Width'((2 ** Span - 1) << Low);

        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;
        logic [Span-1:0] sum;
        logic [Span-1:0] majority;
        logic [Width-1:0] sum_word;
        logic [Width-1:0] majority_word;

        assign a = in_rows[3*group];
        assign b = in_rows[3*group+1];
        assign c = in_rows[3*group+2];

        tic_csa #(
            .Width(Span),
            .LiveA(Live[3*group][High:Low]),
            .LiveB(Live[3*group+1][High:Low]),
            .LiveC(Live[3*group+2][High:Low]),
            .OnesA(Ones[3*group][High:Low]),
            .OnesB(Ones[3*group+1][High:Low]),
            .OnesC(Ones[3*group+2][High:Low])
        ) u_csa (
            .a(port_rows[3*group][High:Low]),
            .b(port_rows[3*group+1][High:Low]),
            .c(port_rows[3*group+2][High:Low]),
            .sum(sum),
            .majority(majority)
        );

        always_comb begin
          sum_word = '0;
          sum_word[High:Low] = sum;
          majority_word = '0;
          majority_word[High:Low] = majority;
        end

        assign out_rows[2*group] = ((a | b | c) & ~Window) | sum_word;
        assign out_rows[2*group+1] = majority_word << 1;
      end

      for (genvar row = 3 * Groups; row < Inputs; row++) begin : g_pass
        assign out_rows[row-Groups] = in_rows[row];
      end
    end
  end

  tic_carry_chain #(
      .Width(Dropped)
  ) u_low (
      .a(g_level[Levels].port_rows[0][Dropped-1:0]),
      .b(g_level[Levels].port_rows[1][Dropped-1:0]),
      .carry_in(rows[ZeroRow][ZeroColumn]),
      .carry_out(low_carry)
  );

  tic_ripple_add #(
      .Width(Width - Dropped)
  ) u_add (
      .a(g_level[Levels].port_rows[0][Width-1:Dropped]),
      .b(g_level[Levels].port_rows[1][Width-1:Dropped]),
      .carry_in(low_carry),
      .sum(result),
      .carry_out(unused_carry)
  );

endmodule
