// FFT twiddle multiplier stage

module hr_fft_twiddle #(
    parameter int unsigned QUARTER_LOG2  = 1,
    parameter int unsigned CONTEXT_WIDTH = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                enable,
    input  logic                                cfg_lone,
    input  logic                                in_valid,
    input  hr_pkg::cplx24_t                     in_data,
    input  logic            [CONTEXT_WIDTH-1:0] in_context,
    output logic                                out_valid,
    output hr_pkg::cplx24_t                     out_data,
    output logic            [CONTEXT_WIDTH-1:0] out_context,
    output logic                                out_sat
);

  localparam int unsigned Width = hr_pkg::FftDataWidth;
  localparam int unsigned TwiddleWidth = hr_pkg::TwiddleWidth;
  localparam int unsigned FracBits = hr_pkg::TwiddleFracBits;
  localparam int unsigned ProductWidth = Width + TwiddleWidth + 1;
  localparam int unsigned QuotientWidth = ProductWidth - FracBits;
  localparam int unsigned TableLog2 = 10;
  localparam int unsigned PositionWidth = QUARTER_LOG2 + 2;
  localparam int unsigned IndexShift = TableLog2 - PositionWidth;
  localparam int unsigned MagnitudeWidth = TwiddleWidth - 1;
  localparam logic [7:0] OctantLimit = 8'd128;
  localparam logic signed [Width-1:0] DataMax = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic signed [Width-1:0] DataMin = {1'b1, {(Width - 1) {1'b0}}};

  logic             [ PositionWidth-1:0] position_q;
  logic             [ PositionWidth-1:0] position_next;
  logic             [  QUARTER_LOG2-1:0] position_offset;
  logic             [               1:0] exponent_factor;
  logic             [ PositionWidth-1:0] exponent;
  logic             [     TableLog2-1:0] table_index;
  logic             [               7:0] table_offset;
  logic                                  fold_swap;
  logic             [               7:0] fold_address;
  logic             [               4:0] valid_q;
  logic             [ CONTEXT_WIDTH-1:0] context_q       [6];
  hr_pkg::cplx24_t                       data_s1;
  hr_pkg::cplx24_t                       data_s2;
  logic             [               1:0] quadrant_s1;
  logic             [               1:0] quadrant_s2;
  logic                                  swap_s1;
  logic                                  swap_s2;
  logic             [               7:0] rom_address_s1;
  logic             [MagnitudeWidth-1:0] rom_cosine_s2;
  logic             [MagnitudeWidth-1:0] rom_sine_s2;
  logic             [MagnitudeWidth-1:0] real_magnitude;
  logic             [MagnitudeWidth-1:0] imag_magnitude;
  hr_pkg::twiddle_t                      twiddle;
  logic signed      [  ProductWidth-1:0] product_re_s5;
  logic signed      [  ProductWidth-1:0] product_im_s5;
  logic             [         Width-1:0] rounded_re;
  logic             [         Width-1:0] rounded_im;
  logic                                  rounded_re_sat;
  logic                                  rounded_im_sat;
  logic                                  out_valid_q;
  hr_pkg::cplx24_t                       out_data_q;
  logic                                  out_sat_q;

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
      out_sat_q <= 1'b0;
    end else if (clear) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
      out_sat_q <= 1'b0;
    end else if (enable) begin
      valid_q <= {valid_q[3:0], in_valid};
      out_valid_q <= valid_q[4];
      out_sat_q <= valid_q[4] && (rounded_re_sat || rounded_im_sat);
    end
  end

  // Carry the context alongside the samples
  always_ff @(posedge clk) begin
    if (enable) begin
      context_q[0] <= in_context;
      for (int index = 1; index < 6; index++) begin
        context_q[index] <= context_q[index-1];
      end
    end
  end

  assign out_context = context_q[5];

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

  // Rotate the octant value into its quadrant
  assign real_magnitude = swap_s2 ? rom_sine_s2 : rom_cosine_s2;
  assign imag_magnitude = swap_s2 ? rom_cosine_s2 : rom_sine_s2;

  always_comb begin
    unique case (quadrant_s2)
      2'd0: begin
        twiddle.re = TwiddleWidth'(real_magnitude);
        twiddle.im = -TwiddleWidth'(imag_magnitude);
      end
      2'd1: begin
        twiddle.re = -TwiddleWidth'(imag_magnitude);
        twiddle.im = -TwiddleWidth'(real_magnitude);
      end
      2'd2: begin
        twiddle.re = -TwiddleWidth'(real_magnitude);
        twiddle.im = TwiddleWidth'(imag_magnitude);
      end
      default: begin
        twiddle.re = TwiddleWidth'(imag_magnitude);
        twiddle.im = TwiddleWidth'(real_magnitude);
      end
    endcase
  end

  hr_cmul3 #(
      .A_WIDTH(Width),
      .B_WIDTH(TwiddleWidth)
  ) u_cmul (
      .clk       (clk),
      .enable    (enable),
      .a_re      (data_s2.re),
      .a_im      (data_s2.im),
      .b_re      (twiddle.re),
      .b_im      (twiddle.im),
      .product_re(product_re_s5),
      .product_im(product_im_s5)
  );

  // Round and saturate the product
  assign {rounded_re_sat, rounded_re} = round_saturate(product_re_s5);
  assign {rounded_im_sat, rounded_im} = round_saturate(product_im_s5);

  always_ff @(posedge clk) begin
    if (enable) begin
      out_data_q.re <= rounded_re;
      out_data_q.im <= rounded_im;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_sat   = out_sat_q;

endmodule
