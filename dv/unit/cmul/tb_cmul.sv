// Complex multiplier testbench top

module tb_cmul #(
    parameter int unsigned A_WIDTH = 24,
    parameter int unsigned B_WIDTH = 18
) (
    input  logic                            clk,
    input  logic                            enable,
    input  logic signed [      A_WIDTH-1:0] a_re,
    input  logic signed [      A_WIDTH-1:0] a_im,
    input  logic signed [      B_WIDTH-1:0] b_re,
    input  logic signed [      B_WIDTH-1:0] b_im,
    output logic signed [A_WIDTH+B_WIDTH:0] product_re,
    output logic signed [A_WIDTH+B_WIDTH:0] product_im,

    input  logic signed [        A_WIDTH-1:0] tree_a,
    input  logic signed [        B_WIDTH-1:0] tree_b,
    output logic signed [A_WIDTH+B_WIDTH-1:0] tree_product
);

  hr_cmul3 #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_cmul (
      .clk       (clk),
      .enable    (enable),
      .a_re      (a_re),
      .a_im      (a_im),
      .b_re      (b_re),
      .b_im      (b_im),
      .product_re(product_re),
      .product_im(product_im)
  );

  hr_mul_tree #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_tree (
      .a      (tree_a),
      .b      (tree_b),
      .product(tree_product)
  );

endmodule
