// Sum of squares in carry-save form

module hr_square_csa #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned TERMS = 2,
    parameter int unsigned SUM_WIDTH = 2 * WIDTH + $clog2(TERMS)
) (
    input  logic signed [    WIDTH-1:0] value[TERMS],
    output logic        [SUM_WIDTH-1:0] sum,
    output logic        [SUM_WIDTH-1:0] carry
);

  // Split each value into its sign s and low part u, so that value = u - s 2^Low
  localparam int unsigned Low = WIDTH - 1;
  localparam int unsigned RowsPerTerm = Low + 1;
  localparam int unsigned Rows = TERMS * RowsPerTerm + 1;

  // Subtract 2^(2 Low) once per term
  // Each square enters the tree as u^2 + s ~u 2^(Low+1) + s 2^(Low+1) + ~s 2^(2 Low), which is the
  // square plus 2^(2 Low).
  localparam logic [SUM_WIDTH-1:0] SignConstant = SUM_WIDTH'(0) -
      SUM_WIDTH'(TERMS) * (SUM_WIDTH'(1) << (2 * Low));

  logic [SUM_WIDTH-1:0] rows[Rows];

  // Form the rows of every square
  // Row i holds u_i at bit 2 i and the products u_i u_j of every j above i at bit i + j + 1. Rows of
  // the same weight from every term sit next to each other, so each 3:2 group lines up.
  for (genvar term = 0; term < TERMS; term++) begin : g_term
    logic           sign;
    logic [Low-1:0] low;
    logic [Low-1:0] low_inverted;

    assign sign = value[term][Low];
    assign low = value[term][Low-1:0];
    assign low_inverted = ~low;

    for (genvar index = 0; index < Low; index++) begin : g_row
      logic [SUM_WIDTH-1:0] products;
      logic [SUM_WIDTH-1:0] extra;

      assign products = (SUM_WIDTH'(low) >> (index + 1)) & {SUM_WIDTH{low[index]}};

      // Fill the free bit above the products of the lowest and the highest row
      if (index == 0) begin : g_sign_low
        assign extra = SUM_WIDTH'(sign) << (Low + 1);
      end else if (index == Low - 1) begin : g_sign_high
        assign extra = SUM_WIDTH'(!sign) << (2 * Low);
      end else begin : g_no_extra
        assign extra = '0;
      end

      assign rows[index*TERMS+term] = (products << (2 * index + 2)) |
          (SUM_WIDTH'(low[index]) << (2 * index)) | extra;
    end

    assign rows[Low*TERMS+term] = (SUM_WIDTH'(low_inverted) & {SUM_WIDTH{sign}}) << (Low + 1);
  end

  assign rows[Rows-1] = SignConstant;

  // Reduce the rows to a sum and a carry row
  hr_csa_tree #(
      .WIDTH(SUM_WIDTH),
      .ROWS (Rows)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
