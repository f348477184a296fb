// Report writer beat sources

module hr_report_source
  import hr_pkg::*;
#(
    parameter int unsigned BEAT_COUNT_WIDTH = 13,
    localparam int unsigned FragWordWidth = $clog2(ChirpsMax / 8)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           start,
    input  logic    [  ListCountWidth-1:0] cfg_capacity,
    input  logic    [         TxWidth-1:0] cfg_tx_count,
    input  logic    [    Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic    [FrameNumberWidth-1:0] cfg_frame_number,
    input  logic    [                31:0] cfg_desc_tag,
    input  logic                           record_valid,
    output logic                           record_ready,
    input  record_t                        record,
    input  logic                           detections_end,
    input  logic    [                31:0] cfar_detections,
    input  logic    [                31:0] cfar_not_forwarded,
    input  logic    [                 3:0] frame_status,
    input  logic    [                31:0] missing_fragments,
    input  logic    [                31:0] ingest_saturation,
    input  logic    [                31:0] post_saturation,
    input  logic    [       StatsBits-1:0] stats_block,
    output logic                           frag_read_enable,
    output logic    [   FragWordWidth-1:0] frag_read_address,
    input  logic    [                31:0] frag_read_data,
    input  logic                           header_request,
    output logic                           push_valid,
    input  logic                           push_ready,
    output logic    [    AxiDataWidth-1:0] push_data,
    output logic    [BEAT_COUNT_WIDTH-1:0] pushed_total,
    output logic    [BEAT_COUNT_WIDTH-1:0] record_beats,
    output logic                           records_final,
    output logic    [                31:0] records_written,
    output logic    [                31:0] records_dropped
);

  localparam int unsigned RecordWidth = $bits(record_t);
  localparam int unsigned WordsPerBeat = AxiDataWidth / 32;
  localparam int unsigned StatsBeats = 8;
  localparam int unsigned ChirpCountWidth = ChirpWidth + 2;
  localparam int unsigned FragBeatWidth = FragWordWidth - 2;
  localparam int unsigned StatMapClamp = 60;

  typedef enum logic [2:0] {
    SourceIdle    = 3'd0,
    SourceRecords = 3'd1,
    SourceStats   = 3'd2,
    SourceFrag    = 3'd3,
    SourceWait    = 3'd4,
    SourceHeader  = 3'd5
  } source_e;

  source_e                              state_q;
  logic                                 end_q;
  logic                                 low_valid_q;
  logic    [     RecordWidth-1:0]       low_q;
  logic    [                31:0]       received_q;
  logic    [                31:0]       dropped_q;
  logic    [BEAT_COUNT_WIDTH-1:0]       pushed_q;
  logic    [BEAT_COUNT_WIDTH-1:0]       record_beats_q;
  logic                                 records_final_q;
  logic                                 record_fire;
  logic                                 record_kept;

  // Tail and header beats
  logic    [                 2:0]       stats_beat_q;
  logic    [     FragBeatWidth:0]       frag_beat_q;
  logic    [                 3:0]       frag_slot_q;
  logic                                 frag_return_q;
  logic                                 frag_return_read_q;
  logic    [                 2:0]       frag_return_slot_q;
  logic    [    WordsPerBeat-1:0][31:0] assembly_q;
  logic                                 assembly_full_q;
  logic    [ ChirpCountWidth-1:0]       chirps;
  logic    [     FragWordWidth:0]       frag_words;
  logic    [     FragBeatWidth:0]       frag_beats;
  logic    [     FragWordWidth:0]       frag_word;
  logic                                 frag_issue;
  logic                                 header_beat_q;
  logic    [    WordsPerBeat-1:0][31:0] stats_words;
  logic    [  2*WordsPerBeat-1:0][31:0] header_words;
  logic    [  2*WordsPerBeat-1:0][31:0] header_q;
  logic    [                31:0]       written;
  logic                                 push;

  assign chirps = ChirpCountWidth'(cfg_tx_count) << cfg_log2_doppler;
  assign frag_words = (FragWordWidth + 1)'(chirps >> 3);
  assign frag_beats = (FragBeatWidth + 1)'((chirps + ChirpCountWidth'(63)) >> 6);
  assign written = received_q - dropped_q;

  // Take records while the beat FIFO has room
  // A record beyond the capacity is taken and counted, never packed.
  assign record_ready = state_q == SourceRecords && !end_q && push_ready;
  assign record_fire = record_valid && record_ready;
  assign record_kept = received_q < 32'(cfg_capacity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SourceIdle;
      end_q           <= 1'b0;
      low_valid_q     <= 1'b0;
      received_q      <= '0;
      dropped_q       <= '0;
      pushed_q        <= '0;
      record_beats_q  <= '0;
      records_final_q <= 1'b0;
      stats_beat_q    <= '0;
      frag_beat_q     <= '0;
      header_beat_q   <= 1'b0;
    end else if (clear) begin
      // Keep the record counts, because a frame whose header was answered before the abort is
      // still reported done with its list overflow
      state_q         <= SourceIdle;
      end_q           <= 1'b0;
      low_valid_q     <= 1'b0;
      pushed_q        <= '0;
      record_beats_q  <= '0;
      records_final_q <= 1'b0;
      stats_beat_q    <= '0;
      frag_beat_q     <= '0;
      header_beat_q   <= 1'b0;
    end else if (start) begin
      state_q         <= SourceRecords;
      end_q           <= 1'b0;
      low_valid_q     <= 1'b0;
      received_q      <= '0;
      dropped_q       <= '0;
      pushed_q        <= '0;
      record_beats_q  <= '0;
      records_final_q <= 1'b0;
      stats_beat_q    <= '0;
      frag_beat_q     <= '0;
      header_beat_q   <= 1'b0;
    end else begin
      if (detections_end) begin
        end_q <= 1'b1;
      end
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end

      unique case (state_q)
        SourceRecords: begin
          if (record_fire) begin
            received_q <= received_q + 1'b1;
            if (!record_kept) begin
              dropped_q <= dropped_q + 1'b1;
            end else if (!low_valid_q) begin
              low_valid_q <= 1'b1;
            end else begin
              low_valid_q    <= 1'b0;
              record_beats_q <= record_beats_q + 1'b1;
            end
          end else if (end_q && (!low_valid_q || push_ready)) begin
            // Close the list with the odd record in the low half
            low_valid_q     <= 1'b0;
            record_beats_q  <= record_beats_q + BEAT_COUNT_WIDTH'(low_valid_q);
            records_final_q <= 1'b1;
            state_q         <= SourceStats;
          end
        end
        SourceStats: begin
          if (push_ready) begin
            stats_beat_q <= stats_beat_q + 1'b1;
            if (stats_beat_q == 3'(StatsBeats - 1)) begin
              state_q <= SourceFrag;
            end
          end
        end
        SourceFrag: begin
          if (frag_beat_q == frag_beats) begin
            state_q <= SourceWait;
          end else if (assembly_full_q && push_ready) begin
            frag_beat_q <= frag_beat_q + 1'b1;
          end
        end
        SourceWait: begin
          if (header_request) begin
            state_q <= SourceHeader;
          end
        end
        SourceHeader: begin
          if (push_ready) begin
            header_beat_q <= 1'b1;
            if (header_beat_q) begin
              state_q <= SourceIdle;
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (record_fire && record_kept && !low_valid_q) begin
      low_q <= record;
    end
  end

  // Read eight fragment-map words per beat, zero past the frame's chirps
  assign frag_word = {frag_beat_q[FragBeatWidth-1:0], frag_slot_q[2:0]};
  assign frag_issue = state_q == SourceFrag && frag_beat_q != frag_beats && !frag_slot_q[3] &&
      !assembly_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_slot_q     <= '0;
      frag_return_q   <= 1'b0;
      assembly_full_q <= 1'b0;
    end else if (clear) begin
      frag_slot_q     <= '0;
      frag_return_q   <= 1'b0;
      assembly_full_q <= 1'b0;
    end else if (start) begin
      frag_slot_q     <= '0;
      frag_return_q   <= 1'b0;
      assembly_full_q <= 1'b0;
    end else begin
      frag_return_q <= frag_issue;
      if (frag_issue) begin
        frag_slot_q <= frag_slot_q + 1'b1;
      end
      if (frag_return_q && frag_return_slot_q == 3'(WordsPerBeat - 1)) begin
        assembly_full_q <= 1'b1;
      end else if (assembly_full_q && push_ready && state_q == SourceFrag) begin
        assembly_full_q <= 1'b0;
        frag_slot_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frag_issue) begin
      frag_return_read_q <= frag_word < frag_words;
      frag_return_slot_q <= frag_slot_q[2:0];
    end
    if (frag_return_q) begin
      assembly_q[frag_return_slot_q] <= frag_return_read_q ? frag_read_data : '0;
    end
  end

  assign frag_read_enable  = frag_issue && frag_word < frag_words;
  assign frag_read_address = frag_word[FragWordWidth-1:0];

  // Build a statistics beat, with the counters this unit holds
  always_comb begin
    stats_words = stats_block[stats_beat_q*AxiDataWidth+:AxiDataWidth];
    if (stats_beat_q == 3'd3) begin
      stats_words[4] = cfar_detections;
      stats_words[5] = written;
    end
    if (stats_beat_q == 3'd6) begin
      stats_words[5] = 32'(cfg_frame_number);
      stats_words[6] = 32'(cfg_desc_tag[15:0]);
    end
  end

  // Sample the header words when the header is requested
  always_comb begin
    header_words     = '0;
    header_words[0]  = HeaderMagic;
    header_words[1]  = 32'(cfg_frame_number);
    header_words[2]  = cfg_desc_tag;
    header_words[3]  = written;
    header_words[4]  = cfar_detections;
    header_words[5]  = dropped_q;
    header_words[6]  = {27'd0, cfar_not_forwarded != '0 || dropped_q != '0, frame_status};
    header_words[7]  = missing_fragments;
    header_words[8]  = ingest_saturation;
    header_words[9]  = post_saturation;
    header_words[10] = cfar_not_forwarded;
    header_words[11] = stats_block[StatMapClamp*32+:32];
  end

  always_ff @(posedge clk) begin
    if (header_request) begin
      header_q <= header_words;
    end
  end

  // Push one beat from the active source
  always_comb begin
    push_valid = 1'b0;
    push_data  = '0;
    unique case (state_q)
      SourceRecords: begin
        if (record_fire && record_kept && low_valid_q) begin
          push_valid = 1'b1;
          push_data  = {record, low_q};
        end else if (!record_fire && end_q && low_valid_q) begin
          push_valid = 1'b1;
          push_data  = {RecordWidth'(0), low_q};
        end
      end
      SourceStats: begin
        push_valid = 1'b1;
        push_data  = stats_words;
      end
      SourceFrag: begin
        push_valid = assembly_full_q;
        push_data  = assembly_q;
      end
      SourceHeader: begin
        push_valid = 1'b1;
        push_data  = header_beat_q ? header_q[2*WordsPerBeat-1:WordsPerBeat] :
            header_q[WordsPerBeat-1:0];
      end
      default: ;
    endcase
  end

  assign push            = push_valid && push_ready;
  assign pushed_total    = pushed_q;
  assign record_beats    = record_beats_q;
  assign records_final   = records_final_q;
  assign records_written = written;
  assign records_dropped = dropped_q;

endmodule
