// Angle engine phase correction and calibration

module hr_angle_correct
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    parameter int unsigned TX_MAX = 12,
    localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX),
    localparam int unsigned ChannelWidth = $clog2(16 * TX_MAX)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic              [       TxWidth-1:0] cfg_tx_count,
    input  logic              [  Log2LenWidth-1:0] cfg_log2_azimuth,
    input  logic                                   info_valid,
    output logic                                   info_ready,
    input  scaled_detection_t                      info_detection,
    input  logic              [              31:0] info_step,
    input  logic                                   beat_valid,
    output logic                                   beat_ready,
    input  logic              [  AxiDataWidth-1:0] beat_data,
    output logic                                   lookup_enable,
    output logic              [  ChannelWidth-1:0] lookup_channel,
    input  logic                                   lookup_blocked,
    input  cal_t                                   lookup_va_cal,
    input  logic                                   lookup_antenna_enable,
    input  logic              [  AzimuthWidth-1:0] lookup_antenna_column,
    input  logic              [ElevationWidth-1:0] lookup_antenna_row,
    input  logic              [               1:0] grid_free,
    output logic                                   claim_valid,
    output logic                                   claim_buffer,
    output scaled_detection_t                      claim_detection,
    output logic                                   acc_valid,
    output logic                                   acc_buffer,
    output logic                                   acc_enable,
    output logic              [ElevationWidth-1:0] acc_row,
    output logic              [Log2AzimuthMax-1:0] acc_column,
    output iq16_t                                  acc_value,
    output logic                                   acc_last,
    output logic              [               1:0] sat_count
);

  localparam int unsigned Stages = 10;
  localparam int unsigned PhaseIndexWidth = 10;
  localparam int unsigned MagnitudeWidth = TwiddleWidth - 1;
  localparam int unsigned TurnWidth = SampleWidth + TwiddleWidth + 1;
  localparam int unsigned CalWidth = 2 * SampleWidth + 1;
  localparam logic [7:0] OctantLimit = 8'd128;

  // Channel sequencing
  logic                              fill_buffer_q;
  logic        [   ChannelWidth-1:0] channel_q;
  logic        [               31:0] phase_q;
  logic                              last_channel;
  logic                              issue;

  // Twiddle fold
  logic        [PhaseIndexWidth-1:0] phase_index;
  logic        [                7:0] fold_offset;
  logic                              fold_swap;
  logic        [                7:0] fold_address;
  logic        [ MagnitudeWidth-1:0] rom_cosine_s1;
  logic        [ MagnitudeWidth-1:0] rom_sine_s1;
  logic        [ MagnitudeWidth-1:0] real_magnitude_s1;
  logic        [ MagnitudeWidth-1:0] imag_magnitude_s1;
  twiddle_t                          twiddle_s1;

  // Stage registers
  logic        [           Stages:1] valid_q;
  logic        [           Stages:1] last_q;
  logic        [           Stages:1] buffer_q;
  iq16_t                             sample_s1_q;
  logic signed [  ExponentWidth-1:0] exponent_s1_q;
  logic        [                1:0] quadrant_s1_q;
  logic                              swap_s1_q;
  iq16_t                             sample_s2_q;
  twiddle_t                          twiddle_s2_q;
  cal_t                              va_cal_q          [     6:3];
  logic        [           Stages:3] antenna_enable_q;
  logic        [   AzimuthWidth-1:0] antenna_column_q  [Stages:3];
  logic        [ ElevationWidth-1:0] antenna_row_q     [Stages:3];
  logic signed [      TurnWidth-1:0] turned_re_s5;
  logic signed [      TurnWidth-1:0] turned_im_s5;
  iq16_t                             turned_s5;
  iq16_t                             turned_s6_q;
  logic signed [       CalWidth-1:0] calibrated_re_s9;
  logic signed [       CalWidth-1:0] calibrated_im_s9;
  iq16_t                             calibrated_s9;
  iq16_t                             calibrated_s10_q;
  logic        [   AzimuthWidth-1:0] column_mask;

  // Saturation events
  logic                              turn_sat_re;
  logic                              turn_sat_im;
  logic                              calibrate_sat_re;
  logic                              calibrate_sat_im;
  logic        [                1:0] sat_count_q;

  // Scale one part by the block exponent
  // A right shift is by one bit at most, where rnd(u, 1) rounds a tie up exactly when bit 1 is set.
  function automatic logic [SampleWidth-1:0] scale_part(
      input logic signed [SampleWidth-1:0] part, input logic signed [ExponentWidth-1:0] exponent);
    logic signed [SampleWidth-1:0] half;
    half = part >>> 1;
    if (exponent < 0) begin
      return half + SampleWidth'(part[0] && part[1]);
    end
    return part << exponent[ExponentWidth-2:0];
  endfunction

  // Issue one channel per cycle
  // The first channel of a detection claims a cleared grid buffer. A table read from the
  // registers takes the table port for one cycle, so no channel is issued then.
  assign last_channel = channel_q[ChannelWidth-1:4] == (ChannelWidth - 4)'(cfg_tx_count - 1'b1) &&
      channel_q[3:0] == 4'hF;
  assign issue = info_valid && beat_valid && !lookup_blocked &&
      (channel_q != '0 || grid_free[fill_buffer_q]);
  assign beat_ready = issue && channel_q[LaneWidth-1:0] == '1;
  assign info_ready = issue && last_channel;
  assign lookup_enable = issue;
  assign lookup_channel = channel_q;
  assign claim_valid = issue && channel_q == '0;
  assign claim_buffer = fill_buffer_q;
  assign claim_detection = info_detection;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buffer_q <= 1'b0;
      channel_q     <= '0;
      phase_q       <= '0;
    end else if (clear) begin
      fill_buffer_q <= 1'b0;
      channel_q     <= '0;
      phase_q       <= '0;
    end else if (issue) begin
      if (last_channel) begin
        fill_buffer_q <= !fill_buffer_q;
        channel_q     <= '0;
        phase_q       <= '0;
      end else begin
        channel_q <= channel_q + 1'b1;
        if (channel_q[3:0] == 4'hF) begin
          phase_q <= phase_q + info_step;
        end
      end
    end
  end

  // Fold the phase into the twiddle octant
  assign phase_index = phase_q[31:32-PhaseIndexWidth];
  assign fold_offset = phase_index[7:0];
  assign fold_swap = fold_offset > OctantLimit;
  assign fold_address = fold_swap ? 8'(9'd256 - {1'b0, fold_offset}) : fold_offset;

  hr_twiddle_rom u_rom (
      .clk         (clk),
      .enable      (1'b1),
      .read_address(fold_address),
      .read_cosine (rom_cosine_s1),
      .read_sine   (rom_sine_s1)
  );

  // Advance the stage flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (clear) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], issue};
      last_q  <= {last_q[Stages-1:1], issue && last_channel};
    end
  end

  always_ff @(posedge clk) begin
    buffer_q <= {buffer_q[Stages-1:1], fill_buffer_q};
  end

  // Pick the channel from its beat
  always_ff @(posedge clk) begin
    sample_s1_q   <= beat_data[32*channel_q[LaneWidth-1:0]+:32];
    exponent_s1_q <= info_detection.exponent;
    quadrant_s1_q <= phase_index[9:8];
    swap_s1_q     <= fold_swap;
  end

  // Rotate the octant value into its quadrant
  assign real_magnitude_s1 = swap_s1_q ? rom_sine_s1 : rom_cosine_s1;
  assign imag_magnitude_s1 = swap_s1_q ? rom_cosine_s1 : rom_sine_s1;

  always_comb begin
    unique case (quadrant_s1_q)
      2'd0: begin
        twiddle_s1.re = TwiddleWidth'(real_magnitude_s1);
        twiddle_s1.im = -TwiddleWidth'(imag_magnitude_s1);
      end
      2'd1: begin
        twiddle_s1.re = -TwiddleWidth'(imag_magnitude_s1);
        twiddle_s1.im = -TwiddleWidth'(real_magnitude_s1);
      end
      2'd2: begin
        twiddle_s1.re = -TwiddleWidth'(real_magnitude_s1);
        twiddle_s1.im = TwiddleWidth'(imag_magnitude_s1);
      end
      default: begin
        twiddle_s1.re = TwiddleWidth'(imag_magnitude_s1);
        twiddle_s1.im = TwiddleWidth'(real_magnitude_s1);
      end
    endcase
  end

  // Apply the block exponent
  always_ff @(posedge clk) begin
    sample_s2_q.i <= scale_part(sample_s1_q.i, exponent_s1_q);
    sample_s2_q.q <= scale_part(sample_s1_q.q, exponent_s1_q);
    twiddle_s2_q  <= twiddle_s1;
  end

  // Delay the table entries to their use
  // Table data is registered in the table block and valid from stage 2.
  always_ff @(posedge clk) begin
    va_cal_q[3]         <= lookup_va_cal;
    antenna_enable_q[3] <= lookup_antenna_enable;
    antenna_column_q[3] <= lookup_antenna_column;
    antenna_row_q[3]    <= lookup_antenna_row;
    for (int stage = 4; stage <= 6; stage++) begin
      va_cal_q[stage] <= va_cal_q[stage-1];
    end
    for (int stage = 4; stage <= Stages; stage++) begin
      antenna_enable_q[stage] <= antenna_enable_q[stage-1];
      antenna_column_q[stage] <= antenna_column_q[stage-1];
      antenna_row_q[stage]    <= antenna_row_q[stage-1];
    end
  end

  // Correct the Doppler phase
  hr_cmul3 #(
      .A_WIDTH(SampleWidth),
      .B_WIDTH(TwiddleWidth)
  ) u_turn (
      .clk       (clk),
      .enable    (1'b1),
      .a_re      (sample_s2_q.i),
      .a_im      (sample_s2_q.q),
      .b_re      (twiddle_s2_q.re),
      .b_im      (twiddle_s2_q.im),
      .product_re(turned_re_s5),
      .product_im(turned_im_s5)
  );

  hr_round_sat #(
      .IN_WIDTH   (TurnWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(5)
  ) u_turn_round_re (
      .value_in (turned_re_s5),
      .shift    (5'(TwiddleFracBits)),
      .value_out(turned_s5.i),
      .saturated(turn_sat_re)
  );

  hr_round_sat #(
      .IN_WIDTH   (TurnWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(5)
  ) u_turn_round_im (
      .value_in (turned_im_s5),
      .shift    (5'(TwiddleFracBits)),
      .value_out(turned_s5.q),
      .saturated(turn_sat_im)
  );

  always_ff @(posedge clk) begin
    turned_s6_q <= turned_s5;
  end

  // Apply the virtual-array calibration
  hr_cmul3 #(
      .A_WIDTH(SampleWidth),
      .B_WIDTH(SampleWidth)
  ) u_calibrate (
      .clk       (clk),
      .enable    (1'b1),
      .a_re      (turned_s6_q.i),
      .a_im      (turned_s6_q.q),
      .b_re      (va_cal_q[6].re),
      .b_im      (va_cal_q[6].im),
      .product_re(calibrated_re_s9),
      .product_im(calibrated_im_s9)
  );

  hr_round_sat #(
      .IN_WIDTH   (CalWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(5)
  ) u_calibrate_round_re (
      .value_in (calibrated_re_s9),
      .shift    (5'(CalFracBits)),
      .value_out(calibrated_s9.i),
      .saturated(calibrate_sat_re)
  );

  hr_round_sat #(
      .IN_WIDTH   (CalWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(5)
  ) u_calibrate_round_im (
      .value_in (calibrated_im_s9),
      .shift    (5'(CalFracBits)),
      .value_out(calibrated_s9.q),
      .saturated(calibrate_sat_im)
  );

  always_ff @(posedge clk) begin
    calibrated_s10_q <= calibrated_s9;
  end

  // Send the channel to its grid point
  // A column beyond A keeps its low log2 A bits.
  assign column_mask = AzimuthWidth'((1 << cfg_log2_azimuth) - 1);
  assign acc_valid   = valid_q[Stages];
  assign acc_buffer  = buffer_q[Stages];
  assign acc_last    = last_q[Stages];
  assign acc_enable  = antenna_enable_q[Stages];
  assign acc_row     = antenna_row_q[Stages];
  assign acc_column  = Log2AzimuthMax'(antenna_column_q[Stages] & column_mask);
  assign acc_value   = calibrated_s10_q;

  // Count the events of both roundings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_q <= '0;
    end else if (clear) begin
      sat_count_q <= '0;
    end else begin
      sat_count_q <= 2'(valid_q[5] && (turn_sat_re || turn_sat_im)) +
          2'(valid_q[9] && (calibrate_sat_re || calibrate_sat_im));
    end
  end

  assign sat_count = sat_count_q;

endmodule
