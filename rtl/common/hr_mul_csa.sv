// Booth products in carry-save form

module hr_mul_csa #(
    parameter int unsigned A_WIDTH = 24,
    parameter int unsigned B_WIDTH = 18,
    parameter int unsigned WIDTH = A_WIDTH + B_WIDTH,
    parameter int unsigned PRODUCTS = 1,
    parameter logic [PRODUCTS-1:0] NEGATE = '0
) (
    input  logic signed [A_WIDTH-1:0] a    [PRODUCTS],
    input  logic signed [B_WIDTH-1:0] b    [PRODUCTS],
    output logic        [  WIDTH-1:0] sum,
    output logic        [  WIDTH-1:0] carry
);

  // Booth-encode the narrower operand
  localparam int unsigned MultiplicandWidth = A_WIDTH >= B_WIDTH ? A_WIDTH : B_WIDTH;
  localparam int unsigned MultiplierWidth = A_WIDTH >= B_WIDTH ? B_WIDTH : A_WIDTH;
  localparam int unsigned Digits = (MultiplierWidth + 1) / 2;
  localparam int unsigned RowWidth = MultiplicandWidth + 1;
  localparam int unsigned Rows = PRODUCTS * (Digits + 1);

  // Sum the sign offsets of every row
  // Each row enters the tree unsigned with its top bit inverted, which is its signed value plus
  // 2^MultiplicandWidth, so that weight is subtracted here once per row.
  function automatic logic [WIDTH-1:0] sign_constant();
    logic [WIDTH-1:0] constant;
    constant = '0;
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      constant = constant - WIDTH'(PRODUCTS) * (WIDTH'(1) << (MultiplicandWidth + 2 * digit));
    end
    return constant;
  endfunction

  localparam logic [WIDTH-1:0] SignConstant = sign_constant();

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

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    logic [WIDTH-1:0] row[rows_after(level)];
  end

  // Form the Booth rows of every product
  for (genvar product = 0; product < PRODUCTS; product++) begin : g_product
    logic signed [MultiplicandWidth-1:0] multiplicand;
    logic signed [MultiplierWidth-1:0] multiplier;
    logic [2*Digits:0] code;
    logic [RowWidth-1:0] extended;
    logic [Digits-1:0] negative;

    if (A_WIDTH >= B_WIDTH) begin : g_booth_b
      assign multiplicand = a[product];
      assign multiplier   = b[product];
    end else begin : g_booth_a
      assign multiplicand = b[product];
      assign multiplier   = a[product];
    end

    assign code = {(2 * Digits)'(multiplier), 1'b0};
    assign extended = {multiplicand[MultiplicandWidth-1], multiplicand};

    for (genvar digit = 0; digit < Digits; digit++) begin : g_digit
      logic [2:0] triplet;
      logic one;
      logic two;
      logic [RowWidth-1:0] selected;
      logic [RowWidth-1:0] partial;

      // Decode the digit and select 0, a or 2a
      assign triplet = code[2*digit+:3];
      assign one = triplet[1] ^ triplet[0];
      assign two = (triplet[2] & ~triplet[1] & ~triplet[0]) | (~triplet[2] & triplet[1] & triplet[0]);
      assign negative[digit] = triplet[2] ^ NEGATE[product];
      assign selected = {RowWidth{one}} & extended | {RowWidth{two}} & {extended[RowWidth-2:0], 1'b0};
      assign partial = selected ^ {RowWidth{negative[digit]}};

      // Place the row, with the negation bit of the row before in its free low bits
      if (digit == 0) begin : g_first
        assign g_level[0].row[product*Digits] = WIDTH'({
          ~partial[RowWidth-1], partial[RowWidth-2:0]
        });
      end else begin : g_next
        assign g_level[0].row[product*Digits+digit] = WIDTH'({
          ~partial[RowWidth-1], partial[RowWidth-2:0], 1'b0, negative[digit-1]
        }) << (2 * digit - 2);
      end
    end

    // Add the last negation bit to the constant row or to a row of its own
    if (product == 0) begin : g_constant
      assign g_level[0].row[PRODUCTS*Digits] = SignConstant
          | WIDTH'({negative[Digits-1]}) << (2 * Digits - 2);
    end else begin : g_last
      assign g_level[0].row[PRODUCTS*Digits+product] = WIDTH'({negative[Digits-1]}) << (2 * Digits - 2);
    end
  end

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
