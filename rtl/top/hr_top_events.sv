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

    // Ingress checker pulses
    input logic [NumMmic-1:0] bad_header,
    input logic [NumMmic-1:0] crc_error,
    input logic [NumMmic-1:0] length_error,
    input logic [NumMmic-1:0] sequence_gap,
    input logic [NumMmic-1:0] late_duplicate,

    // Aligner closes and late fragments
    input logic               chirp_closed,
    input logic               map_write_valid,
    input logic               map_write_buffer,
    input logic [MmicWidth:0] missing_count,
    input logic [NumMmic-1:0] late_fragment,

    // Ingest saturation events and the contexts of the lanes around them
    input logic [NumContexts-1:0]                   ctx_buffer,
    input logic [   NumLanes-1:0]                   conditioned_fire,
    input logic [   NumLanes-1:0][ContextWidth-1:0] conditioned_ctx,
    input logic [   NumLanes-1:0]                   range_fire,
    input logic [   NumLanes-1:0][ContextWidth-1:0] range_ctx,
    input logic [   NumLanes-1:0]                   cal_saturation,
    input logic [   NumLanes-1:0][             3:0] range_saturation,
    input logic [   NumLanes-1:0]                   cube_saturation,

    // Post stage
    input logic [ 5:0] doppler_saturation,
    input logic        post_start,
    input logic        post_buffer,
    input logic [31:0] records_dropped,
    input logic [31:0] detections_not_forwarded,

    // Memory port
    input logic [ NumTags-1:0] tag_open,
    input logic                write_error_valid,
    input logic [TagWidth-1:0] write_error_tag,
    input logic                read_error_valid,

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
    output logic [31:0] post_saturation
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

  localparam int unsigned LaneEventWidth = 4;

  if (COUNTERS != 29 || STEP_WIDTH < 5) begin : g_size_check
    $error("hr_top_events: counter map needs 29 counters of at least 5-bit steps");
  end

  logic [  NumLanes-1:0][  ContextWidth-1:0] conditioned_ctx_q;
  logic [  NumLanes-1:0][  ContextWidth-1:0] range_ctx_q;
  logic [   Buffers-1:0][LaneEventWidth+1:0] buffer_events;
  logic [   Buffers-1:0]                     buffer_error_q;
  logic [   Buffers-1:0][              31:0] buffer_missing_q;
  logic [   Buffers-1:0][              31:0] buffer_saturation_q;
  logic [   Buffers-1:0]                     buffer_open;
  logic [   Buffers-1:0]                     ingest_error;
  logic                                      post_error;
  logic [          31:0]                     post_saturation_q;
  logic [          31:0]                     dropped_q;
  logic [          31:0]                     not_forwarded_q;
  logic                                      dropped_step;
  logic                                      not_forwarded_step;
  logic                                      saturated;
  logic                                      overflow;
  logic [STEP_WIDTH-1:0]                     range_step;

  // Follow the context of each lane where its events are raised
  // Events are charged to the context last seen at the nearest observable stream, so a few
  // events next to a frame boundary can land on the neighbouring frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conditioned_ctx_q <= '0;
      range_ctx_q       <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (conditioned_fire[lane]) begin
          conditioned_ctx_q[lane] <= conditioned_ctx[lane];
        end
        if (range_fire[lane]) begin
          range_ctx_q[lane] <= range_ctx[lane];
        end
      end
    end
  end

  // Sum the ingest saturation events of each buffer
  always_comb begin
    buffer_events = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (ctx_buffer[conditioned_ctx_q[lane]] == 1'(buffer)) begin
          buffer_events[buffer] = buffer_events[buffer] + (LaneEventWidth + 2)'(cal_saturation[lane]);
        end
        if (ctx_buffer[range_ctx_q[lane]] == 1'(buffer)) begin
          buffer_events[buffer] = buffer_events[buffer] +
              (LaneEventWidth + 2)'(range_saturation[lane]) +
              (LaneEventWidth + 2)'(cube_saturation[lane]);
        end
      end
    end
  end

  // Mark memory errors on the frame that owns the transaction
  assign post_error = read_error_valid ||
      (write_error_valid && write_error_tag != TagCubeA && write_error_tag != TagCubeB);

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    assign buffer_open[buffer] = tag_open[buffer?TagCubeB : TagCubeA];
    assign ingest_error[buffer] = write_error_valid &&
        write_error_tag == (buffer ? TagCubeB : TagCubeA);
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
          if (ingest_error[buffer] || (post_error && post_buffer == 1'(buffer))) begin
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

  // Count post saturation events of the frame in post
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_saturation_q <= '0;
    end else if (post_start) begin
      post_saturation_q <= '0;
    end else begin
      post_saturation_q <= post_saturation_q + 32'(doppler_saturation);
    end
  end

  // Turn the running overflow counts into steps
  // Both counts rise by one at a time and return to zero at their unit's start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q       <= '0;
      not_forwarded_q <= '0;
    end else begin
      dropped_q       <= records_dropped;
      not_forwarded_q <= detections_not_forwarded;
    end
  end

  assign dropped_step = records_dropped != dropped_q && records_dropped != '0;
  assign not_forwarded_step = detections_not_forwarded != not_forwarded_q &&
      detections_not_forwarded != '0;

  // Drive the header figures of the frame in post
  assign missing_fragments = buffer_missing_q[post_buffer];
  assign ingest_saturation = buffer_saturation_q[post_buffer];
  assign post_saturation = post_saturation_q;
  assign saturated = ingest_saturation != '0 || post_saturation_q != '0;
  assign overflow = records_dropped != '0 || detections_not_forwarded != '0;

  // Raw capture is not built, so its header bit stays clear
  assign frame_status = {1'b0, saturated, missing_fragments != '0, buffer_error_q[post_buffer]};

  // Step the counters
  assign range_step = STEP_WIDTH'(range_saturation[0]) + STEP_WIDTH'(range_saturation[1]) +
      STEP_WIDTH'(cube_saturation[0]) + STEP_WIDTH'(cube_saturation[1]);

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
    counter_step[CountOverflow] = STEP_WIDTH'(dropped_step) + STEP_WIDTH'(not_forwarded_step);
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
    irq_set[IrqRawIncomplete] = 1'b0;
    irq_set[IrqAbortDone] = abort_done;
    irq_set[IrqIngressError]    = |{bad_header, crc_error, length_error, late_duplicate, late_fragment};
  end

endmodule
