// Angle engine elevation FFT

module hr_angle_elevation
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX),
    localparam int unsigned SpectrumAddrWidth = Log2AzimuthMax + 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic              [                  3:0] cfg_el_scale,
    input  logic              [                  3:0] cfg_el_shift,
    input  logic                                      job_valid,
    output logic                                      job_ready,
    input  peak_job_t                                 job,
    input  scaled_detection_t                         spectrum_detection     [2],
    input  logic              [                  1:0] spectrum_halves        [2],
    output logic                                      spectrum_read_enable,
    output logic              [SpectrumAddrWidth-1:0] spectrum_read_address,
    input  logic              [     AxiDataWidth-1:0] spectrum_read_data,
    output logic                                      spectrum_release_valid,
    output logic                                      spectrum_release_buffer,
    output logic                                      item_valid,
    input  logic                                      item_ready,
    output peak_item_t                                item,
    output logic              [                  4:0] sat_count
);

  localparam int unsigned Rows = ElevationLen;
  localparam int unsigned Peaks = 2;
  localparam int unsigned Words = 2 * Peaks;

  typedef enum logic [2:0] {
    PhaseIdle  = 3'd0,
    PhaseRead  = 3'd1,
    PhaseFeed  = 3'd2,
    PhaseDrain = 3'd3,
    PhaseEmit  = 3'd4
  } phase_e;

  // Job state
  phase_e                                 phase_q;
  peak_job_t                              job_q;
  scaled_detection_t                      detection_q;
  logic              [               1:0] halves_q;
  logic                                   last_peak_q;
  logic              [               1:0] read_step_q;
  logic                                   read_pending_q;
  logic              [               1:0] read_slot_q;
  logic                                   read_last_q;
  logic              [  AxiDataWidth-1:0] column_q          [Words];

  // Transform input
  logic                                   feed_peak_q;
  logic              [ElevationWidth-1:0] feed_sample_q;
  logic                                   in_ready;
  logic                                   in_take;
  iq16_t                                  in_sample;
  cplx24_t                                in_data;

  // Transform output
  logic                                   out_valid;
  logic                                   out_last;
  logic              [ElevationWidth-1:0] out_bin;
  cplx24_t                                out_data;
  logic                                   out_tag;

  logic                                   out_first;

  // Saturation events of the transform and the rounding
  logic              [               3:0] fft_sat_count;
  logic                                   round_sat_re;
  logic                                   round_sat_im;
  logic              [               4:0] sat_count_q;

  // Power per row
  logic              [               3:1] valid_q;
  logic              [               3:1] first_q;
  logic              [               3:1] last_q;
  logic              [               3:1] peak_q;
  logic              [ElevationWidth-1:0] bin_q             [  3:1];
  iq16_t                                  rounded;
  iq16_t                                  rounded_h1_q;
  logic signed       [   SampleWidth-1:0] square_value      [    2];
  logic              [    PowerWidth-1:0] square_sum;
  logic              [    PowerWidth-1:0] square_carry;
  logic              [    PowerWidth-1:0] square_sum_h2_q;
  logic              [    PowerWidth-1:0] square_carry_h2_q;
  logic              [    PowerWidth-1:0] power_h3_q;
  logic              [    PowerWidth-1:0] row_power_q       [Peaks] [Rows];
  logic              [    PowerWidth-1:0] best_power_q      [Peaks];
  logic              [ElevationWidth-1:0] best_row_q        [Peaks];
  logic                                   best_update;
  logic                                   drained_q;

  // Items
  logic                                   item_valid_q;
  logic                                   item_peak_q;
  logic                                   item_load;
  logic                                   load_peak;
  peak_item_t                             item_q;

  // Take a job when the previous one has left
  assign job_ready = phase_q == PhaseIdle;
  assign in_take = phase_q == PhaseFeed && in_ready;
  assign item_load = (phase_q == PhaseDrain && drained_q) ||
      (item_valid_q && item_ready && item_peak_q != last_peak_q);
  assign load_peak = phase_q == PhaseDrain ? 1'b0 : 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PhaseIdle;
      read_step_q   <= '0;
      feed_peak_q   <= 1'b0;
      feed_sample_q <= '0;
      item_valid_q  <= 1'b0;
      item_peak_q   <= 1'b0;
      last_peak_q   <= 1'b0;
    end else if (clear) begin
      phase_q       <= PhaseIdle;
      read_step_q   <= '0;
      feed_peak_q   <= 1'b0;
      feed_sample_q <= '0;
      item_valid_q  <= 1'b0;
      item_peak_q   <= 1'b0;
      last_peak_q   <= 1'b0;
    end else begin
      unique case (phase_q)
        PhaseIdle: begin
          if (job_valid) begin
            phase_q     <= PhaseRead;
            read_step_q <= '0;
            last_peak_q <= job.keep_second;
          end
        end
        PhaseRead: begin
          read_step_q <= read_step_q + 1'b1;
          if (read_step_q == {last_peak_q, 1'b1}) begin
            phase_q       <= PhaseFeed;
            feed_peak_q   <= 1'b0;
            feed_sample_q <= '0;
          end
        end
        PhaseFeed: begin
          if (in_take) begin
            feed_sample_q <= feed_sample_q + 1'b1;
            if (feed_sample_q == '1) begin
              feed_peak_q <= 1'b1;
              if (feed_peak_q == last_peak_q) begin
                phase_q <= PhaseDrain;
              end
            end
          end
        end
        PhaseDrain: begin
          if (drained_q) begin
            phase_q <= PhaseEmit;
          end
        end
        default: begin
          if (item_valid_q && item_ready && item_peak_q == last_peak_q) begin
            phase_q <= PhaseIdle;
          end
        end
      endcase
      if (item_load) begin
        item_valid_q <= 1'b1;
        item_peak_q  <= load_peak;
      end else if (item_ready) begin
        item_valid_q <= 1'b0;
      end
    end
  end

  // Reset the job, whose buffer leaves the unit with the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (job_valid && job_ready) begin
      job_q <= job;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      detection_q <= spectrum_detection[job.buffer];
      halves_q    <= spectrum_halves[job.buffer];
    end
  end

  // Read both halves of each peak column
  // Word 2 p + h holds rows 8 h to 8 h + 7 of peak p. A half that the azimuth feed left out
  // holds an older spectrum in the buffer and is taken as zeros.
  assign spectrum_read_enable = phase_q == PhaseRead;
  assign spectrum_read_address = {
    job_q.buffer,
    read_step_q[0],
    Log2AzimuthMax'(read_step_q[1] ? job_q.second_index : job_q.first_index)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (clear) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= spectrum_read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (spectrum_read_enable) begin
      read_slot_q <= read_step_q;
      read_last_q <= read_step_q == {last_peak_q, 1'b1};
    end
    if (read_pending_q) begin
      column_q[read_slot_q] <= halves_q[read_slot_q[0]] ? spectrum_read_data : '0;
    end
  end

  // Free the spectrum buffer once its columns are held here
  assign spectrum_release_valid = read_pending_q && read_last_q;
  assign spectrum_release_buffer = job_q.buffer;

  // Feed each column as one 16-point transform
  assign in_sample = column_q[{
    feed_peak_q, feed_sample_q[ElevationWidth-1]
  }][32*feed_sample_q[LaneWidth-1:0]+:32];
  assign in_data.re = FftDataWidth'(in_sample.i);
  assign in_data.im = FftDataWidth'(in_sample.q);

  hr_fft_sdf #(
      .LOG2_MAX (ElevationLog2),
      .TAG_WIDTH(1)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .enable         (1'b1),
      .cfg_log2_len   (4'(ElevationLog2)),
      .cfg_scale      (cfg_el_scale),
      .in_valid       (phase_q == PhaseFeed),
      .in_ready       (in_ready),
      .in_first       (feed_sample_q == '0),
      .in_data        (in_data),
      .in_tag         (feed_peak_q),
      .in_context     (1'b0),
      .out_valid      (out_valid),
      .out_first      (out_first),
      .out_last       (out_last),
      .out_bin        (out_bin),
      .out_data       (out_data),
      .out_tag        (out_tag),
      .sat_event_count(fft_sat_count)
  );

  // Round, square and sum each output row
  hr_round_sat #(
      .IN_WIDTH   (FftDataWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_round_re (
      .value_in (out_data.re),
      .shift    (cfg_el_shift),
      .value_out(rounded.i),
      .saturated(round_sat_re)
  );

  hr_round_sat #(
      .IN_WIDTH   (FftDataWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_round_im (
      .value_in (out_data.im),
      .shift    (cfg_el_shift),
      .value_out(rounded.q),
      .saturated(round_sat_im)
  );

  // Count the events of the transform and of H
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_q <= '0;
    end else if (clear) begin
      sat_count_q <= '0;
    end else begin
      sat_count_q <= 5'(fft_sat_count) + 5'(out_valid && (round_sat_re || round_sat_im));
    end
  end

  assign sat_count = sat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], out_valid};
    end
  end

  // Mark the cycle after the last row power is stored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else if (clear) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= valid_q[3] && last_q[3] && peak_q[3] == last_peak_q && phase_q == PhaseDrain;
    end
  end

  always_ff @(posedge clk) begin
    first_q           <= {first_q[2:1], out_first};
    last_q            <= {last_q[2:1], out_last};
    peak_q            <= {peak_q[2:1], out_tag};
    bin_q[1]          <= out_bin;
    bin_q[2]          <= bin_q[1];
    bin_q[3]          <= bin_q[2];
    rounded_h1_q      <= rounded;
    square_sum_h2_q   <= square_sum;
    square_carry_h2_q <= square_carry;
    power_h3_q        <= square_sum_h2_q + square_carry_h2_q;
  end

  assign square_value[0] = rounded_h1_q.i;
  assign square_value[1] = rounded_h1_q.q;

  hr_square_csa #(
      .WIDTH    (SampleWidth),
      .TERMS    (2),
      .SUM_WIDTH(PowerWidth)
  ) u_square (
      .value(square_value),
      .sum  (square_sum),
      .carry(square_carry)
  );

  // Keep every row power and the largest, first row on a tie
  assign best_update = first_q[3] || power_h3_q > best_power_q[peak_q[3]] ||
      (power_h3_q == best_power_q[peak_q[3]] && bin_q[3] < best_row_q[peak_q[3]]);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      row_power_q[peak_q[3]][bin_q[3]] <= power_h3_q;
      if (best_update) begin
        best_power_q[peak_q[3]] <= power_h3_q;
        best_row_q[peak_q[3]]   <= bin_q[3];
      end
    end
  end

  // Emit the first peak, then the second
  always_ff @(posedge clk) begin
    if (item_load) begin
      logic [ElevationWidth-1:0] row;
      row = best_row_q[load_peak];
      item_q.detection              <= detection_q;
      item_q.second                 <= load_peak;
      item_q.keep_second            <= job_q.keep_second;
      item_q.last                   <= load_peak == last_peak_q;
      item_q.azimuth_index          <= load_peak ? job_q.second_index : job_q.first_index;
      item_q.azimuth_power          <= load_peak ? job_q.second_power : job_q.first_power;
      item_q.elevation_index        <= row;
      item_q.elevation_power.below  <= row_power_q[load_peak][row-1'b1];
      item_q.elevation_power.centre <= row_power_q[load_peak][row];
      item_q.elevation_power.above  <= row_power_q[load_peak][row+1'b1];
    end
  end

  assign item_valid = item_valid_q;
  assign item = item_q;

endmodule
