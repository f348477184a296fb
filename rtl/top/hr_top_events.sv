// Top-level event collection

module hr_top_events
  import hr_pkg::*;
#(
    parameter  int unsigned COUNTERS   = 29,
    parameter  int unsigned STEP_WIDTH = 8,
    localparam int unsigned IrqBits    = 10,
    localparam int unsigned Buffers    = 2
) (
    input logic clk,
    input logic rst_n,

    // Cycle stamp of the ingress ports
    output logic [StampWidth-1:0] cycle_stamp,

    // Ingress checker pulses
    input logic [NumMmic-1:0] bad_header,
    input logic [NumMmic-1:0] crc_error,
    input logic [NumMmic-1:0] length_error,
    input logic [NumMmic-1:0] sequence_gap,
    input logic [NumMmic-1:0] late_duplicate,
    input logic [NumMmic-1:0] port_event_charged,
    input logic [NumMmic-1:0][ContextWidth-1:0] port_event_ctx,

    // Aligner closes and late fragments
    input logic                                      chirp_closed,
    input logic                                      map_write_valid,
    input logic                                      map_write_buffer,
    input logic [     MmicWidth:0]                   missing_count,
    input logic [     NumMmic-1:0]                   late_fragment,
    input logic                                      chirp_missing,
    input logic                                      chirp_empty,
    input logic [ContextWidth-1:0]                   chirp_ctx,
    input logic [     NumMmic-1:0]                   map_write_bits,
    input logic [     NumMmic-1:0][ContextWidth-1:0] late_ctx,
    input logic                                      offset_valid,
    input logic [ContextWidth-1:0]                   offset_ctx,
    input logic [     NumMmic-1:0]                   offset_joined,
    input logic [     NumMmic-1:0][  StampWidth-1:0] offset,

    // Ingest saturation events and the contexts they are charged to
    input logic [NumContexts-1:0]                        ctx_buffer,
    input logic [NumContexts-1:0]                        ctx_open,
    input logic [   NumLanes-1:0]                        cal_saturation,
    input logic [   NumLanes-1:0]                        flag_event,
    input logic [   NumLanes-1:0]                        flag_adc_event,
    input logic [   NumLanes-1:0][ContextWidth-1:0]      conditioner_event_ctx,
    input logic [   NumLanes-1:0][ NumContexts-1:0][3:0] range_saturation,
    input logic [   NumLanes-1:0]                        cube_saturation,
    input logic [   NumLanes-1:0][ContextWidth-1:0]      cube_saturation_ctx,

    // Post stage
    input logic [ 5:0] doppler_saturation,
    input logic [ 7:0] angle_saturation,
    input logic        map_clamp,
    input logic        post_start,
    input logic        post_buffer,
    input logic [31:0] records_dropped,
    input logic [31:0] detections_not_forwarded,

    // Memory port
    input logic [   NumTags-1:0] tag_open,
    input logic                  write_error_valid,
    input logic [  TagWidth-1:0] write_error_tag,
    input logic [AxiIdWidth-1:0] write_error_id,
    input logic                  read_error_valid,
    input logic [AxiIdWidth-1:0] read_error_id,

    // Frame sequencer
    input logic frame_done,
    input logic frame_skipped,
    input logic desc_refused,
    input logic abort_done,

    // Register block
    output logic [COUNTERS-1:0][STEP_WIDTH-1:0] counter_step,
    output logic [ IrqBits-1:0]                 irq_set,

    // Figures of the frame in post for its header
    output logic [ 3:0] frame_status,
    output logic [31:0] missing_fragments,
    output logic [31:0] ingest_saturation,
    output logic [31:0] post_saturation,

    // Statistics block of the frame in post, words filled by the report writer left zero
    output logic [StatsWords-1:0][31:0] stats_words
);

  // Counter positions in the register map
  localparam int unsigned CountBadHeader = 0;
  localparam int unsigned CountCrc = 4;
  localparam int unsigned CountLength = 8;
  localparam int unsigned CountGap = 12;
  localparam int unsigned CountLate = 16;
  localparam int unsigned CountAlignerLate = 20;
  localparam int unsigned CountMissing = 21;
  localparam int unsigned CountChirps = 22;
  localparam int unsigned CountFramesDone = 23;
  localparam int unsigned CountFramesSkipped = 24;
  localparam int unsigned CountRangeSat = 25;
  localparam int unsigned CountDopplerSat = 26;
  localparam int unsigned CountOverflow = 27;
  localparam int unsigned CountMemoryError = 28;

  // Statistics block word positions
  localparam int unsigned StatChirpsComplete = 0;
  localparam int unsigned StatChirpsMissing = 1;
  localparam int unsigned StatChirpsEmpty = 2;
  localparam int unsigned StatBadHeader = 3;
  localparam int unsigned StatCrc = 7;
  localparam int unsigned StatLength = 11;
  localparam int unsigned StatGap = 15;
  localparam int unsigned StatLate = 19;
  localparam int unsigned StatAlignerLate = 23;
  localparam int unsigned StatRangeSaturation = 24;
  localparam int unsigned StatDopplerSaturation = 25;
  localparam int unsigned StatFlagged = 26;
  localparam int unsigned StatFlaggedAdc = 27;
  localparam int unsigned StatMemoryErrors = 30;
  localparam int unsigned StatGoodFragments = 34;
  localparam int unsigned StatAlignerLateMmic = 38;
  localparam int unsigned StatLargestOffset = 42;
  localparam int unsigned StatCalSaturation = 46;
  localparam int unsigned StatFftSaturation = 47;
  localparam int unsigned StatCubeSaturation = 48;
  localparam int unsigned StatFlaggedLane = 49;
  localparam int unsigned StatFlaggedAdcLane = 51;
  localparam int unsigned StatJoined = 55;
  localparam int unsigned StatAngleSaturation = 59;
  localparam int unsigned StatMapClamp = 60;

  // Interrupt status bits
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqFrameSkipped = 1;
  localparam int unsigned IrqDescRefused = 2;
  localparam int unsigned IrqMemError = 3;
  localparam int unsigned IrqListOverflow = 4;
  localparam int unsigned IrqFragmentMissing = 5;
  localparam int unsigned IrqSaturation = 6;
  localparam int unsigned IrqRawIncomplete = 7;
  localparam int unsigned IrqAbortDone = 8;
  localparam int unsigned IrqIngressError = 9;

  localparam int unsigned LaneEventWidth = 5;

  if (COUNTERS != 29 || STEP_WIDTH < 6) begin : g_size_check
    $error("hr_top_events: counter map needs 29 counters of at least 6-bit steps");
  end

  logic [   Buffers-1:0][LaneEventWidth+1:0]                     buffer_events;
  logic [   Buffers-1:0]                                         buffer_error_q;
  logic [   Buffers-1:0][              31:0]                     buffer_missing_q;
  logic [   Buffers-1:0][              31:0]                     buffer_saturation_q;
  logic [   Buffers-1:0]                                         buffer_open;
  logic [   Buffers-1:0]                                         cube_error;
  logic [   Buffers-1:0]                                         raw_error;
  logic                                                          post_error;
  logic [          31:0]                                         doppler_saturation_q;
  logic [          31:0]                                         angle_saturation_q;
  logic [          31:0]                                         map_clamp_q;
  logic [STEP_WIDTH-1:0]                                         dropped_q;
  logic [STEP_WIDTH-1:0]                                         not_forwarded_q;
  logic [STEP_WIDTH-1:0]                                         dropped_step;
  logic [STEP_WIDTH-1:0]                                         not_forwarded_step;
  logic                                                          saturated;
  logic                                                          overflow;
  logic [STEP_WIDTH-1:0]                                         range_step;

  // Decide the buffer each ingest event is charged to
  // An event is charged only while its context is open, so a buffer's figures stop at its close.
  logic [   Buffers-1:0][       NumMmic-1:0]                     charge_port;
  logic [   Buffers-1:0][       NumMmic-1:0]                     charge_late;
  logic [   Buffers-1:0][      NumLanes-1:0]                     charge_cal;
  logic [   Buffers-1:0][      NumLanes-1:0][LaneEventWidth-1:0] charge_fft;
  logic [   Buffers-1:0][      NumLanes-1:0]                     charge_cube;
  logic [   Buffers-1:0]                                         charge_close;
  logic [   Buffers-1:0]                                         charge_offset;

  function automatic logic owned(input logic [ContextWidth-1:0] ctx, input logic buffer);
    return ctx_open[ctx] && ctx_buffer[ctx] == buffer;
  endfunction

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      for (int port = 0; port < NumMmic; port++) begin
        charge_port[buffer][port] = port_event_charged[port] &&
            owned(port_event_ctx[port], 1'(buffer));
        charge_late[buffer][port] = late_fragment[port] && owned(late_ctx[port], 1'(buffer));
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        charge_cal[buffer][lane] = cal_saturation[lane] &&
            owned(conditioner_event_ctx[lane], 1'(buffer));
        charge_fft[buffer][lane] = '0;
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (owned(ContextWidth'(ctx), 1'(buffer))) begin
            charge_fft[buffer][lane] = charge_fft[buffer][lane] +
                LaneEventWidth'(range_saturation[lane][ctx]);
          end
        end
        charge_cube[buffer][lane] = cube_saturation[lane] &&
            owned(cube_saturation_ctx[lane], 1'(buffer));
      end
      charge_close[buffer]  = chirp_closed && owned(chirp_ctx, 1'(buffer));
      charge_offset[buffer] = offset_valid && owned(offset_ctx, 1'(buffer));
    end
  end

  // Count cycles for the ingress stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_stamp <= '0;
    end else begin
      cycle_stamp <= cycle_stamp + 1'b1;
    end
  end

  // Sum the ingest saturation events of each buffer
  always_comb begin
    buffer_events = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (charge_cal[buffer][lane]) begin
          buffer_events[buffer] = buffer_events[buffer] + (LaneEventWidth + 2)'(1'b1);
        end
        buffer_events[buffer] = buffer_events[buffer] +
            (LaneEventWidth + 2)'(charge_fft[buffer][lane]);
        if (charge_cube[buffer][lane]) begin
          buffer_events[buffer] = buffer_events[buffer] + (LaneEventWidth + 2)'(1'b1);
        end
      end
    end
  end

  // Mark memory errors on the frame that owns the transaction
  // A raw tag belongs to the frame of its cube buffer, so its errors mark that frame and not the
  // frame in post.
  assign post_error = read_error_valid || (write_error_valid &&
      write_error_tag != TagCubeA && write_error_tag != TagCubeB &&
      write_error_tag != TagRawA && write_error_tag != TagRawB);

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    assign buffer_open[buffer] = tag_open[buffer?TagCubeB : TagCubeA];
    assign cube_error[buffer] = write_error_valid &&
        write_error_tag == (buffer ? TagCubeB : TagCubeA);
    assign raw_error[buffer] = write_error_valid && write_error_tag == (buffer ? TagRawB : TagRawA);
  end

  // Keep the figures of each buffer's frame from its frame start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_error_q      <= '0;
      buffer_missing_q    <= '0;
      buffer_saturation_q <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (buffer_open[buffer]) begin
          buffer_error_q[buffer]      <= 1'b0;
          buffer_missing_q[buffer]    <= '0;
          buffer_saturation_q[buffer] <= '0;
        end else begin
          if (cube_error[buffer] || raw_error[buffer] ||
              (post_error && post_buffer == 1'(buffer))) begin
            buffer_error_q[buffer] <= 1'b1;
          end
          if (map_write_valid && map_write_buffer == 1'(buffer)) begin
            buffer_missing_q[buffer] <= buffer_missing_q[buffer] + 32'(missing_count);
          end
          buffer_saturation_q[buffer] <= buffer_saturation_q[buffer] + 32'(buffer_events[buffer]);
        end
      end
    end
  end

  // Keep the statistics of each buffer's frame from its frame start
  typedef struct packed {
    logic [31:0] chirps_complete;
    logic [31:0] chirps_missing;
    logic [31:0] chirps_empty;
    logic [NumMmic-1:0][31:0] bad_header;
    logic [NumMmic-1:0][31:0] crc_error;
    logic [NumMmic-1:0][31:0] length_error;
    logic [NumMmic-1:0][31:0] sequence_gap;
    logic [NumMmic-1:0][31:0] late_duplicate;
    logic [31:0] aligner_late;
    logic [31:0] range_saturation;
    logic [31:0] flagged;
    logic [31:0] flagged_adc;
    logic [31:0] cube_memory_errors;
    logic [NumMmic-1:0][31:0] good_fragments;
    logic [NumMmic-1:0][31:0] aligner_late_mmic;
    logic [NumMmic-1:0][31:0] largest_offset;
    logic [31:0] cal_saturation;
    logic [31:0] fft_saturation;
    logic [31:0] cube_saturation;
    logic [NumLanes-1:0][31:0] flagged_lane;
    logic [NumLanes-1:0][31:0] flagged_adc_lane;
    logic [NumMmic-1:0][31:0] joined;
  } frame_stats_t;

  frame_stats_t [Buffers-1:0] stats_q;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_stats
    logic [LaneEventWidth+1:0] fft_step;
    logic [LaneEventWidth+1:0] range_step_buffer;
    logic [MmicWidth:0] late_step;
    logic [NumLanes:0] cal_step;
    logic [NumLanes:0] cube_step;
    logic [NumLanes:0] flag_step;
    logic [NumLanes:0] flag_adc_step;

    always_comb begin
      fft_step = '0;
      cal_step = '0;
      cube_step = '0;
      flag_step = '0;
      flag_adc_step = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        fft_step = fft_step + (LaneEventWidth + 2)'(charge_fft[buffer][lane]);
        cal_step = cal_step + (NumLanes + 1)'(charge_cal[buffer][lane]);
        cube_step = cube_step + (NumLanes + 1)'(charge_cube[buffer][lane]);
        flag_step = flag_step +
            (NumLanes + 1)'(flag_event[lane] && owned(conditioner_event_ctx[lane], 1'(buffer)));
        flag_adc_step = flag_adc_step +
            (NumLanes + 1)'(flag_adc_event[lane] && owned(conditioner_event_ctx[lane], 1'(buffer)));
      end
      range_step_buffer = fft_step + (LaneEventWidth + 2)'(cube_step);
      late_step = (MmicWidth + 1)'($countones(charge_late[buffer]));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stats_q[buffer] <= '0;
      end else if (buffer_open[buffer]) begin
        stats_q[buffer] <= '0;
      end else begin
        // Chirps and fragments
        if (charge_close[buffer]) begin
          stats_q[buffer].chirps_complete <= sat_add32(
              stats_q[buffer].chirps_complete, 32'(!chirp_missing)
          );
          stats_q[buffer].chirps_missing <= sat_add32(
              stats_q[buffer].chirps_missing, 32'(chirp_missing)
          );
          stats_q[buffer].chirps_empty <= sat_add32(stats_q[buffer].chirps_empty, 32'(chirp_empty));
        end
        for (int mmic = 0; mmic < NumMmic; mmic++) begin
          if (charge_close[buffer] && map_write_bits[mmic]) begin
            stats_q[buffer].good_fragments[mmic] <=
                sat_add32(stats_q[buffer].good_fragments[mmic], 32'd1);
          end
          if (charge_late[buffer][mmic]) begin
            stats_q[buffer].aligner_late_mmic[mmic] <=
                sat_add32(stats_q[buffer].aligner_late_mmic[mmic], 32'd1);
          end
          if (charge_offset[buffer] && offset_joined[mmic]) begin
            stats_q[buffer].joined[mmic] <= sat_add32(stats_q[buffer].joined[mmic], 32'd1);
            if (offset[mmic] > stats_q[buffer].largest_offset[mmic]) begin
              stats_q[buffer].largest_offset[mmic] <= offset[mmic];
            end
          end
        end
        if (late_step != '0) begin
          stats_q[buffer].aligner_late <= sat_add32(stats_q[buffer].aligner_late, 32'(late_step));
        end

        // Port events, at most one per port and cycle
        for (int port = 0; port < NumMmic; port++) begin
          if (charge_port[buffer][port] && bad_header[port]) begin
            stats_q[buffer].bad_header[port] <= sat_add32(stats_q[buffer].bad_header[port], 32'd1);
          end
          if (charge_port[buffer][port] && crc_error[port]) begin
            stats_q[buffer].crc_error[port] <= sat_add32(stats_q[buffer].crc_error[port], 32'd1);
          end
          if (charge_port[buffer][port] && length_error[port]) begin
            stats_q[buffer].length_error[port] <=
                sat_add32(stats_q[buffer].length_error[port], 32'd1);
          end
          if (charge_port[buffer][port] && sequence_gap[port]) begin
            stats_q[buffer].sequence_gap[port] <=
                sat_add32(stats_q[buffer].sequence_gap[port], 32'd1);
          end
          if (charge_port[buffer][port] && late_duplicate[port]) begin
            stats_q[buffer].late_duplicate[port] <=
                sat_add32(stats_q[buffer].late_duplicate[port], 32'd1);
          end
        end

        // Sample events
        if (range_step_buffer != '0) begin
          stats_q[buffer].range_saturation <=
              sat_add32(stats_q[buffer].range_saturation, 32'(range_step_buffer));
        end
        if (fft_step != '0) begin
          stats_q[buffer].fft_saturation <=
              sat_add32(stats_q[buffer].fft_saturation, 32'(fft_step));
        end
        if (cal_step != '0) begin
          stats_q[buffer].cal_saturation <=
              sat_add32(stats_q[buffer].cal_saturation, 32'(cal_step));
        end
        if (cube_step != '0) begin
          stats_q[buffer].cube_saturation <=
              sat_add32(stats_q[buffer].cube_saturation, 32'(cube_step));
        end
        if (flag_step != '0) begin
          stats_q[buffer].flagged <= sat_add32(stats_q[buffer].flagged, 32'(flag_step));
        end
        if (flag_adc_step != '0) begin
          stats_q[buffer].flagged_adc <= sat_add32(stats_q[buffer].flagged_adc, 32'(flag_adc_step));
        end
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (flag_event[lane] && owned(conditioner_event_ctx[lane], 1'(buffer))) begin
            stats_q[buffer].flagged_lane[lane] <=
                sat_add32(stats_q[buffer].flagged_lane[lane], 32'd1);
          end
          if (flag_adc_event[lane] && owned(conditioner_event_ctx[lane], 1'(buffer))) begin
            stats_q[buffer].flagged_adc_lane[lane] <=
                sat_add32(stats_q[buffer].flagged_adc_lane[lane], 32'd1);
          end
        end

        // Cube writes of this buffer
        if (cube_error[buffer]) begin
          stats_q[buffer].cube_memory_errors <=
              sat_add32(stats_q[buffer].cube_memory_errors, 32'd1);
        end
      end
    end
  end

  // Count memory errors of the post requesters for the frame in post
  logic [31:0] doppler_errors_q;
  logic [31:0] angle_errors_q;
  logic [31:0] report_errors_q;
  logic [ 1:0] doppler_error_step;

  assign doppler_error_step = 2'(write_error_valid && write_error_id == IdDoppler) +
      2'(read_error_valid && read_error_id == IdDoppler);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_errors_q <= '0;
      angle_errors_q   <= '0;
      report_errors_q  <= '0;
    end else if (post_start) begin
      doppler_errors_q <= '0;
      angle_errors_q   <= '0;
      report_errors_q  <= '0;
    end else begin
      if (doppler_error_step != '0) begin
        doppler_errors_q <= sat_add32(doppler_errors_q, 32'(doppler_error_step));
      end
      if (read_error_valid && read_error_id == IdAngle) begin
        angle_errors_q <= sat_add32(angle_errors_q, 32'd1);
      end
      if (write_error_valid && write_error_id == IdReport) begin
        report_errors_q <= sat_add32(report_errors_q, 32'd1);
      end
    end
  end

  // Lay out the statistics block of the frame in post
  frame_stats_t post_stats;

  assign post_stats = stats_q[post_buffer];

  always_comb begin
    stats_words = '0;
    stats_words[StatChirpsComplete] = post_stats.chirps_complete;
    stats_words[StatChirpsMissing] = post_stats.chirps_missing;
    stats_words[StatChirpsEmpty] = post_stats.chirps_empty;
    for (int port = 0; port < NumMmic; port++) begin
      stats_words[StatBadHeader+port] = post_stats.bad_header[port];
      stats_words[StatCrc+port] = post_stats.crc_error[port];
      stats_words[StatLength+port] = post_stats.length_error[port];
      stats_words[StatGap+port] = post_stats.sequence_gap[port];
      stats_words[StatLate+port] = post_stats.late_duplicate[port];
      stats_words[StatGoodFragments+port] = post_stats.good_fragments[port];
      stats_words[StatAlignerLateMmic+port] = post_stats.aligner_late_mmic[port];
      stats_words[StatLargestOffset+port] = post_stats.largest_offset[port];
      stats_words[StatJoined+port] = post_stats.joined[port];
    end
    stats_words[StatAlignerLate] = post_stats.aligner_late;
    stats_words[StatRangeSaturation] = post_stats.range_saturation;
    stats_words[StatDopplerSaturation] = doppler_saturation_q;
    stats_words[StatAngleSaturation] = angle_saturation_q;
    stats_words[StatMapClamp] = map_clamp_q;
    stats_words[StatFlagged] = post_stats.flagged;
    stats_words[StatFlaggedAdc] = post_stats.flagged_adc;
    stats_words[StatMemoryErrors] = post_stats.cube_memory_errors;
    stats_words[StatMemoryErrors+1] = doppler_errors_q;
    stats_words[StatMemoryErrors+2] = angle_errors_q;
    stats_words[StatMemoryErrors+3] = report_errors_q;
    stats_words[StatCalSaturation] = post_stats.cal_saturation;
    stats_words[StatFftSaturation] = post_stats.fft_saturation;
    stats_words[StatCubeSaturation] = post_stats.cube_saturation;
    for (int lane = 0; lane < NumLanes; lane++) begin
      stats_words[StatFlaggedLane+lane] = post_stats.flagged_lane[lane];
      stats_words[StatFlaggedAdcLane+lane] = post_stats.flagged_adc_lane[lane];
    end
  end

  // Count post saturation and map clamp events of the frame in post, each apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_saturation_q <= '0;
      angle_saturation_q   <= '0;
      map_clamp_q          <= '0;
    end else if (post_start) begin
      doppler_saturation_q <= '0;
      angle_saturation_q   <= '0;
      map_clamp_q          <= '0;
    end else begin
      doppler_saturation_q <= sat_add32(doppler_saturation_q, 32'(doppler_saturation));
      angle_saturation_q   <= sat_add32(angle_saturation_q, 32'(angle_saturation));
      map_clamp_q          <= sat_add32(map_clamp_q, 32'(map_clamp));
    end
  end

  // Turn the running overflow counts into steps
  // Each count returns to zero at its unit's start and otherwise only rises, by up to two a cycle
  // for the CFAR count. The rise is taken on the step's low bits, which is exact while a count
  // rises by less than 2**STEP_WIDTH in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q       <= '0;
      not_forwarded_q <= '0;
    end else begin
      dropped_q       <= records_dropped[STEP_WIDTH-1:0];
      not_forwarded_q <= detections_not_forwarded[STEP_WIDTH-1:0];
    end
  end

  assign dropped_step = records_dropped == '0 ? '0 : records_dropped[STEP_WIDTH-1:0] - dropped_q;
  assign not_forwarded_step = detections_not_forwarded == '0 ? '0 :
      detections_not_forwarded[STEP_WIDTH-1:0] - not_forwarded_q;

  // Drive the header figures of the frame in post
  assign missing_fragments = buffer_missing_q[post_buffer];
  assign ingest_saturation = buffer_saturation_q[post_buffer];
  // Sum the post counts, which saturates exactly where a joint count would
  assign post_saturation = sat_add32(
      sat_add32(doppler_saturation_q, angle_saturation_q), map_clamp_q
  );
  assign saturated = ingest_saturation != '0 || doppler_saturation_q != '0 ||
      angle_saturation_q != '0 || map_clamp_q != '0;
  assign overflow = records_dropped != '0 || detections_not_forwarded != '0;

  // The raw capture bit is added beside the cube writer in hr_top
  assign frame_status = {1'b0, saturated, missing_fragments != '0, buffer_error_q[post_buffer]};

  // Step the counters
  always_comb begin
    range_step = STEP_WIDTH'(cube_saturation[0]) + STEP_WIDTH'(cube_saturation[1]);
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        range_step = range_step + STEP_WIDTH'(range_saturation[lane][ctx]);
      end
    end
  end

  always_comb begin
    counter_step = '0;
    for (int port = 0; port < NumMmic; port++) begin
      counter_step[CountBadHeader+port] = STEP_WIDTH'(bad_header[port]);
      counter_step[CountCrc+port]       = STEP_WIDTH'(crc_error[port]);
      counter_step[CountLength+port]    = STEP_WIDTH'(length_error[port]);
      counter_step[CountGap+port]       = STEP_WIDTH'(sequence_gap[port]);
      counter_step[CountLate+port]      = STEP_WIDTH'(late_duplicate[port]);
    end
    counter_step[CountAlignerLate] = STEP_WIDTH'($countones(late_fragment));
    counter_step[CountMissing] = chirp_closed ? STEP_WIDTH'(missing_count) : '0;
    counter_step[CountChirps] = STEP_WIDTH'(chirp_closed);
    counter_step[CountFramesDone] = STEP_WIDTH'(frame_done);
    counter_step[CountFramesSkipped] = STEP_WIDTH'(frame_skipped) + STEP_WIDTH'(desc_refused);
    counter_step[CountRangeSat] = range_step;
    counter_step[CountDopplerSat] = STEP_WIDTH'(doppler_saturation);
    counter_step[CountOverflow] = dropped_step + not_forwarded_step;
    counter_step[CountMemoryError] = STEP_WIDTH'(write_error_valid) + STEP_WIDTH'(read_error_valid);
  end

  // Set the interrupt bits, the frame ones from the figures of the frame just done
  always_comb begin
    irq_set = '0;
    irq_set[IrqFrameDone] = frame_done;
    irq_set[IrqFrameSkipped] = frame_skipped;
    irq_set[IrqDescRefused] = desc_refused;
    irq_set[IrqMemError] = frame_done && buffer_error_q[post_buffer];
    irq_set[IrqListOverflow] = frame_done && overflow;
    irq_set[IrqFragmentMissing] = frame_done && missing_fragments != '0;
    irq_set[IrqSaturation] = frame_done && saturated;
    irq_set[IrqRawIncomplete] = 1'b0;  // raised by the cube writer in hr_top
    irq_set[IrqAbortDone] = abort_done;
    irq_set[IrqIngressError]    = |{bad_header, crc_error, length_error, late_duplicate, late_fragment};
  end

endmodule
