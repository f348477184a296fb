// Raw capture writer

module hr_cube_writer_raw
  import hr_pkg::*;
  import hr_cube_writer_raw_pkg::*;
#(
    localparam int unsigned Buffers = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input ingest_ctx_t [NumContexts-1:0] ctx_info,

    // Readout lanes, tapped ahead of the conditioner
    input logic  [NumLanes-1:0] tap_valid,
    input lane_t [NumLanes-1:0] tap,

    // Raw writer of the memory port
    output logic                    wr_cmd_valid,
    input  logic                    wr_cmd_ready,
    output wr_cmd_t                 wr_cmd,
    output logic                    wr_beat_valid,
    input  logic                    wr_beat_ready,
    output wr_beat_t                wr_beat,
    output logic                    tag_close_valid,
    output logic     [TagWidth-1:0] tag_close_tag,

    // Captures ended early
    output logic [RawCaptures-1:0] incomplete,
    output logic                   incomplete_event,
    output logic [    Buffers-1:0] buffer_incomplete,
    output logic                   idle
);

  localparam int unsigned EntryFillWidth = $clog2(RawEntryDepth + 1);
  localparam int unsigned BeatFillWidth = $clog2(RawDataDepth + 1);
  localparam int unsigned BeatLeftWidth = $clog2(RawBurstBeats + 1);
  localparam int unsigned ZeroBurstWidth = SampleIndexWidth - 3;
  localparam int unsigned BlockShiftBase = 4;

  // Lane queues
  logic       [         NumLanes-1:0]                        data_valid;
  logic       [         NumLanes-1:0]                        data_pop;
  raw_entry_t [         NumLanes-1:0]                        data_entry;
  logic       [         NumLanes-1:0][   EntryFillWidth-1:0] data_fill;
  logic       [         NumLanes-1:0]                        zero_valid;
  logic       [         NumLanes-1:0]                        zero_pop;
  raw_entry_t [         NumLanes-1:0]                        zero_entry;
  logic       [         NumLanes-1:0][   EntryFillWidth-1:0] zero_fill;
  logic       [         NumLanes-1:0]                        beat_valid;
  logic       [         NumLanes-1:0]                        beat_pop;
  logic       [         NumLanes-1:0][     AxiDataWidth-1:0] beat_data;
  logic       [         NumLanes-1:0][    BeatFillWidth-1:0] beat_fill;
  logic       [         NumLanes-1:0]                        finish_truncate;
  logic       [         NumLanes-1:0][     ContextWidth-1:0] finish_truncate_ctx;
  logic       [         NumLanes-1:0][  RawCaptureWidth-1:0] finish_truncate_capture;
  logic       [         NumLanes-1:0]                        item_truncate;
  logic       [         NumLanes-1:0][     ContextWidth-1:0] item_truncate_ctx;
  logic       [         NumLanes-1:0][  RawCaptureWidth-1:0] item_truncate_capture;

  // Frames at the tap
  logic       [      NumContexts-1:0]                        ctx_buffer;
  logic       [      NumContexts-1:0]                        active_q;
  logic       [      NumContexts-1:0][         NumLanes-1:0] eof_seen_q;
  logic       [      NumContexts-1:0]                        capture_started_q;
  logic       [      NumContexts-1:0][      RawCaptures-1:0] truncated_q;
  logic       [      NumContexts-1:0][      RawCaptures-1:0] truncate_set;
  logic       [      NumContexts-1:0]                        frame_begin;
  logic       [      NumContexts-1:0]                        capture_begin;
  logic       [      NumContexts-1:0][         NumLanes-1:0] eof_tap;
  logic       [      RawCaptures-1:0]                        status_q;
  logic       [     ContextWidth-1:0]                        status_ctx_q;
  logic       [     ContextWidth-1:0]                        status_ctx_d;
  logic       [          Buffers-1:0]                        buffer_incomplete_q;
  logic                                                      incomplete_event_q;

  // Burst generation per lane
  logic       [         NumLanes-1:0][                  1:0] zero_done_q;
  logic       [         NumLanes-1:0][   ZeroBurstWidth-1:0] zero_burst_q;
  logic       [         NumLanes-1:0][                  1:0] zero_remaining;
  logic       [         NumLanes-1:0]                        zero_block;
  logic       [         NumLanes-1:0]                        block_last;
  logic       [         NumLanes-1:0]                        zero_entry_last;
  logic       [         NumLanes-1:0]                        data_ready;
  logic       [         NumLanes-1:0]                        zero_ready;
  logic       [         NumLanes-1:0]                        at_eof;
  logic       [         NumLanes-1:0][RawBurstAddrWidth-1:0] zero_address;
  logic       [         NumLanes-1:0][   EntryFillWidth-1:0] drop_data_q;
  logic       [         NumLanes-1:0][   EntryFillWidth-1:0] drop_zero_q;
  logic       [         NumLanes-1:0][    BeatFillWidth-1:0] drop_beats_q;
  logic       [         NumLanes-1:0]                        dropping;

  // Burst in progress
  logic                                                      favour_q;
  logic                                                      grant;
  logic                                                      grant_lane;
  logic                                                      grant_zero;
  logic       [         NumLanes-1:0]                        candidates;
  logic                                                      burst_active_q;
  logic                                                      burst_lane_q;
  logic                                                      burst_zero_q;
  logic                                                      burst_orphan_q;
  logic                                                      burst_buffer_q;
  logic                                                      orphan;
  logic                                                      burst_block_last_q;
  logic                                                      burst_entry_last_q;
  logic                                                      cmd_pending_q;
  logic       [    BeatLeftWidth-1:0]                        beats_left_q;
  logic       [RawBurstAddrWidth-1:0]                        burst_address_q;
  logic                                                      burst_done;
  logic                                                      cmd_fire;
  logic                                                      beat_fire;
  logic                                                      flush_q;
  logic                                                      flush_start;
  logic                                                      close_go;

  // Tap each lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    hr_cube_writer_raw_lane #(
        .LANE(lane)
    ) u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .flush                  (flush),
        .ctx_info               (ctx_info),
        .ctx_truncated          (truncated_q),
        .tap_valid              (tap_valid[lane]),
        .tap                    (tap[lane]),
        .data_valid             (data_valid[lane]),
        .data_pop               (data_pop[lane]),
        .data_entry             (data_entry[lane]),
        .data_fill              (data_fill[lane]),
        .zero_valid             (zero_valid[lane]),
        .zero_pop               (zero_pop[lane]),
        .zero_entry             (zero_entry[lane]),
        .zero_fill              (zero_fill[lane]),
        .beat_valid             (beat_valid[lane]),
        .beat_pop               (beat_pop[lane]),
        .beat_data              (beat_data[lane]),
        .beat_fill              (beat_fill[lane]),
        .finish_truncate        (finish_truncate[lane]),
        .finish_truncate_ctx    (finish_truncate_ctx[lane]),
        .finish_truncate_capture(finish_truncate_capture[lane]),
        .item_truncate          (item_truncate[lane]),
        .item_truncate_ctx      (item_truncate_ctx[lane]),
        .item_truncate_capture  (item_truncate_capture[lane])
    );
  end

  // Spot frame starts, capture starts and frame ends at the tap
  always_comb begin
    frame_begin   = '0;
    capture_begin = '0;
    eof_tap       = '0;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_buffer[ctx] = ctx_info[ctx].cube_tag == TagCubeB;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (tap_valid[lane] && (tap[lane].ctx == ContextWidth'(ctx))) begin
          frame_begin[ctx] = frame_begin[ctx] || !active_q[ctx];
          capture_begin[ctx] = capture_begin[ctx] || (tap[lane].capture && !capture_started_q[ctx]);
          eof_tap[ctx][lane] = tap[lane].kind == LaneEndFrame;
        end
      end
    end
  end

  // Collect the captures that end early
  always_comb begin
    truncate_set = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (finish_truncate[lane]) begin
        truncate_set[finish_truncate_ctx[lane]][finish_truncate_capture[lane]] = 1'b1;
      end
      if (item_truncate[lane]) begin
        truncate_set[item_truncate_ctx[lane]][item_truncate_capture[lane]] = 1'b1;
      end
    end
  end

  assign status_ctx_d = capture_begin[0] ? ContextWidth'(0) :
      capture_begin[1] ? ContextWidth'(1) : status_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q            <= '0;
      eof_seen_q          <= '0;
      capture_started_q   <= '0;
      truncated_q         <= '0;
      status_q            <= '0;
      status_ctx_q        <= '0;
      buffer_incomplete_q <= '0;
      incomplete_event_q  <= 1'b0;
    end else if (flush) begin
      active_q            <= '0;
      eof_seen_q          <= '0;
      capture_started_q   <= '0;
      truncated_q         <= '0;
      buffer_incomplete_q <= '0;
      incomplete_event_q  <= 1'b0;
    end else begin
      incomplete_event_q <= truncate_set != '0;
      status_ctx_q <= status_ctx_d;
      if (capture_begin != '0) begin
        status_q <= truncate_set[status_ctx_d];
      end else begin
        status_q <= status_q | truncate_set[status_ctx_d];
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (frame_begin[ctx]) begin
          active_q[ctx]                        <= 1'b1;
          capture_started_q[ctx]               <= 1'b0;
          truncated_q[ctx]                     <= '0;
          buffer_incomplete_q[ctx_buffer[ctx]] <= 1'b0;
        end else begin
          truncated_q[ctx] <= truncated_q[ctx] | truncate_set[ctx];
          if (truncate_set[ctx] != '0) begin
            buffer_incomplete_q[ctx_buffer[ctx]] <= 1'b1;
          end
        end
        if (capture_begin[ctx]) begin
          capture_started_q[ctx] <= 1'b1;
        end
        if ((eof_seen_q[ctx] | eof_tap[ctx]) == '1) begin
          active_q[ctx]   <= 1'b0;
          eof_seen_q[ctx] <= '0;
        end else begin
          eof_seen_q[ctx] <= eof_seen_q[ctx] | eof_tap[ctx];
        end
      end
    end
  end

  assign incomplete        = status_q;
  assign incomplete_event  = incomplete_event_q;
  assign buffer_incomplete = buffer_incomplete_q;

  // Expand the head zero entry of each lane into bursts
  // The zero rows of one MMIC are N / 16 bursts, and the second MMIC of the lane follows them.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_head
    assign dropping[lane] = (drop_data_q[lane] != '0) || (drop_zero_q[lane] != '0) ||
        (drop_beats_q[lane] != '0);
    assign zero_remaining[lane] = zero_entry[lane].zero & ~zero_done_q[lane];
    assign zero_block[lane] = !zero_remaining[lane][0];
    assign block_last[lane] = zero_burst_q[lane] == ZeroBurstWidth'(
        ((ZeroBurstWidth + 1)'(1) << (zero_entry[lane].log2_samples -
        Log2LenWidth'(BlockShiftBase))) - 1'b1);
    assign zero_entry_last[lane] = block_last[lane] && !zero_entry[lane].eof &&
        ((zero_remaining[lane] & ~(2'b01 << zero_block[lane])) == '0);
    assign data_ready[lane] = data_valid[lane] && !dropping[lane] && data_entry[lane].data;
    assign zero_ready[lane] = zero_valid[lane] && !dropping[lane] && (zero_remaining[lane] != '0);
    assign at_eof[lane] = data_valid[lane] && data_entry[lane].eof && zero_valid[lane] &&
        zero_entry[lane].eof && (zero_remaining[lane] == '0) && !dropping[lane];
    assign zero_address[lane] = zero_entry[lane].address + RawBurstAddrWidth'(
        (RawBurstAddrWidth'(zero_block[lane]) <<
         (zero_entry[lane].log2_samples - Log2LenWidth'(BlockShiftBase))) +
        RawBurstAddrWidth'(zero_burst_q[lane]));
  end

  // Grant queued samples ahead of zero rows, alternating the lanes
  assign grant_zero = data_ready == '0;
  assign candidates = grant_zero ? zero_ready : data_ready;
  assign grant = !flush && !burst_active_q && (candidates != '0);
  assign grant_lane = candidates[favour_q] ? favour_q : !favour_q;

  assign cmd_fire = wr_cmd_valid && wr_cmd_ready;
  assign beat_fire = wr_beat_valid && wr_beat_ready;
  assign burst_done = burst_active_q && !cmd_pending_q && (beats_left_q == '0);
  assign flush_start = flush && !flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      favour_q       <= 1'b0;
      burst_active_q <= 1'b0;
      burst_orphan_q <= 1'b0;
      cmd_pending_q  <= 1'b0;
      beats_left_q   <= '0;
      flush_q        <= 1'b0;
    end else begin
      flush_q <= flush;
      if (grant) begin
        favour_q       <= !grant_lane;
        burst_active_q <= 1'b1;
        burst_orphan_q <= 1'b0;
        cmd_pending_q  <= 1'b1;
        beats_left_q   <= BeatLeftWidth'(RawBurstBeats);
      end else if (burst_done) begin
        burst_active_q <= 1'b0;
      end
      if (cmd_fire) begin
        cmd_pending_q <= 1'b0;
      end
      if (beat_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (flush && burst_active_q) begin
        burst_orphan_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      burst_lane_q <= grant_lane;
      burst_zero_q <= grant_zero;
      burst_buffer_q <= grant_zero ? zero_entry[grant_lane].buffer : data_entry[grant_lane].buffer;
      burst_block_last_q <= block_last[grant_lane];
      burst_entry_last_q <= zero_entry_last[grant_lane];
      burst_address_q <= grant_zero ? zero_address[grant_lane] : data_entry[grant_lane].address;
    end
  end

  // Send the command and the beats of the burst
  // A burst cut by an abort still sends its beats, as zeros, because its command may be taken, and
  // leaves the queues to the drop counts.
  assign orphan = burst_orphan_q || flush;

  assign wr_cmd_valid = burst_active_q && cmd_pending_q;
  assign wr_cmd.address = {burst_address_q, RawBurstAddrLsb'(0)};
  assign wr_cmd.beats_minus_one = AxiLenWidth'(RawBurstBeats - 1);
  assign wr_cmd.tag = burst_buffer_q ? TagRawB : TagRawA;

  assign wr_beat_valid = burst_active_q && (beats_left_q != '0) &&
      (burst_zero_q || orphan || beat_valid[burst_lane_q]);
  assign wr_beat.data = (burst_zero_q || orphan) ? '0 : beat_data[burst_lane_q];
  assign wr_beat.last = beats_left_q == BeatLeftWidth'(1);

  // Close the frame's raw tag once both lanes reach its end
  // The close needs no wait for responses, because the next frame writes on the tag of its own
  // buffer.
  assign close_go = !flush && !burst_active_q && (at_eof == '1);
  assign tag_close_valid = close_go;
  assign tag_close_tag = data_entry[0].buffer ? TagRawB : TagRawA;

  // Advance the lane heads, and drop what an abort left in the queues
  always_comb begin
    data_pop = '0;
    zero_pop = '0;
    beat_pop = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (burst_done && !orphan && (burst_lane_q == 1'(lane))) begin
        data_pop[lane] = !burst_zero_q;
        zero_pop[lane] = burst_zero_q && burst_entry_last_q;
      end
      if (close_go) begin
        data_pop[lane] = 1'b1;
        zero_pop[lane] = 1'b1;
      end
      if ((drop_data_q[lane] != '0) && data_valid[lane]) begin
        data_pop[lane] = 1'b1;
      end
      if ((drop_zero_q[lane] != '0) && zero_valid[lane]) begin
        zero_pop[lane] = 1'b1;
      end
      if ((drop_beats_q[lane] != '0) && beat_valid[lane]) begin
        beat_pop[lane] = 1'b1;
      end
    end
    if (beat_fire && !burst_zero_q && !orphan) begin
      beat_pop[burst_lane_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_done_q  <= '0;
      zero_burst_q <= '0;
      drop_data_q  <= '0;
      drop_zero_q  <= '0;
      drop_beats_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (flush_start) begin
          zero_done_q[lane]  <= '0;
          zero_burst_q[lane] <= '0;
          drop_data_q[lane]  <= data_fill[lane];
          drop_zero_q[lane]  <= zero_fill[lane];
          drop_beats_q[lane] <= beat_fill[lane];
        end else begin
          if (burst_done && !orphan && (burst_lane_q == 1'(lane)) && burst_zero_q) begin
            if (burst_block_last_q) begin
              zero_done_q[lane][zero_block[lane]] <= 1'b1;
              zero_burst_q[lane] <= '0;
            end else begin
              zero_burst_q[lane] <= zero_burst_q[lane] + 1'b1;
            end
          end
          if (zero_pop[lane] && (drop_zero_q[lane] == '0)) begin
            zero_done_q[lane] <= '0;
          end
          if ((drop_data_q[lane] != '0) && data_valid[lane]) begin
            drop_data_q[lane] <= drop_data_q[lane] - 1'b1;
          end
          if ((drop_zero_q[lane] != '0) && zero_valid[lane]) begin
            drop_zero_q[lane] <= drop_zero_q[lane] - 1'b1;
          end
          if ((drop_beats_q[lane] != '0) && beat_valid[lane]) begin
            drop_beats_q[lane] <= drop_beats_q[lane] - 1'b1;
          end
        end
      end
    end
  end

  // Report an empty raw writer
  always_comb begin
    idle = !burst_active_q;
    for (int lane = 0; lane < NumLanes; lane++) begin
      idle = idle && (data_fill[lane] == '0) && (zero_fill[lane] == '0) && (beat_fill[lane] == '0) &&
          !dropping[lane];
    end
  end

endmodule
