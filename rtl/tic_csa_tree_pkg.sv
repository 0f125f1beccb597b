// Shape of the carry-save trees of the correction path

package tic_csa_tree_pkg;

  // Every tree fits these, which tic_csa_tree checks
  localparam int unsigned TreeMaxRows = 32;
  localparam int unsigned TreeMaxWidth = 24;
  localparam int unsigned TreeRowBits = $clog2(TreeMaxRows);
  localparam int unsigned TreeColumnBits = $clog2(TreeMaxWidth);

  typedef logic [TreeMaxRows-1:0][TreeMaxWidth-1:0] tree_masks_t;
  typedef logic [TreeMaxWidth-1:0] tree_word_t;

  // Source of one bit of a row inside the tree. A zero, a constant one and an
  // input bit all name a bit of the input rows, which the tree connects in
  // place of a constant. A net is made inside the tree.
  typedef enum logic [1:0] {
    TreeZero,
    TreeOne,
    TreeInput,
    TreeNet
  } tree_kind_e;

  typedef struct packed {
    tree_kind_e kind;
    logic [TreeRowBits-1:0] row;
    logic [TreeColumnBits-1:0] column;
  } tree_source_t;

  typedef tree_source_t [TreeMaxRows-1:0][TreeMaxWidth-1:0] tree_sources_t;

  // Rows left after a number of compressor levels
  function automatic int unsigned tree_rows_after(int unsigned rows, int unsigned levels);
    int unsigned count;
    count = rows;
    for (int level = 0; level < levels; level++) begin
      count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (tree_rows_after(rows, levels) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  // Masks with one row of constant ones
  function automatic tree_masks_t tree_constant_row(int unsigned row, tree_word_t value);
    tree_masks_t ones;
    ones = '0;
    ones[row] = value;
    return ones;
  endfunction

  function automatic tree_word_t tree_columns(int unsigned width);
    return {TreeMaxWidth{1'b1}} >> (TreeMaxWidth - width);
  endfunction

  // Masks without the columns and rows outside a tree
  function automatic tree_masks_t tree_clip(tree_masks_t masks, int unsigned rows,
                                            int unsigned width);
    tree_masks_t clipped;
    clipped = '0;
    for (int row = 0; row < rows; row++) begin
      clipped[row] = masks[row] & tree_columns(width);
    end
    return clipped;
  endfunction

  // Columns of every row that can be non-zero, and the constant ones among
  // them, before the first level and after each level
  function automatic tree_masks_t tree_masks_after(tree_masks_t live, tree_masks_t ones,
                                                   int unsigned rows, int unsigned width,
                                                   int unsigned levels, bit want_ones);
    tree_masks_t next_live;
    tree_masks_t next_ones;
    int unsigned count;
    int unsigned groups;
    tree_word_t a;
    tree_word_t b;
    tree_word_t c;

    count = rows;
    for (int level = 0; level < levels; level++) begin
      next_live = '0;
      next_ones = '0;
      groups = count / 3;
      for (int group = 0; group < groups; group++) begin
        a = live[3*group] | ones[3*group];
        b = live[3*group+1] | ones[3*group+1];
        c = live[3*group+2] | ones[3*group+2];
        next_live[2*group] = a | b | c;
        next_live[2*group+1] = (((a & b) | (a & c) | (b & c)) << 1) & tree_columns(width);
      end
      for (int row = 3 * groups; row < count; row++) begin
        next_live[row-groups] = live[row];
        next_ones[row-groups] = ones[row];
      end
      live  = next_live;
      ones  = next_ones;
      count = count / 3 * 2 + count % 3;
    end
    return want_ones ? ones : live;
  endfunction

  // Lowest and highest column of a group that holds two live bits or more
  function automatic int unsigned tree_group_edge(tree_masks_t live, tree_masks_t ones,
                                                  int unsigned group, bit want_high);
    tree_word_t a;
    tree_word_t b;
    tree_word_t c;
    tree_word_t shared;
    int unsigned low;
    int unsigned high;

    a = live[3*group] | ones[3*group];
    b = live[3*group+1] | ones[3*group+1];
    c = live[3*group+2] | ones[3*group+2];
    shared = (a & b) | (a & c) | (b & c);
    low = TreeMaxWidth;
    high = 0;
    for (int column = TreeMaxWidth - 1; column >= 0; column--) begin
      if (shared[column]) begin
        low = column;
      end
    end
    for (int column = 0; column < TreeMaxWidth; column++) begin
      if (shared[column]) begin
        high = column;
      end
    end
    return want_high ? high : low;
  endfunction

  // First input bit that is always zero. Its kind is TreeNet when the rows
  // have none.
  function automatic tree_source_t tree_zero_source(tree_masks_t live, tree_masks_t ones,
                                                    int unsigned rows, int unsigned width);
    for (int row = 0; row < rows; row++) begin
      for (int column = 0; column < width; column++) begin
        if (!live[row][column] && !ones[row][column]) begin
          return '{kind: TreeZero, row: TreeRowBits'(row), column: TreeColumnBits'(column)};
        end
      end
    end
    return '{kind: TreeNet, row: '0, column: '0};
  endfunction

  // One bit outside a compressor window, as the OR of its three rows
  function automatic tree_source_t tree_merge(tree_source_t zero, tree_source_t a,
                                              tree_source_t b, tree_source_t c);
    tree_source_t merged;
    int unsigned nets;

    merged = zero;
    nets   = 0;
    for (int operand = 0; operand < 3; operand++) begin
      tree_source_t source;
      source = operand == 0 ? a : operand == 1 ? b : c;
      if (source.kind == TreeOne) begin
        return source;
      end
      if (source.kind != TreeZero) begin
        merged = source;
        nets++;
      end
    end
    if (nets > 1) begin
      merged = '{kind: TreeNet, row: '0, column: '0};
    end
    return merged;
  endfunction

  // Source of every bit of every row after a number of levels
  function automatic tree_sources_t tree_sources_after(tree_masks_t live, tree_masks_t ones,
                                                       int unsigned rows, int unsigned width,
                                                       int unsigned levels);
    tree_sources_t sources;
    tree_sources_t next;
    tree_source_t zero;
    tree_masks_t level_live;
    tree_masks_t level_ones;
    int unsigned count;
    int unsigned groups;
    int unsigned low;
    int unsigned high;

    zero = tree_zero_source(live, ones, rows, width);
    for (int row = 0; row < TreeMaxRows; row++) begin
      for (int column = 0; column < TreeMaxWidth; column++) begin
        sources[row][column] = zero;
        if (row < rows && column < width && (live[row][column] || ones[row][column])) begin
          sources[row][column] = '{
              kind: ones[row][column] ? TreeOne : TreeInput,
              row: TreeRowBits'(row),
              column: TreeColumnBits'(column)
          };
        end
      end
    end

    count = rows;
    for (int level = 0; level < levels; level++) begin
      level_live = tree_masks_after(live, ones, rows, width, level, 1'b0);
      level_ones = tree_masks_after(live, ones, rows, width, level, 1'b1);
      for (int row = 0; row < TreeMaxRows; row++) begin
        for (int column = 0; column < TreeMaxWidth; column++) begin
          next[row][column] = zero;
        end
      end
      groups = count / 3;
      for (int group = 0; group < groups; group++) begin
        low  = tree_group_edge(level_live, level_ones, group, 1'b0);
        high = tree_group_edge(level_live, level_ones, group, 1'b1);
        for (int column = 0; column < width; column++) begin
          if (column >= low && column <= high) begin
            next[2*group][column] = '{kind: TreeNet, row: '0, column: '0};
          end else begin
            next[2*group][column] = tree_merge(zero, sources[3*group][column],
                                               sources[3*group+1][column],
                                               sources[3*group+2][column]);
          end
          if (column > low && column <= high + 1) begin
            next[2*group+1][column] = '{kind: TreeNet, row: '0, column: '0};
          end
        end
      end
      for (int row = 3 * groups; row < count; row++) begin
        next[row-groups] = sources[row];
      end
      sources = next;
      count   = count / 3 * 2 + count % 3;
    end
    return sources;
  endfunction

endpackage
