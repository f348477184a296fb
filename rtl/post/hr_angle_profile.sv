// Angle engine power profile

module hr_angle_profile
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter  int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax  = $clog2(AZIMUTH_LEN_MAX)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       z_valid,
    input  logic                       z_first,
    input  logic                       z_last,
    input  logic                       z_half,
    input  logic                       z_alone,
    input  logic                       z_buffer,
    input  logic  [Log2AzimuthMax-1:0] z_bin,
    input  iq16_t                      z_value       [GridLanes],
    output logic                       profile_valid,
    output logic                       profile_first,
    output logic                       profile_last,
    output logic                       profile_buffer,
    output logic  [Log2AzimuthMax-1:0] profile_bin,
    output logic  [    PowerWidth-1:0] profile_power,
    output logic                       sat_event
);

  localparam int unsigned Stages = 8;
  localparam int unsigned HalfSumWidth = PowerWidth + 3;
  localparam int unsigned TotalWidth = PowerWidth + 4;

  typedef struct packed {
    logic                      first;
    logic                      last;
    logic                      half;
    logic                      alone;
    logic                      buffer;
    logic [Log2AzimuthMax-1:0] bin;
  } framing_t;

  logic        [        Stages:1] valid_q;
  framing_t                       framing_q         [   Stages:1];
  logic signed [ SampleWidth-1:0] square_value      [2*GridLanes];
  logic        [HalfSumWidth-1:0] square_sum;
  logic        [HalfSumWidth-1:0] square_carry;
  logic        [HalfSumWidth-1:0] square_sum_s1_q;
  logic        [HalfSumWidth-1:0] square_carry_s1_q;
  logic        [HalfSumWidth-1:0] half_sum_s2_q;
  logic        [HalfSumWidth-1:0] half_sum_s3_q;
  logic        [HalfSumWidth-1:0] half_sum_s4_q;
  logic        [HalfSumWidth-1:0] half_sum_s5_q;
  logic        [HalfSumWidth-1:0] half_sum_s6_q;
  logic        [HalfSumWidth-1:0] partial_s6_q;
  logic        [HalfSumWidth-1:0] partial_read_data;
  logic        [  TotalWidth-1:0] total_s7_q;
  logic        [  PowerWidth-1:0] power_s8_q;
  logic                           sat_event_q;

  // Advance the framing with the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], z_valid};
    end
  end

  // Reset the framing, which leaves the unit with the profile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        framing_q[stage] <= '0;
      end
    end else begin
      if (z_valid) begin
        framing_q[1] <= '{
            first: z_first,
            last: z_last,
            half: z_half,
            alone: z_alone,
            buffer: z_buffer,
            bin: z_bin
        };
      end
      for (int stage = 2; stage <= Stages; stage++) begin
        if (valid_q[stage-1]) begin
          framing_q[stage] <= framing_q[stage-1];
        end
      end
    end
  end

  // Square and sum the eight rows of the pass in one carry-save tree
  // Every power is exact, so one tree over the sixteen squares gives the sum of the per-lane
  // powers bit for bit. The sum is then delayed to stage 5, where the first pass is read back.
  for (genvar lane = 0; lane < GridLanes; lane++) begin : g_lane
    assign square_value[2*lane]   = z_value[lane].i;
    assign square_value[2*lane+1] = z_value[lane].q;
  end

  hr_square_csa #(
      .WIDTH    (SampleWidth),
      .TERMS    (2 * GridLanes),
      .SUM_WIDTH(HalfSumWidth)
  ) u_square (
      .value(square_value),
      .sum  (square_sum),
      .carry(square_carry)
  );

  always_ff @(posedge clk) begin
    if (z_valid) begin
      square_sum_s1_q   <= square_sum;
      square_carry_s1_q <= square_carry;
    end
    if (valid_q[1]) begin
      half_sum_s2_q <= square_sum_s1_q + square_carry_s1_q;
    end
    if (valid_q[2]) begin
      half_sum_s3_q <= half_sum_s2_q;
    end
    if (valid_q[3]) begin
      half_sum_s4_q <= half_sum_s3_q;
    end
    if (valid_q[4]) begin
      half_sum_s5_q <= half_sum_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      half_sum_s6_q <= half_sum_s5_q;
      partial_s6_q  <= framing_q[5].alone ? '0 : partial_read_data;
    end
    if (valid_q[6]) begin
      total_s7_q <= TotalWidth'(half_sum_s6_q) + TotalWidth'(partial_s6_q);
    end
    if (valid_q[7]) begin
      power_s8_q <= total_s7_q[TotalWidth-1:PowerWidth] != '0 ? '1 : total_s7_q[PowerWidth-1:0];
    end
  end

  // Flag a clamped power of the pass that holds the whole sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event_q <= 1'b0;
    end else if (clear) begin
      sat_event_q <= 1'b0;
    end else begin
      sat_event_q <= valid_q[7] && (framing_q[7].half || framing_q[7].alone) &&
          total_s7_q[TotalWidth-1:PowerWidth] != '0;
    end
  end

  assign sat_event = sat_event_q;

  // Keep the first pass per bin until the second pass adds to it
  // Both passes emit bins in the same order, at least A cycles apart, so the read of a bin never
  // meets its write. A detection of one pass neither writes nor reads here.
  hr_ram_1r1w #(
      .WIDTH(HalfSumWidth),
      .DEPTH(AZIMUTH_LEN_MAX)
  ) u_partial (
      .clk          (clk),
      .write_enable (valid_q[6] && !framing_q[6].half && !framing_q[6].alone),
      .write_address(framing_q[6].bin),
      .write_data   (half_sum_s6_q),
      .read_enable  (valid_q[4] && framing_q[4].half && !framing_q[4].alone),
      .read_address (framing_q[4].bin),
      .read_data    (partial_read_data)
  );

  // Offer the whole sums to the peak search
  assign profile_valid  = valid_q[Stages] && (framing_q[Stages].half || framing_q[Stages].alone);
  assign profile_first  = framing_q[Stages].first;
  assign profile_last   = framing_q[Stages].last;
  assign profile_buffer = framing_q[Stages].buffer;
  assign profile_bin    = framing_q[Stages].bin;
  assign profile_power  = power_s8_q;

endmodule
