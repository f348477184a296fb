// Signed multiplier with a carry-save tree

module hr_mul_tree #(
    parameter int unsigned A_WIDTH = 24,
    parameter int unsigned B_WIDTH = 18
) (
    input  logic signed [        A_WIDTH-1:0] a,
    input  logic signed [        B_WIDTH-1:0] b,
    output logic signed [A_WIDTH+B_WIDTH-1:0] product
);

  localparam int unsigned Width = A_WIDTH + B_WIDTH;
  localparam int unsigned Rows = B_WIDTH + 1;

  // Count the rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count;
    count = Rows;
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

  // Baugh-Wooley correction for the inverted sign terms
  localparam logic [Width-1:0] Correction = (Width'(1) << (A_WIDTH - 1)) +
      (Width'(1) << (B_WIDTH - 1)) + (Width'(1) << (Width - 1));

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned LevelRows = rows_after(level);

    logic [Width-1:0] row[LevelRows];

    if (level == 0) begin : g_partial
      // Form one row per bit of b, with the sign terms inverted
      for (genvar index = 0; index < B_WIDTH; index++) begin : g_row
        logic [A_WIDTH-1:0] partial;

        if (index < B_WIDTH - 1) begin : g_plain
          assign partial = {
            ~(a[A_WIDTH-1] & b[index]), a[A_WIDTH-2:0] & {(A_WIDTH - 1) {b[index]}}
          };
        end else begin : g_sign
          assign partial = {a[A_WIDTH-1] & b[index], ~(a[A_WIDTH-2:0] &{(A_WIDTH - 1) {b[index]}})};
        end

        assign row[index] = Width'(partial) << index;
      end

      assign row[B_WIDTH] = Correction;
    end else begin : g_reduce
      localparam int unsigned InRows = rows_after(level - 1);
      localparam int unsigned Groups = InRows / 3;

      // Compress each group of three rows into a sum and a carry row
      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [Width-1:0] x;
        logic [Width-1:0] y;
        logic [Width-1:0] z;

        assign x = g_level[level-1].row[3*group];
        assign y = g_level[level-1].row[3*group+1];
        assign z = g_level[level-1].row[3*group+2];
        assign row[2*group] = x ^ y ^ z;
        assign row[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      // Pass the rows left over
      for (genvar rest = 0; rest < InRows % 3; rest++) begin : g_rest
        assign row[2*Groups+rest] = g_level[level-1].row[3*Groups+rest];
      end
    end
  end

  // Add the last two rows
  assign product = g_level[Levels].row[0] + g_level[Levels].row[1];

endmodule
