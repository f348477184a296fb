// Carry-save 3:2 tree

// Leave the tree to be merged into its parent, so that the constant bits of its rows fold away
// Hierarchical synthesis would otherwise keep a module of this size on its own, with every 3:2
// column in it.
(* keep_hierarchy = 0 *)
module hr_csa_tree #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROWS  = 3
) (
    input  logic [WIDTH-1:0] rows [ROWS],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // Reject a tree without two rows to read out
  if (ROWS < 2) begin : g_rows_check
    $error("hr_csa_tree: at least two rows are needed");
  end

  // Count the rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    logic [WIDTH-1:0] row[rows_after(level)];
  end

  assign g_level[0].row = rows;

  // Compress each group of three rows into a sum and a carry row
  for (genvar level = 1; level <= Levels; level++) begin : g_reduce
    localparam int unsigned InRows = rows_after(level - 1);
    localparam int unsigned Groups = InRows / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [WIDTH-1:0] x;
      logic [WIDTH-1:0] y;
      logic [WIDTH-1:0] z;

      assign x = g_level[level-1].row[3*group];
      assign y = g_level[level-1].row[3*group+1];
      assign z = g_level[level-1].row[3*group+2];
      assign g_level[level].row[2*group] = x ^ y ^ z;
      assign g_level[level].row[2*group+1] = (x & y | x & z | y & z) << 1;
    end

    // Pass the rows left over
    for (genvar rest = 0; rest < InRows % 3; rest++) begin : g_rest
      assign g_level[level].row[2*Groups+rest] = g_level[level-1].row[3*Groups+rest];
    end
  end

  // Read out the last two rows
  assign sum   = g_level[Levels].row[0];
  assign carry = g_level[Levels].row[1];

endmodule
