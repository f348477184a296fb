// Square sum testbench top

module tb_square #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned TERMS = 2,
    parameter int unsigned SUM_WIDTH = 32
) (
    input  logic [WIDTH*TERMS-1:0] values,
    output logic [  SUM_WIDTH-1:0] total
);

  logic signed [    WIDTH-1:0] value [TERMS];
  logic        [SUM_WIDTH-1:0] sum;
  logic        [SUM_WIDTH-1:0] carry;

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    assign value[term] = values[WIDTH*term+:WIDTH];
  end

  hr_square_csa #(
      .WIDTH    (WIDTH),
      .TERMS    (TERMS),
      .SUM_WIDTH(SUM_WIDTH)
  ) u_square (
      .value(value),
      .sum  (sum),
      .carry(carry)
  );

  assign total = sum + carry;

endmodule
