// Log2 approximation, Q5.11

module hr_log2
  import hr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  enable,
    input  logic                  in_valid,
    input  logic [PowerWidth-1:0] in_value,
    output logic                  out_valid,
    output logic [ Log2Width-1:0] out_value
);

  localparam int unsigned ExponentWidth = $clog2(PowerWidth);
  localparam int unsigned FractionWidth = Log2FracBits;
  localparam int unsigned SegmentBits = 4;
  localparam int unsigned Segments = 2 ** SegmentBits;
  localparam int unsigned CorrectionWidth = 8;
  localparam int unsigned SumWidth = Log2Width + 1;

  // Midpoint correction per segment, 2048 * (log2(1 + m) - m) at m = (i + 0.5) / 16
  localparam logic [CorrectionWidth-1:0] Correction[Segments] = '{
      8'd27,
      8'd73,
      8'd109,
      8'd137,
      8'd156,
      8'd169,
      8'd175,
      8'd176,
      8'd171,
      8'd161,
      8'd147,
      8'd128,
      8'd106,
      8'd80,
      8'd50,
      8'd17
  };

  logic                     valid_s1_q;
  logic                     zero_s1_q;
  logic [ExponentWidth-1:0] exponent_s1_q;
  logic [   PowerWidth-1:0] value_s1_q;
  logic [ExponentWidth-1:0] exponent_d;

  logic                     valid_s2_q;
  logic                     zero_s2_q;
  logic [ExponentWidth-1:0] exponent_s2_q;
  logic [FractionWidth-1:0] fraction_s2_q;
  logic [FractionWidth-1:0] fraction_d;

  logic                     valid_s3_q;
  logic [    Log2Width-1:0] value_s3_q;
  logic [     SumWidth-1:0] sum;
  logic [  SegmentBits-1:0] segment;

  // Find the leading one
  always_comb begin
    exponent_d = '0;
    for (int bit_index = 0; bit_index < PowerWidth; bit_index++) begin
      if (in_value[bit_index]) begin
        exponent_d = ExponentWidth'(bit_index);
      end
    end
  end

  // Take the bits below the leading one
  assign fraction_d = FractionWidth'((value_s1_q << (ExponentWidth'(PowerWidth - 1) - exponent_s1_q)) >>
                                     (PowerWidth - 1 - FractionWidth));

  // Add the exponent, fraction and segment correction
  assign segment = fraction_s2_q[FractionWidth-1-:SegmentBits];
  assign sum = SumWidth'({exponent_s2_q, fraction_s2_q}) + SumWidth'(Correction[segment]);

  // Advance valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else if (enable) begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  // Advance the datapath
  always_ff @(posedge clk) begin
    if (enable) begin
      zero_s1_q     <= in_value == '0;
      exponent_s1_q <= exponent_d;
      value_s1_q    <= in_value;

      zero_s2_q     <= zero_s1_q;
      exponent_s2_q <= exponent_s1_q;
      fraction_s2_q <= fraction_d;

      if (zero_s2_q) begin
        value_s3_q <= '0;
      end else if (sum[SumWidth-1]) begin
        value_s3_q <= '1;
      end else begin
        value_s3_q <= sum[Log2Width-1:0];
      end
    end
  end

  assign out_valid = valid_s3_q;
  assign out_value = value_s3_q;

endmodule
