// Report writer

module hr_report
  import hr_pkg::*;
#(
    localparam int unsigned FragWordWidth = $clog2(ChirpsMax / 8)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            abort_active,
    input  logic     [    AxiAddrWidth-1:5] cfg_list_address,
    input  logic     [  ListCountWidth-1:0] cfg_capacity,
    input  logic     [         TxWidth-1:0] cfg_tx_count,
    input  logic     [    Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic     [FrameNumberWidth-1:0] cfg_frame_number,
    input  logic     [                31:0] cfg_desc_tag,
    input  logic                            record_valid,
    output logic                            record_ready,
    input  record_t                         record,
    input  logic                            detections_end,
    input  logic     [                31:0] cfar_detections,
    input  logic     [                31:0] cfar_not_forwarded,
    input  logic     [                 3:0] frame_status,
    input  logic     [                31:0] missing_fragments,
    input  logic     [                31:0] ingest_saturation,
    input  logic     [                31:0] post_saturation,
    input  logic     [       StatsBits-1:0] stats_block,
    output logic                            frag_read_enable,
    output logic     [   FragWordWidth-1:0] frag_read_address,
    input  logic     [                31:0] frag_read_data,
    input  logic                            other_writes_done,
    input  logic                            report_tag_readable,
    input  logic                            report_tag_answered,
    output logic                            tag_close_valid,
    output logic     [        TagWidth-1:0] tag_close_tag,
    output logic                            wr_cmd_valid,
    input  logic                            wr_cmd_ready,
    output wr_cmd_t                         wr_cmd,
    output logic                            wr_beat_valid,
    input  logic                            wr_beat_ready,
    output wr_beat_t                        wr_beat,
    output logic     [                31:0] records_written,
    output logic     [                31:0] records_dropped,
    output logic                            frame_done,
    output logic                            busy
);

  localparam int unsigned BeatFifoDepth = 64;
  localparam int unsigned LengthFifoDepth = 4;
  localparam int unsigned BeatCountWidth = 13;
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 5;
  localparam int unsigned BurstWidth = 7;
  localparam int unsigned PageBeats = 128;
  localparam int unsigned StatsBeats = 8;
  localparam int unsigned HeaderBeats = 2;
  localparam int unsigned ChirpCountWidth = ChirpWidth + 2;

  typedef enum logic [2:0] {
    PhaseIdle     = 3'd0,
    PhaseRecords  = 3'd1,
    PhaseTail     = 3'd2,
    PhaseClose    = 3'd3,
    PhaseWait     = 3'd4,
    PhaseHeader   = 3'd5,
    PhaseResponse = 3'd6,
    PhaseDone     = 3'd7
  } phase_e;

  // Frame configuration
  logic     [            BeatAddrWidth-1:0] list_beat_q;
  logic     [           ListCountWidth-1:0] capacity_q;
  logic     [                  TxWidth-1:0] tx_count_q;
  logic     [             Log2LenWidth-1:0] log2_doppler_q;
  logic     [         FrameNumberWidth-1:0] frame_number_q;
  logic     [                         31:0] desc_tag_q;
  logic     [             ListCountWidth:0] record_pairs;
  logic     [            BeatAddrWidth-1:0] stats_beat;
  logic     [          ChirpCountWidth-1:0] chirps;
  logic     [           BeatCountWidth-1:0] tail_beats;

  // Beat sources and the beat FIFO
  logic                                     push_valid;
  logic                                     push_ready;
  logic     [             AxiDataWidth-1:0] push_data;
  logic     [           BeatCountWidth-1:0] pushed_total;
  logic     [           BeatCountWidth-1:0] record_beats;
  logic                                     records_final;
  logic                                     header_request;
  logic                                     beat_pop_valid;
  logic                                     beat_pop_ready;
  logic     [             AxiDataWidth-1:0] beat_pop_data;
  // Only the bound checker reads the fill level
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  $clog2(BeatFifoDepth+1)-1:0] beat_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst issue
  phase_e                                   phase_q;
  logic     [            BeatAddrWidth-1:0] cursor_q;
  logic     [           BeatCountWidth-1:0] segment_issued_q;
  logic     [           BeatCountWidth-1:0] issued_total_q;
  logic     [           BeatCountWidth-1:0] available;
  logic     [           BeatCountWidth-1:0] remaining;
  logic                                     remaining_known;
  logic     [                 BurstWidth:0] page_room;
  logic     [               BurstWidth-1:0] burst;
  logic                                     issue;
  logic                                     cmd_valid_q;
  wr_cmd_t                                  cmd_q;
  logic                                     close_q;
  logic                                     done_q;
  logic                                     drained;
  logic                                     abort_active_q;
  logic                                     header_wait;

  // Burst lengths for the beat sender
  logic                                     length_push_ready;
  logic                                     length_valid;
  logic     [               BurstWidth-2:0] length_head;
  logic                                     length_pop;
  logic     [$clog2(LengthFifoDepth+1)-1:0] length_fill;
  logic     [               BurstWidth-2:0] beat_index_q;
  logic                                     beat_fire;

  // Write fence
  logic                                     report_fence_cmd_ready;
  logic                                     report_fence_beat_valid;
  logic                                     fence_report_beat_ready;
  wr_beat_t                                 report_fence_beat;
  logic                                     fence_busy;

  // Register the abort
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_active_q <= 1'b0;
    end else begin
      abort_active_q <= abort_active;
    end
  end

  // Latch the frame configuration
  always_ff @(posedge clk) begin
    if (start) begin
      list_beat_q    <= cfg_list_address;
      capacity_q     <= cfg_capacity;
      tx_count_q     <= cfg_tx_count;
      log2_doppler_q <= cfg_log2_doppler;
      frame_number_q <= cfg_frame_number;
      desc_tag_q     <= cfg_desc_tag;
    end
  end

  // Place the statistics block after the full record area
  assign record_pairs = ({1'b0, capacity_q} + (ListCountWidth + 1)'(1)) >> 1;
  assign stats_beat = list_beat_q + BeatAddrWidth'(HeaderBeats) + BeatAddrWidth'(record_pairs);
  assign chirps = ChirpCountWidth'(tx_count_q) << log2_doppler_q;
  assign tail_beats = BeatCountWidth'(StatsBeats) +
      BeatCountWidth'((chirps + ChirpCountWidth'(63)) >> 6);

  hr_report_source #(
      .BEAT_COUNT_WIDTH(BeatCountWidth)
  ) u_source (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (abort_active_q),
      .start             (start),
      .cfg_capacity      (capacity_q),
      .cfg_tx_count      (tx_count_q),
      .cfg_log2_doppler  (log2_doppler_q),
      .cfg_frame_number  (frame_number_q),
      .cfg_desc_tag      (desc_tag_q),
      .record_valid      (record_valid),
      .record_ready      (record_ready),
      .record            (record),
      .detections_end    (detections_end),
      .cfar_detections   (cfar_detections),
      .cfar_not_forwarded(cfar_not_forwarded),
      .frame_status      (frame_status),
      .missing_fragments (missing_fragments),
      .ingest_saturation (ingest_saturation),
      .post_saturation   (post_saturation),
      .stats_block       (stats_block),
      .frag_read_enable  (frag_read_enable),
      .frag_read_address (frag_read_address),
      .frag_read_data    (frag_read_data),
      .header_request    (header_request),
      .push_valid        (push_valid),
      .push_ready        (push_ready),
      .push_data         (push_data),
      .pushed_total      (pushed_total),
      .record_beats      (record_beats),
      .records_final     (records_final),
      .records_written   (records_written),
      .records_dropped   (records_dropped)
  );

  hr_fifo #(
      .WIDTH(AxiDataWidth),
      .DEPTH(BeatFifoDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort_active_q),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (beat_pop_valid),
      .pop_ready (beat_pop_ready),
      .pop_data  (beat_pop_data),
      .fill_count(beat_fill)
  );

  // Size the next burst within 64 beats and one 4 KB page
  assign available = pushed_total - issued_total_q;
  assign page_room = (BurstWidth + 1)'(PageBeats) - (BurstWidth + 1)'(cursor_q[6:0]);

  always_comb begin
    remaining_known = 1'b1;
    unique case (phase_q)
      PhaseRecords: begin
        remaining_known = records_final;
        remaining       = record_beats - segment_issued_q;
      end
      PhaseTail: remaining = tail_beats - segment_issued_q;
      PhaseHeader: remaining = BeatCountWidth'(HeaderBeats) - segment_issued_q;
      default: remaining = '0;
    endcase

    burst = BurstWidth'(MaxBurstBeats);
    if ((BurstWidth + 1)'(burst) > page_room) begin
      burst = BurstWidth'(page_room);
    end
    if (remaining_known && BeatCountWidth'(burst) > remaining) begin
      burst = BurstWidth'(remaining);
    end
  end

  assign issue = (phase_q == PhaseRecords || phase_q == PhaseTail || phase_q == PhaseHeader) &&
      !cmd_valid_q && length_push_ready && burst != '0 && available >= BeatCountWidth'(burst);

  // The FIFOs are empty once every beat of the frame has been accepted
  assign drained = !cmd_valid_q && !beat_pop_valid && length_fill == '0 && !fence_busy;

  // Keep waiting for the header's response through an abort once the port has counted the header
  // The port marks the tag answered when that response came back before the abort, so the frame is
  // done by the response itself, whatever its delay to the readable bit.
  assign header_wait = !report_tag_readable &&
      (phase_q == PhaseDone || (phase_q == PhaseResponse && drained));

  // Step through records, tail, tag close, wait and header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= PhaseIdle;
      cursor_q         <= '0;
      segment_issued_q <= '0;
      issued_total_q   <= '0;
      cmd_valid_q      <= 1'b0;
      close_q          <= 1'b0;
      done_q           <= 1'b0;
    end else if (abort_active_q) begin
      phase_q          <= header_wait ? PhaseDone : PhaseIdle;
      cursor_q         <= '0;
      segment_issued_q <= '0;
      issued_total_q   <= '0;
      cmd_valid_q      <= 1'b0;
      close_q          <= 1'b0;
      done_q           <= phase_q == PhaseDone && report_tag_answered;
    end else if (start) begin
      phase_q          <= PhaseRecords;
      cursor_q         <= cfg_list_address + BeatAddrWidth'(HeaderBeats);
      segment_issued_q <= '0;
      issued_total_q   <= '0;
      close_q          <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      close_q <= 1'b0;
      done_q  <= 1'b0;
      if (cmd_valid_q && report_fence_cmd_ready) begin
        cmd_valid_q <= 1'b0;
      end
      if (issue) begin
        cmd_valid_q      <= 1'b1;
        cursor_q         <= cursor_q + BeatAddrWidth'(burst);
        segment_issued_q <= segment_issued_q + BeatCountWidth'(burst);
        issued_total_q   <= issued_total_q + BeatCountWidth'(burst);
      end

      unique case (phase_q)
        PhaseRecords: begin
          if (!issue && records_final && remaining == '0) begin
            phase_q          <= PhaseTail;
            cursor_q         <= stats_beat;
            segment_issued_q <= '0;
          end
        end
        PhaseTail: begin
          if (!issue && remaining == '0) begin
            phase_q <= PhaseClose;
          end
        end
        PhaseClose: begin
          // Close the tag only after every beat has gone, so that the memory port has
          // counted the last burst before the tag can read as idle
          if (drained) begin
            close_q <= 1'b1;
            phase_q <= PhaseWait;
          end
        end
        PhaseWait: begin
          if (!close_q && report_tag_readable && other_writes_done) begin
            phase_q          <= PhaseHeader;
            cursor_q         <= list_beat_q;
            segment_issued_q <= '0;
          end
        end
        PhaseHeader: begin
          if (!issue && remaining == '0) begin
            phase_q <= PhaseResponse;
          end
        end
        PhaseResponse: begin
          // See the header's write counted, then wait for its response
          if (drained && !report_tag_readable) begin
            phase_q <= PhaseDone;
          end
        end
        PhaseDone: begin
          if (report_tag_readable) begin
            done_q  <= 1'b1;
            phase_q <= PhaseIdle;
          end
        end
        default: ;
      endcase
    end
  end

  assign header_request = phase_q == PhaseWait && !close_q && report_tag_readable &&
      other_writes_done;

  always_ff @(posedge clk) begin
    if (issue) begin
      cmd_q.address         <= {cursor_q, 5'd0};
      cmd_q.beats_minus_one <= AxiLenWidth'(burst - 1'b1);
      cmd_q.tag             <= TagReport;
    end
  end


  // Send the beats of each burst with the last one marked
  hr_fifo #(
      .WIDTH(BurstWidth - 1),
      .DEPTH(LengthFifoDepth)
  ) u_lengths (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort_active_q),
      .push_valid(issue),
      .push_ready(length_push_ready),
      .push_data ((BurstWidth - 1)'(burst - 1'b1)),
      .pop_valid (length_valid),
      .pop_ready (length_pop),
      .pop_data  (length_head),
      .fill_count(length_fill)
  );

  assign report_fence_beat_valid = beat_pop_valid && length_valid;
  assign report_fence_beat.data = beat_pop_data;
  assign report_fence_beat.last = beat_index_q == length_head;
  assign beat_fire = report_fence_beat_valid && fence_report_beat_ready;
  assign beat_pop_ready = fence_report_beat_ready && length_valid;
  assign length_pop = beat_fire && report_fence_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (abort_active_q) begin
      beat_index_q <= '0;
    end else if (length_pop) begin
      beat_index_q <= '0;
    end else if (beat_fire) begin
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  // Finish a caught burst with zero beats while an abort runs
  hr_write_fence u_fence (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_active   (abort_active_q),
      .in_cmd_valid   (cmd_valid_q),
      .in_cmd_ready   (report_fence_cmd_ready),
      .in_cmd         (cmd_q),
      .in_beat_valid  (report_fence_beat_valid),
      .in_beat_ready  (fence_report_beat_ready),
      .in_beat        (report_fence_beat),
      .in_close_valid (close_q),
      .in_close_tag   (TagReport),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd         (wr_cmd),
      .wr_beat_valid  (wr_beat_valid),
      .wr_beat_ready  (wr_beat_ready),
      .wr_beat        (wr_beat),
      .tag_close_valid(tag_close_valid),
      .tag_close_tag  (tag_close_tag),
      .busy           (fence_busy)
  );

  assign frame_done = done_q;
  assign busy       = phase_q != PhaseIdle || fence_busy;

endmodule
