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

  logic [WIDTH-1:0] rows[Rows];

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
        assign rows[product*Digits] = WIDTH'({~partial[RowWidth-1], partial[RowWidth-2:0]});
      end else begin : g_next
        assign rows[product*Digits+digit] = WIDTH'({
          ~partial[RowWidth-1], partial[RowWidth-2:0], 1'b0, negative[digit-1]
        }) << (2 * digit - 2);
      end
    end

    // Add the last negation bit to the constant row or to a row of its own
    if (product == 0) begin : g_constant
      assign rows[PRODUCTS*Digits] = SignConstant | WIDTH'({negative[Digits-1]}) << (2 * Digits - 2);
    end else begin : g_last
      assign rows[PRODUCTS*Digits+product] = WIDTH'({negative[Digits-1]}) << (2 * Digits - 2);
    end
  end

  // Reduce the rows to a sum and a carry row
  hr_csa_tree #(
      .WIDTH(WIDTH),
      .ROWS (Rows)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
