// Signed multiplier with a Booth and Dadda tree

module hr_mul_tree #(
    parameter int unsigned A_WIDTH = 24,
    parameter int unsigned B_WIDTH = 18
) (
    input  logic signed [        A_WIDTH-1:0] a,
    input  logic signed [        B_WIDTH-1:0] b,
    output logic signed [A_WIDTH+B_WIDTH-1:0] product
);

  localparam int unsigned Width = A_WIDTH + B_WIDTH;

  logic signed [A_WIDTH-1:0] a_operand[1];
  logic signed [B_WIDTH-1:0] b_operand[1];
  logic        [  Width-1:0] sum;
  logic        [  Width-1:0] carry;

  assign a_operand[0] = a;
  assign b_operand[0] = b;

  // Compress the partial products to two rows
  hr_mul_csa #(
      .A_WIDTH (A_WIDTH),
      .B_WIDTH (B_WIDTH),
      .WIDTH   (Width),
      .PRODUCTS(1),
      .NEGATE  (1'b0)
  ) u_csa (
      .a    (a_operand),
      .b    (b_operand),
      .sum  (sum),
      .carry(carry)
  );

  // Add the two rows
  hr_prefix_adder #(
      .WIDTH(Width)
  ) u_adder (
      .a  (sum),
      .b  (carry),
      .sum(product)
  );

endmodule
