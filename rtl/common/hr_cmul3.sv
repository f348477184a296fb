// Three-stage complex multiplier

module hr_cmul3 #(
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
    output logic signed [A_WIDTH+B_WIDTH:0] product_im
);

  localparam int unsigned ProductWidth = A_WIDTH + B_WIDTH + 1;

  typedef struct packed {
    logic [ProductWidth-1:0] sum;
    logic [ProductWidth-1:0] carry;
  } carry_save_t;

  logic signed [     A_WIDTH-1:0] a_re_s1;
  logic signed [     A_WIDTH-1:0] a_im_s1;
  logic signed [     B_WIDTH-1:0] b_re_s1;
  logic signed [     B_WIDTH-1:0] b_im_s1;
  logic signed [     A_WIDTH-1:0] re_a_s1   [2];
  logic signed [     B_WIDTH-1:0] re_b_s1   [2];
  logic signed [     A_WIDTH-1:0] im_a_s1   [2];
  logic signed [     B_WIDTH-1:0] im_b_s1   [2];
  carry_save_t                    re_s1;
  carry_save_t                    im_s1;
  carry_save_t                    re_s2;
  carry_save_t                    im_s2;
  logic        [ProductWidth-1:0] re_sum_s2;
  logic        [ProductWidth-1:0] im_sum_s2;

  // Register operands
  always_ff @(posedge clk) begin
    if (enable) begin
      a_re_s1 <= a_re;
      a_im_s1 <= a_im;
      b_re_s1 <= b_re;
      b_im_s1 <= b_im;
    end
  end

  // Pair the products of each output
  assign re_a_s1[0] = a_re_s1;
  assign re_b_s1[0] = b_re_s1;
  assign re_a_s1[1] = a_im_s1;
  assign re_b_s1[1] = b_im_s1;
  assign im_a_s1[0] = a_re_s1;
  assign im_b_s1[0] = b_im_s1;
  assign im_a_s1[1] = a_im_s1;
  assign im_b_s1[1] = b_re_s1;

  // Compress both products of an output into one carry-save pair
  // The real part subtracts im * im by negating the Booth digits of its multiplier.
  hr_mul_csa #(
      .A_WIDTH (A_WIDTH),
      .B_WIDTH (B_WIDTH),
      .WIDTH   (ProductWidth),
      .PRODUCTS(2),
      .NEGATE  (2'b10)
  ) u_re (
      .a    (re_a_s1),
      .b    (re_b_s1),
      .sum  (re_s1.sum),
      .carry(re_s1.carry)
  );

  hr_mul_csa #(
      .A_WIDTH (A_WIDTH),
      .B_WIDTH (B_WIDTH),
      .WIDTH   (ProductWidth),
      .PRODUCTS(2),
      .NEGATE  (2'b00)
  ) u_im (
      .a    (im_a_s1),
      .b    (im_b_s1),
      .sum  (im_s1.sum),
      .carry(im_s1.carry)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      re_s2 <= re_s1;
      im_s2 <= im_s1;
    end
  end

  // Add each carry-save pair
  hr_prefix_adder #(
      .WIDTH(ProductWidth)
  ) u_re_adder (
      .a  (re_s2.sum),
      .b  (re_s2.carry),
      .sum(re_sum_s2)
  );

  hr_prefix_adder #(
      .WIDTH(ProductWidth)
  ) u_im_adder (
      .a  (im_s2.sum),
      .b  (im_s2.carry),
      .sum(im_sum_s2)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      product_re <= re_sum_s2;
      product_im <= im_sum_s2;
    end
  end

endmodule
