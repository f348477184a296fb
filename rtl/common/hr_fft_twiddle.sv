// FFT twiddle multiplier stage

module hr_fft_twiddle #(
    parameter int unsigned QUARTER_LOG2  = 1,
    parameter int unsigned LANES         = 1,
    parameter int unsigned CONTEXT_WIDTH = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                enable,
    input  logic                                cfg_lone,
    input  logic                                in_valid,
    input  hr_pkg::cplx24_t [        LANES-1:0] in_data,
    input  logic            [CONTEXT_WIDTH-1:0] in_context,
    output logic                                out_valid,
    output hr_pkg::cplx24_t [        LANES-1:0] out_data,
    output logic            [CONTEXT_WIDTH-1:0] out_context,
    output logic            [        LANES-1:0] out_sat
);

  localparam int unsigned Width = hr_pkg::FftDataWidth;
  localparam int unsigned TwiddleWidth = hr_pkg::TwiddleWidth;
  localparam int unsigned FracBits = hr_pkg::TwiddleFracBits;
  localparam int unsigned SumWidth = Width + 1;
  localparam int unsigned ProductWidth = Width + TwiddleWidth + 1;
  localparam int unsigned QuotientWidth = ProductWidth - FracBits;
  localparam int unsigned TableLog2 = 10;
  localparam int unsigned PositionWidth = QUARTER_LOG2 + 2;
  localparam int unsigned IndexShift = TableLog2 - PositionWidth;
  localparam int unsigned MagnitudeWidth = TwiddleWidth - 1;
  localparam int unsigned Latency = 6;
  localparam logic [7:0] OctantLimit = 8'd128;
  localparam logic signed [Width-1:0] DataMax = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic signed [Width-1:0] DataMin = {1'b1, {(Width - 1) {1'b0}}};

  // Operands of the three products, with the twiddle terms folded into place
  typedef struct packed {
    logic signed [TwiddleWidth-1:0] real_part;
    logic signed [TwiddleWidth-1:0] imag_less_real;
    logic signed [TwiddleWidth-1:0] real_plus_imag;
  } terms_t;

  logic            [ PositionWidth-1:0]                   position_q;
  logic            [ PositionWidth-1:0]                   position_next;
  logic            [  QUARTER_LOG2-1:0]                   position_offset;
  logic            [               1:0]                   exponent_factor;
  logic            [ PositionWidth-1:0]                   exponent;
  logic            [     TableLog2-1:0]                   table_index;
  logic            [               7:0]                   table_offset;
  logic                                                   fold_swap;
  logic            [               7:0]                   fold_address;
  logic            [       Latency-2:0]                   valid_q;
  logic            [ CONTEXT_WIDTH-1:0]                   context_q         [Latency];
  logic            [               1:0]                   quadrant_s1;
  logic            [               1:0]                   quadrant_s2;
  logic                                                   swap_s1;
  logic                                                   swap_s2;
  logic            [               7:0]                   rom_address_s1;
  logic            [MagnitudeWidth-1:0]                   rom_cosine_s2;
  logic            [MagnitudeWidth-1:0]                   rom_sine_s2;
  logic            [MagnitudeWidth-1:0]                   rom_sum_s2;
  logic            [MagnitudeWidth-1:0]                   rom_difference_s2;
  logic            [MagnitudeWidth-1:0]                   real_magnitude;
  logic            [MagnitudeWidth-1:0]                   imag_magnitude;
  logic signed     [  TwiddleWidth-1:0]                   pair_sum;
  logic signed     [  TwiddleWidth-1:0]                   pair_difference;
  terms_t                                                 terms;
  terms_t                                                 terms_s3;
  hr_pkg::cplx24_t [         LANES-1:0]                   data_s1;
  hr_pkg::cplx24_t [         LANES-1:0]                   data_s2;
  hr_pkg::cplx24_t [         LANES-1:0]                   data_s3;
  logic signed     [         LANES-1:0][    SumWidth-1:0] data_sum_s2;
  logic signed     [         LANES-1:0][    SumWidth-1:0] data_sum_s3;
  logic signed     [         LANES-1:0][ProductWidth-1:0] product_re_s5;
  logic signed     [         LANES-1:0][ProductWidth-1:0] product_im_s5;
  logic            [         LANES-1:0]                   rounded_sat;
  logic                                                   out_valid_q;
  hr_pkg::cplx24_t [         LANES-1:0]                   out_data_q;
  logic            [         LANES-1:0]                   out_sat_q;

  // Round to nearest with ties to even, then clamp to the data width
  function automatic logic [Width:0] round_saturate(input logic signed [ProductWidth-1:0] value);
    logic signed [QuotientWidth-1:0] quotient;
    logic [FracBits-1:0] remainder;
    logic round_up;
    logic signed [QuotientWidth-1:0] rounded;
    quotient  = QuotientWidth'(value >>> FracBits);
    remainder = value[FracBits-1:0];
    round_up  = remainder[FracBits-1] && ((remainder[FracBits-2:0] != '0) || quotient[0]);
    rounded   = quotient + QuotientWidth'(round_up);
    // Clamp when the bits above the data width are not all copies of its sign
    if (rounded[QuotientWidth-1:Width-1] != '0 && rounded[QuotientWidth-1:Width-1] != '1) begin
      return {1'b1, rounded[QuotientWidth-1] ? DataMin : DataMax};
    end
    return {1'b0, rounded[Width-1:0]};
  endfunction

  // Split the position into quarter and offset
  // In lone mode the position wraps at half the block, so the upper quarter
  // bit stays low and the factor is 0 or 2.
  assign position_offset = position_q[QUARTER_LOG2-1:0];
  assign exponent_factor[0] = position_q[QUARTER_LOG2+1];
  assign exponent_factor[1] = position_q[QUARTER_LOG2];
  assign exponent = (exponent_factor[0] ? PositionWidth'(position_offset) : '0) +
      (exponent_factor[1] ? {1'b0, position_offset, 1'b0} : '0);
  assign table_index = TableLog2'(exponent) << IndexShift;

  // Fold the index into the first octant
  assign table_offset = table_index[7:0];
  assign fold_swap = (table_offset > OctantLimit);
  assign fold_address = fold_swap ? 8'(9'd256 - {1'b0, table_offset}) : table_offset;

  always_comb begin
    position_next = position_q + 1'b1;
    if (cfg_lone) begin
      position_next[PositionWidth-1] = 1'b0;
    end
  end

  // Count samples within the twiddle block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (clear) begin
      position_q <= '0;
    end else if (enable && in_valid) begin
      position_q <= position_next;
    end
  end

  // Track valid through address, table and multiplier stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
      out_sat_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
      out_sat_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Latency-3:0], in_valid};
      out_valid_q <= valid_q[Latency-2];
      out_sat_q <= valid_q[Latency-2] ? rounded_sat : '0;
    end
  end

  // Carry the context alongside the samples
  always_ff @(posedge clk) begin
    if (enable) begin
      context_q[0] <= in_context;
      for (int index = 1; index < Latency; index++) begin
        context_q[index] <= context_q[index-1];
      end
    end
  end

  assign out_context = context_q[Latency-1];

  // Register data and fold controls ahead of the table
  always_ff @(posedge clk) begin
    if (enable) begin
      data_s1 <= in_data;
      quadrant_s1 <= table_index[9:8];
      swap_s1 <= fold_swap;
      rom_address_s1 <= fold_address;
      data_s2 <= data_s1;
      quadrant_s2 <= quadrant_s1;
      swap_s2 <= swap_s1;
    end
  end

  hr_twiddle_rom u_rom (
      .clk         (clk),
      .enable      (enable),
      .read_address(rom_address_s1),
      .read_cosine (rom_cosine_s2),
      .read_sine   (rom_sine_s2)
  );

  hr_twiddle_terms_rom u_terms_rom (
      .clk            (clk),
      .enable         (enable),
      .read_address   (rom_address_s1),
      .read_sum       (rom_sum_s2),
      .read_difference(rom_difference_s2)
  );

  // Rotate the octant terms into their quadrant
  // The sum of the two parts keeps its magnitude under the octant swap, and
  // their difference changes sign.
  assign real_magnitude = swap_s2 ? rom_sine_s2 : rom_cosine_s2;
  assign imag_magnitude = swap_s2 ? rom_cosine_s2 : rom_sine_s2;
  assign pair_sum = TwiddleWidth'(rom_sum_s2);
  assign pair_difference = swap_s2 ? -TwiddleWidth'(rom_difference_s2) :
      TwiddleWidth'(rom_difference_s2);

  always_comb begin
    unique case (quadrant_s2)
      2'd0: begin
        terms.real_part      = TwiddleWidth'(real_magnitude);
        terms.imag_less_real = -pair_sum;
        terms.real_plus_imag = pair_difference;
      end
      2'd1: begin
        terms.real_part      = -TwiddleWidth'(imag_magnitude);
        terms.imag_less_real = -pair_difference;
        terms.real_plus_imag = -pair_sum;
      end
      2'd2: begin
        terms.real_part      = -TwiddleWidth'(real_magnitude);
        terms.imag_less_real = pair_sum;
        terms.real_plus_imag = -pair_difference;
      end
      default: begin
        terms.real_part      = TwiddleWidth'(imag_magnitude);
        terms.imag_less_real = pair_difference;
        terms.real_plus_imag = pair_sum;
      end
    endcase
  end

  // Register the operands of the products
  always_ff @(posedge clk) begin
    if (enable) begin
      terms_s3 <= terms;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [ProductWidth-1:0] sum_product;
    logic signed [ProductWidth-2:0] real_product;
    logic signed [ProductWidth-2:0] imag_product;
    logic signed [ProductWidth-1:0] sum_product_s4;
    logic signed [ProductWidth-2:0] real_product_s4;
    logic signed [ProductWidth-2:0] imag_product_s4;
    logic        [       Width-1:0] rounded_re;
    logic        [       Width-1:0] rounded_im;
    logic                           rounded_re_sat;
    logic                           rounded_im_sat;

    // Add the two data parts one stage ahead of the products
    always_ff @(posedge clk) begin
      if (enable) begin
        data_sum_s2[lane] <= SumWidth'(data_s1[lane].re) + SumWidth'(data_s1[lane].im);
        data_sum_s3[lane] <= data_sum_s2[lane];
        data_s3[lane] <= data_s2[lane];
      end
    end

    // Form the three products
    // With b the twiddle, re = b_re (a_re + a_im) - a_im (b_re + b_im) and
    // im = b_re (a_re + a_im) + a_re (b_im - b_re), exactly.
    hr_mul_tree #(
        .A_WIDTH(SumWidth),
        .B_WIDTH(TwiddleWidth)
    ) u_sum_product (
        .a      (data_sum_s3[lane]),
        .b      (terms_s3.real_part),
        .product(sum_product)
    );

    hr_mul_tree #(
        .A_WIDTH(Width),
        .B_WIDTH(TwiddleWidth)
    ) u_imag_product (
        .a      (data_s3[lane].im),
        .b      (terms_s3.real_plus_imag),
        .product(imag_product)
    );

    hr_mul_tree #(
        .A_WIDTH(Width),
        .B_WIDTH(TwiddleWidth)
    ) u_real_product (
        .a      (data_s3[lane].re),
        .b      (terms_s3.imag_less_real),
        .product(real_product)
    );

    always_ff @(posedge clk) begin
      if (enable) begin
        sum_product_s4  <= sum_product;
        real_product_s4 <= real_product;
        imag_product_s4 <= imag_product;
      end
    end

    // Combine the products
    always_ff @(posedge clk) begin
      if (enable) begin
        product_re_s5[lane] <= sum_product_s4 - ProductWidth'(imag_product_s4);
        product_im_s5[lane] <= sum_product_s4 + ProductWidth'(real_product_s4);
      end
    end

    // Round and saturate the product
    assign {rounded_re_sat, rounded_re} = round_saturate(product_re_s5[lane]);
    assign {rounded_im_sat, rounded_im} = round_saturate(product_im_s5[lane]);
    assign rounded_sat[lane] = rounded_re_sat || rounded_im_sat;

    always_ff @(posedge clk) begin
      if (enable) begin
        out_data_q[lane].re <= rounded_re;
        out_data_q[lane].im <= rounded_im;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_sat   = out_sat_q;

endmodule
