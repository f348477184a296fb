// Angle engine azimuth FFT bank

module hr_angle_azimuth
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX),
    localparam int unsigned GridAddrWidth = Log2AzimuthMax + 1,
    localparam int unsigned SpectrumAddrWidth = Log2AzimuthMax + 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic              [     Log2LenWidth-1:0] cfg_log2_azimuth,
    input  logic              [   Log2AzimuthMax-1:0] cfg_az_scale,
    input  logic              [                  3:0] cfg_az_shift,
    input  logic              [                  1:0] grid_full,
    input  scaled_detection_t                         grid_detection         [        2],
    input  logic              [                  1:0] grid_halves            [        2],
    output logic                                      feed_read_enable,
    output logic                                      feed_read_buffer,
    output logic              [    GridAddrWidth-1:0] feed_read_address,
    output logic                                      feed_read_last,
    input  iq16_t                                     feed_read_data         [GridLanes],
    input  logic                                      spectrum_release_valid,
    input  logic                                      spectrum_release_buffer,
    output scaled_detection_t                         spectrum_detection     [        2],
    output logic              [                  1:0] spectrum_halves        [        2],
    output logic                                      spectrum_write_enable,
    output logic              [SpectrumAddrWidth-1:0] spectrum_write_address,
    output logic              [     AxiDataWidth-1:0] spectrum_write_data,
    output logic                                      z_valid,
    output logic                                      z_first,
    output logic                                      z_last,
    output logic                                      z_half,
    output logic                                      z_alone,
    output logic                                      z_buffer,
    output logic              [   Log2AzimuthMax-1:0] z_bin,
    output iq16_t                                     z_value                [GridLanes],
    output logic              [  EventCountWidth-1:0] sat_count
);

  localparam int unsigned PathTagWidth = 3;
  localparam int unsigned ProfileGap = 16;
  localparam int unsigned RestWidth = $clog2(ProfileGap);

  // Feed sequencing
  logic                                    feeding_q;
  logic                                    read_buffer_q;
  logic                                    half_q;
  logic              [ Log2AzimuthMax-1:0] column_q;
  logic              [                1:0] feed_halves_q;
  logic              [      RestWidth-1:0] rest_q;
  logic              [ Log2AzimuthMax-1:0] last_column;
  logic                                    last_read;
  logic                                    advance;
  logic                                    issue;
  logic                                    claim;
  logic                                    claim_buffer;
  logic              [                1:0] claim_halves;
  logic                                    claim_alone;
  logic              [                1:0] spectrum_free_q;
  scaled_detection_t                       spectrum_detection_q[            2];
  logic              [                1:0] spectrum_halves_q   [            2];

  // Feed stages
  logic                                    valid_f1_q;
  logic                                    first_f1_q;
  logic                                    half_f1_q;
  logic                                    alone_f1_q;
  logic                                    buffer_f1_q;
  logic                                    valid_f2_q;
  logic                                    first_f2_q;
  logic              [   PathTagWidth-1:0] tag_f2_q;
  iq16_t                                   data_f2_q           [    GridLanes];

  // Transform bank
  logic                                    bank_in_ready;
  cplx24_t           [      GridLanes-1:0] bank_in_data;
  logic                                    bank_out_valid;
  logic                                    bank_out_first;
  logic                                    bank_out_last;
  logic              [ Log2AzimuthMax-1:0] bank_out_bin;
  logic              [   PathTagWidth-1:0] bank_out_tag;
  cplx24_t           [      GridLanes-1:0] bank_out_data;
  logic              [    4*GridLanes-1:0] bank_sat_count;
  logic              [      GridLanes-1:0] path_in_ready;
  cplx24_t                                 path_out_data       [    GridLanes];

  // The paths share the framing of one core, shown per path to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [      GridLanes-1:0] path_out_valid;
  logic              [      GridLanes-1:0] path_out_first;
  logic              [      GridLanes-1:0] path_out_last;
  logic              [ Log2AzimuthMax-1:0] path_out_bin        [    GridLanes];
  logic              [   PathTagWidth-1:0] path_out_tag        [    GridLanes];
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturation events of the transforms and the rounding
  logic              [                3:0] path_sat_count      [    GridLanes];
  logic              [      GridLanes-1:0] z_sat;
  logic              [                4:0] path_pair_q         [GridLanes / 2];
  logic              [$clog2(GridLanes):0] z_sat_q;
  logic              [EventCountWidth-1:0] sat_total;
  logic              [EventCountWidth-1:0] sat_count_q;

  // Rounded outputs
  logic                                    valid_z_q;
  logic                                    first_z_q;
  logic                                    last_z_q;
  logic              [   PathTagWidth-1:0] tag_z_q;
  logic              [ Log2AzimuthMax-1:0] bin_z_q;
  iq16_t                                   value_z_q           [    GridLanes];

  // Feed the occupied halves of the grid, all eight lanes at once
  // Lane l carries row l in the first half and row l + 8 in the second. A grid with no channel
  // at all still runs its first half, so the profile and the spectrum see its zeros.
  assign last_column = Log2AzimuthMax'((1 << cfg_log2_azimuth) - 1);
  assign last_read = half_q == feed_halves_q[1] && column_q == last_column;
  assign advance = !valid_f2_q || &path_in_ready;
  assign issue = advance && feeding_q;

  // Claim the next grid buffer with its spectrum buffer
  // A detection of one half gives its profile from its first read, and the search takes no
  // profile for up to 10 cycles after the last value of one. Its claim therefore waits until
  // ProfileGap cycles separate its first read from the previous last read. Two halves leave
  // A cycles, 16 or more.
  assign claim_buffer = feeding_q ? !read_buffer_q : read_buffer_q;
  assign claim_halves = {
    grid_halves[claim_buffer][1], grid_halves[claim_buffer][0] || !grid_halves[claim_buffer][1]
  };
  assign claim_alone = claim_halves != 2'b11;
  assign claim = (!feeding_q || (issue && last_read)) && grid_full[claim_buffer] &&
      spectrum_free_q[claim_buffer] && (!claim_alone || (!feeding_q && rest_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q       <= 1'b0;
      read_buffer_q   <= 1'b0;
      half_q          <= 1'b0;
      column_q        <= '0;
      feed_halves_q   <= '0;
      rest_q          <= '0;
      spectrum_free_q <= '1;
    end else if (clear) begin
      feeding_q       <= 1'b0;
      read_buffer_q   <= 1'b0;
      half_q          <= 1'b0;
      column_q        <= '0;
      feed_halves_q   <= '0;
      rest_q          <= '0;
      spectrum_free_q <= '1;
    end else begin
      if (rest_q != '0) begin
        rest_q <= rest_q - 1'b1;
      end
      if (issue) begin
        column_q <= column_q + 1'b1;
        if (column_q == last_column) begin
          column_q <= '0;
          half_q   <= !half_q;
        end
        if (last_read) begin
          read_buffer_q <= !read_buffer_q;
          feeding_q     <= 1'b0;
          rest_q        <= RestWidth'(ProfileGap - 2);
        end
      end
      if (claim) begin
        feeding_q     <= 1'b1;
        half_q        <= !claim_halves[0];
        feed_halves_q <= claim_halves;
      end
      if (spectrum_release_valid) begin
        spectrum_free_q[spectrum_release_buffer] <= 1'b1;
      end
      if (claim) begin
        spectrum_free_q[claim_buffer] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      spectrum_detection_q[claim_buffer] <= grid_detection[claim_buffer];
      spectrum_halves_q[claim_buffer]    <= claim_halves;
    end
  end

  assign spectrum_detection = spectrum_detection_q;
  assign spectrum_halves = spectrum_halves_q;

  assign feed_read_enable = issue;
  assign feed_read_buffer = read_buffer_q;
  assign feed_read_address = {half_q, column_q};
  assign feed_read_last = last_read;

  // Register the grid words for the transform inputs
  // A stalled read keeps its word at the RAM output until the next read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1_q <= 1'b0;
      valid_f2_q <= 1'b0;
    end else if (clear) begin
      valid_f1_q <= 1'b0;
      valid_f2_q <= 1'b0;
    end else if (advance) begin
      valid_f1_q <= issue;
      valid_f2_q <= valid_f1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      first_f1_q  <= column_q == '0;
      half_f1_q   <= half_q;
      alone_f1_q  <= feed_halves_q != 2'b11;
      buffer_f1_q <= read_buffer_q;
    end
    if (advance && valid_f1_q) begin
      first_f2_q <= first_f1_q;
      tag_f2_q   <= {alone_f1_q, buffer_f1_q, half_f1_q};
      data_f2_q  <= feed_read_data;
    end
  end

  // Transform the eight rows of each fed half
  // A row with no channel in a fed half holds zeros and transforms to zeros, which is what an
  // unoccupied row adds to the profile and the elevation columns. The eight paths run in lockstep
  // in one core, with one control and one twiddle generator.
  for (genvar lane = 0; lane < GridLanes; lane++) begin : g_path
    assign bank_in_data[lane].re = FftDataWidth'(data_f2_q[lane].i);
    assign bank_in_data[lane].im = FftDataWidth'(data_f2_q[lane].q);
    assign path_in_ready[lane] = bank_in_ready;
    assign path_out_valid[lane] = bank_out_valid;
    assign path_out_first[lane] = bank_out_first;
    assign path_out_last[lane] = bank_out_last;
    assign path_out_bin[lane] = bank_out_bin;
    assign path_out_tag[lane] = bank_out_tag;
    assign path_out_data[lane] = bank_out_data[lane];
    assign path_sat_count[lane] = bank_sat_count[4*lane+:4];
  end

  hr_fft_sdf #(
      .LOG2_MAX (Log2AzimuthMax),
      .TAG_WIDTH(PathTagWidth),
      .LANES    (GridLanes)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .enable         (1'b1),
      .cfg_log2_len   (cfg_log2_azimuth),
      .cfg_scale      (cfg_az_scale),
      .in_valid       (valid_f2_q),
      .in_ready       (bank_in_ready),
      .in_first       (first_f2_q),
      .in_data        (bank_in_data),
      .in_tag         (tag_f2_q),
      .in_context     (1'b0),
      .out_valid      (bank_out_valid),
      .out_first      (bank_out_first),
      .out_last       (bank_out_last),
      .out_bin        (bank_out_bin),
      .out_data       (bank_out_data),
      .out_tag        (bank_out_tag),
      .sat_event_count(bank_sat_count)
  );

  // Round the outputs to 16 bits
  // The paths run in lockstep, so path 0 gives the framing of all eight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_z_q <= 1'b0;
    end else if (clear) begin
      valid_z_q <= 1'b0;
    end else begin
      valid_z_q <= path_out_valid[0];
    end
  end

  // Reset the framing flags, which leave the unit as outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_z_q <= 1'b0;
      last_z_q  <= 1'b0;
      tag_z_q   <= '0;
    end else if (path_out_valid[0]) begin
      first_z_q <= path_out_first[0];
      last_z_q  <= path_out_last[0];
      tag_z_q   <= path_out_tag[0];
    end
  end

  always_ff @(posedge clk) begin
    if (path_out_valid[0]) begin
      bin_z_q <= path_out_bin[0];
    end
  end

  for (genvar lane = 0; lane < GridLanes; lane++) begin : g_round
    iq16_t rounded;
    logic  sat_re;
    logic  sat_im;

    hr_round_sat #(
        .IN_WIDTH   (FftDataWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_re (
        .value_in (path_out_data[lane].re),
        .shift    (cfg_az_shift),
        .value_out(rounded.i),
        .saturated(sat_re)
    );

    hr_round_sat #(
        .IN_WIDTH   (FftDataWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_im (
        .value_in (path_out_data[lane].im),
        .shift    (cfg_az_shift),
        .value_out(rounded.q),
        .saturated(sat_im)
    );

    always_ff @(posedge clk) begin
      if (path_out_valid[0]) begin
        value_z_q[lane] <= rounded;
      end
    end

    assign spectrum_write_data[32*lane+:32] = value_z_q[lane];
    assign z_sat[lane] = path_out_valid[0] && (sat_re || sat_im);
  end

  // Sum the events of the eight paths and their outputs over two stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_sat_q     <= '0;
      sat_count_q <= '0;
      for (int pair = 0; pair < GridLanes / 2; pair++) begin
        path_pair_q[pair] <= '0;
      end
    end else if (clear) begin
      z_sat_q     <= '0;
      sat_count_q <= '0;
      for (int pair = 0; pair < GridLanes / 2; pair++) begin
        path_pair_q[pair] <= '0;
      end
    end else begin
      z_sat_q <= $bits(z_sat_q)'($countones(z_sat));
      for (int pair = 0; pair < GridLanes / 2; pair++) begin
        path_pair_q[pair] <= 5'(path_sat_count[2*pair]) + 5'(path_sat_count[2*pair+1]);
      end
      sat_count_q <= sat_total;
    end
  end

  always_comb begin
    sat_total = EventCountWidth'(z_sat_q);
    for (int pair = 0; pair < GridLanes / 2; pair++) begin
      sat_total = sat_total + EventCountWidth'(path_pair_q[pair]);
    end
  end

  assign sat_count = sat_count_q;

  // Store the spectrum for the elevation columns
  assign spectrum_write_enable = valid_z_q;
  assign spectrum_write_address = {tag_z_q[1:0], bin_z_q};

  assign z_valid = valid_z_q;
  assign z_first = first_z_q;
  assign z_last = last_z_q;
  assign z_half = tag_z_q[0];
  assign z_buffer = tag_z_q[1];
  assign z_alone = tag_z_q[2];
  assign z_bin = bin_z_q;
  assign z_value = value_z_q;

endmodule
