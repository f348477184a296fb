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

  localparam int unsigned PartialWidth = A_WIDTH + B_WIDTH;
  localparam int unsigned ProductWidth = A_WIDTH + B_WIDTH + 1;

  logic signed [     A_WIDTH-1:0] a_re_s1;
  logic signed [     A_WIDTH-1:0] a_im_s1;
  logic signed [     B_WIDTH-1:0] b_re_s1;
  logic signed [     B_WIDTH-1:0] b_im_s1;
  logic signed [PartialWidth-1:0] re_re;
  logic signed [PartialWidth-1:0] im_im;
  logic signed [PartialWidth-1:0] re_im;
  logic signed [PartialWidth-1:0] im_re;
  logic signed [PartialWidth-1:0] re_re_s2;
  logic signed [PartialWidth-1:0] im_im_s2;
  logic signed [PartialWidth-1:0] re_im_s2;
  logic signed [PartialWidth-1:0] im_re_s2;

  // Register operands
  always_ff @(posedge clk) begin
    if (enable) begin
      a_re_s1 <= a_re;
      a_im_s1 <= a_im;
      b_re_s1 <= b_re;
      b_im_s1 <= b_im;
    end
  end

  // Form partial products
  hr_mul_tree #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_re_re (
      .a      (a_re_s1),
      .b      (b_re_s1),
      .product(re_re)
  );

  hr_mul_tree #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_im_im (
      .a      (a_im_s1),
      .b      (b_im_s1),
      .product(im_im)
  );

  hr_mul_tree #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_re_im (
      .a      (a_re_s1),
      .b      (b_im_s1),
      .product(re_im)
  );

  hr_mul_tree #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(B_WIDTH)
  ) u_im_re (
      .a      (a_im_s1),
      .b      (b_re_s1),
      .product(im_re)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      re_re_s2 <= re_re;
      im_im_s2 <= im_im;
      re_im_s2 <= re_im;
      im_re_s2 <= im_re;
    end
  end

  // Sum partial products
  always_ff @(posedge clk) begin
    if (enable) begin
      product_re <= ProductWidth'(re_re_s2) - ProductWidth'(im_im_s2);
      product_im <= ProductWidth'(re_im_s2) + ProductWidth'(im_re_s2);
    end
  end

endmodule
