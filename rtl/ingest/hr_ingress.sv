// Ingress fragment checker

module hr_ingress
  import hr_pkg::*;
#(
    parameter  int unsigned PORT_INDEX      = 0,
    localparam int unsigned StatusWidth     = 8,
    localparam int unsigned LogIndexWidth   = 4,
    localparam int unsigned LogPointerWidth = 4,
    localparam int unsigned SkidDepth       = 64,
    localparam int unsigned FillWidth       = $clog2(SkidDepth + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic        [     StampWidth-1:0] cycle_stamp,
    input  logic        [    StreamWidth-1:0] s_axis_tdata,
    input  logic                              s_axis_tvalid,
    output logic                              s_axis_tready,
    input  logic                              s_axis_tlast,
    input  ingest_ctx_t [    NumContexts-1:0] ctx_info,
    input  logic        [    NumContexts-1:0] ctx_open_pulse,
    input  logic        [    StatusWidth-1:0] status_mask,
    input  logic                              discard,
    output logic                              frag_valid,
    input  logic                              frag_ready,
    output frag_beat_t                        frag_beat,
    output logic        [     StampWidth-1:0] oldest_stamp_q,
    output logic                              bad_header_pulse,
    output logic                              late_duplicate_pulse,
    output logic                              sequence_gap_pulse,
    output logic                              length_error_pulse,
    output logic                              crc_error_pulse,
    output logic                              event_charged,
    output logic        [   ContextWidth-1:0] event_ctx,
    input  logic        [  LogIndexWidth-1:0] log_read_index,
    output logic        [   ApbDataWidth-1:0] crc_log_read_data,
    output logic        [LogPointerWidth-1:0] crc_log_pointer,
    output logic        [      FillWidth-1:0] skid_high_water
);

  localparam int unsigned LogEntries = 8;
  localparam int unsigned LogEntryWidth = $clog2(LogEntries);
  localparam int unsigned SampleCountWidth = 11;
  localparam int unsigned ExpectedWidth = ChirpWidth + 1;
  localparam int unsigned CrcWidth = 32;

  typedef struct packed {
    logic                   header;
    logic                   last;
    logic [StampWidth-1:0]  stamp;
    logic [StreamWidth-1:0] data;
  } skid_word_t;

  typedef struct packed {
    logic [ChirpWidth-1:0]       chirp;
    logic [FrameNumberWidth-1:0] frame_number;
    logic [StampWidth-1:0]       stamp;
  } crc_entry_t;

  typedef enum logic [1:0] {
    ModeIdle    = 2'd0,
    ModeForward = 2'd1,
    ModeDrop    = 2'd2
  } mode_e;

  // Register the discard
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard;
    end
  end

  logic pipe_enable;

  // Track framing at the input
  // Framing follows tlast at the input, also while discarding, so the first beat kept after a
  // discard is known to be a header or the tail of a fragment.
  logic input_fire;
  logic header_next_q;
  logic running_q;
  logic fifo_push_valid;
  logic fifo_push_ready;

  assign s_axis_tready = fifo_push_ready || (discard_q && running_q);
  assign input_fire = s_axis_tvalid && s_axis_tready;
  assign fifo_push_valid = s_axis_tvalid && !discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_next_q <= 1'b1;
      running_q     <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (input_fire) begin
        header_next_q <= s_axis_tlast;
      end
    end
  end

  // Buffer beats in the skid FIFO
  skid_word_t fifo_push_word;
  skid_word_t fifo_pop_word;
  logic fifo_pop_valid;
  logic fifo_pop_ready;
  logic [FillWidth-1:0] fifo_fill_count;

  assign fifo_push_word = '{
          header: header_next_q,
          last: s_axis_tlast,
          stamp: cycle_stamp,
          data: s_axis_tdata
      };

  hr_fifo #(
      .WIDTH($bits(skid_word_t)),
      .DEPTH(SkidDepth)
  ) u_skid_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data (fifo_push_word),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_word),
      .fill_count(fifo_fill_count)
  );

  // Flush on discard
  // Beats held when a discard starts are counted and dropped at the head, also after the discard
  // ends, because the FIFO has no clear.
  logic [FillWidth-1:0] stale_count_q;
  logic pop_drop;
  logic pop_fire;
  logic pop_take;

  assign pop_drop = discard_q || stale_count_q != '0;
  assign fifo_pop_ready = pop_drop || pipe_enable;
  assign pop_fire = fifo_pop_valid && fifo_pop_ready;
  assign pop_take = pop_fire && !pop_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_count_q <= '0;
    end else if (discard_q) begin
      stale_count_q <= fifo_fill_count - FillWidth'(pop_fire);
    end else if (pop_fire && stale_count_q != '0) begin
      stale_count_q <= stale_count_q - 1'b1;
    end
  end

  // Advance the stage valids
  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  logic valid_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
    end else if (discard_q) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
    end else if (pipe_enable) begin
      valid_s1_q <= pop_take;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
    end
  end

  // Run the payload CRC
  // The CRC runs one beat ahead of stage 1, so while the trailer sits in stage 1 the CRC holds
  // exactly the beats before it.
  logic previous_header_q;
  logic crc_start;
  logic crc_advance;
  logic [CrcWidth-1:0] crc_value;

  assign crc_advance = pop_take && !fifo_pop_word.header;
  assign crc_start   = crc_advance && previous_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_header_q <= 1'b0;
    end else if (pop_take) begin
      previous_header_q <= fifo_pop_word.header;
    end
  end

  hr_crc32_128 u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (pipe_enable),
      .start  (crc_start),
      .advance(crc_advance),
      .data   (fifo_pop_word.data),
      .crc    (crc_value)
  );

  // Carry beats through the stages
  skid_word_t word_s1_q;
  skid_word_t word_s2_q;
  skid_word_t word_s3_q;
  skid_word_t word_s4_q;
  logic crc_match_s2_q;
  logic crc_match_s3_q;
  logic crc_match_s4_q;

  always_ff @(posedge clk) begin
    if (pipe_enable) begin
      word_s1_q      <= fifo_pop_word;
      word_s2_q      <= word_s1_q;
      word_s3_q      <= word_s2_q;
      word_s4_q      <= word_s3_q;
      crc_match_s2_q <= crc_value == word_s1_q.data[CrcWidth-1:0];
      crc_match_s3_q <= crc_match_s2_q;
      crc_match_s4_q <= crc_match_s3_q;
    end
  end

  // Check headers
  logic header_ok_s4;
  logic [ContextWidth-1:0] header_ctx_s4;

  hr_ingress_header #(
      .PORT_INDEX(PORT_INDEX)
  ) u_header (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (pipe_enable),
      .header_data_s1(word_s1_q.data),
      .ctx_info      (ctx_info),
      .status_mask   (status_mask),
      .header_ok_s4  (header_ok_s4),
      .header_ctx_s4 (header_ctx_s4)
  );

  // Extract fields at the decision stage
  logic [FrameNumberWidth-1:0] frame_s4;
  logic [ChirpWidth-1:0] chirp_s4;
  logic [SampleCountWidth-1:0] samples_s4;
  logic [ExpectedWidth-1:0] expected_s4;
  logic frame_still_open_s4;

  assign frame_s4 = word_s4_q.data[47:32];
  assign chirp_s4 = word_s4_q.data[57:48];
  assign samples_s4 = word_s4_q.data[82:72];

  // Recheck the frame at the decision
  // A context reopened while the header was in the check stages must not take the header.
  assign frame_still_open_s4 = ctx_info[header_ctx_s4].open &&
      ctx_info[header_ctx_s4].frame_number == frame_s4 && !ctx_open_pulse[header_ctx_s4];

  // Decide each beat
  logic [NumContexts-1:0][ExpectedWidth-1:0] next_expected_q;
  mode_e mode_q;
  mode_e mode_d;
  logic [SampleCountWidth-1:0] remaining_q;
  logic [SampleCountWidth-1:0] remaining_d;
  logic insert_pending_q;
  logic insert_counted_q;
  logic output_open_q;
  logic output_open_d;
  logic skid_fire;
  logic [ContextWidth-1:0] fragment_ctx_q;
  logic [ChirpWidth-1:0] fragment_chirp_q;
  logic [FrameNumberWidth-1:0] fragment_frame_q;
  logic consume;
  logic emit;
  frag_beat_t emit_beat;
  logic accept_d;
  logic insert_d;
  logic bad_header_d;
  logic late_duplicate_d;
  logic sequence_gap_d;
  logic length_error_d;
  logic crc_error_d;
  logic skid_in_valid;
  logic skid_in_ready;
  logic insert_done;
  logic fragment_stale_q;
  logic [StampWidth-1:0] sent_stamp_q;

  assign expected_s4 = next_expected_q[header_ctx_s4];
  assign consume = valid_s4_q && pipe_enable && !discard_q;

  always_comb begin
    mode_d = mode_q;
    remaining_d = remaining_q;
    emit = 1'b0;
    emit_beat = '{
        stamp: word_s4_q.stamp,
        kind: BeatPayload,
        ctx: fragment_ctx_q,
        chirp: fragment_chirp_q,
        good: 1'b1,
        data: word_s4_q.data
    };
    accept_d = 1'b0;
    insert_d = 1'b0;
    bad_header_d = 1'b0;
    late_duplicate_d = 1'b0;
    sequence_gap_d = 1'b0;
    length_error_d = 1'b0;
    crc_error_d = 1'b0;

    if (insert_pending_q) begin
      // Close a one-beat fragment, or one cut by a discard, with a bad trailer
      // The trailer takes the stamp of the fragment's last beat sent, because stage 4 holds a
      // later beat or stale content by now.
      emit = 1'b1;
      emit_beat.stamp = sent_stamp_q;
      emit_beat.kind = BeatTrailer;
      emit_beat.good = 1'b0;
      emit_beat.data = '0;
    end else if (word_s4_q.header) begin
      mode_d = word_s4_q.last ? ModeIdle : ModeDrop;
      if (!header_ok_s4 || !frame_still_open_s4) begin
        bad_header_d = 1'b1;
      end else if (ExpectedWidth'(chirp_s4) < expected_s4) begin
        late_duplicate_d = 1'b1;
      end else begin
        accept_d        = 1'b1;
        sequence_gap_d  = ExpectedWidth'(chirp_s4) != expected_s4;
        emit            = 1'b1;
        emit_beat.kind  = BeatHeader;
        emit_beat.ctx   = header_ctx_s4;
        emit_beat.chirp = chirp_s4;
        remaining_d     = samples_s4;
        if (word_s4_q.last) begin
          insert_d = 1'b1;
        end else begin
          mode_d = ModeForward;
        end
      end
    end else begin
      unique case (mode_q)
        ModeForward: begin
          emit = 1'b1;
          if (remaining_q != '0 && !word_s4_q.last) begin
            remaining_d = remaining_q - 1'b1;
          end else if (remaining_q != '0) begin
            // Close early at a tlast inside the payload
            emit_beat.kind = BeatTrailer;
            emit_beat.good = 1'b0;
            length_error_d = 1'b1;
            mode_d         = ModeIdle;
          end else if (word_s4_q.last) begin
            emit_beat.kind = BeatTrailer;
            emit_beat.good = crc_match_s4_q;
            crc_error_d    = !crc_match_s4_q;
            mode_d         = ModeIdle;
          end else begin
            // Close at the trailer position and drop the rest up to tlast
            emit_beat.kind = BeatTrailer;
            emit_beat.good = 1'b0;
            length_error_d = 1'b1;
            mode_d         = ModeDrop;
          end
        end
        ModeDrop: begin
          if (word_s4_q.last) begin
            mode_d = ModeIdle;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign skid_in_valid = insert_pending_q || (!discard_q && valid_s4_q && emit);
  assign skid_fire = skid_in_valid && skid_in_ready;
  assign insert_done = insert_pending_q && skid_in_ready && insert_counted_q && !discard_q;
  assign pipe_enable = skid_in_ready && !insert_pending_q;

  // Follow the fragment seen by the aligner
  always_comb begin
    output_open_d = output_open_q;
    if (skid_fire && emit_beat.kind == BeatHeader) begin
      output_open_d = 1'b1;
    end else if (skid_fire && emit_beat.kind == BeatTrailer) begin
      output_open_d = 1'b0;
    end
  end

  // Update the fragment state
  // A discard that cuts a forwarded fragment closes it with a bad trailer, so the aligner always
  // sees a trailer after a header. That closing trailer is not counted as a length error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q           <= ModeIdle;
      remaining_q      <= '0;
      insert_pending_q <= 1'b0;
      insert_counted_q <= 1'b0;
      output_open_q    <= 1'b0;
    end else begin
      output_open_q <= output_open_d;
      if (discard_q) begin
        mode_q           <= ModeIdle;
        insert_pending_q <= output_open_d;
        insert_counted_q <= 1'b0;
      end else begin
        if (consume) begin
          mode_q      <= mode_d;
          remaining_q <= remaining_d;
        end
        if (consume && insert_d) begin
          insert_pending_q <= 1'b1;
          insert_counted_q <= 1'b1;
        end else if (insert_pending_q && skid_in_ready) begin
          insert_pending_q <= 1'b0;
        end
      end
    end
  end

  // Remember the accepted fragment
  always_ff @(posedge clk) begin
    if (consume && accept_d) begin
      fragment_ctx_q   <= header_ctx_s4;
      fragment_chirp_q <= chirp_s4;
      fragment_frame_q <= frame_s4;
    end
  end

  // Keep the stamp of the last beat sent
  always_ff @(posedge clk) begin
    if (consume && emit) begin
      sent_stamp_q <= word_s4_q.stamp;
    end
  end

  // Mark the fragment stale once its context reopens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fragment_stale_q <= 1'b0;
    end else if (consume && accept_d) begin
      fragment_stale_q <= 1'b0;
    end else if (ctx_open_pulse[fragment_ctx_q]) begin
      fragment_stale_q <= 1'b1;
    end
  end

  // Track the next expected chirp of each context
  // An open pulse wins over an update in the same cycle, because it starts a new frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_expected_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx]) begin
          next_expected_q[ctx] <= '0;
        end else if (consume && accept_d && header_ctx_s4 == ContextWidth'(ctx)) begin
          next_expected_q[ctx] <= ExpectedWidth'(chirp_s4) + 1'b1;
        end
      end
    end
  end

  // Register counter pulses and log fields
  logic any_event_d;
  logic header_event;
  logic event_charged_d;
  logic [ContextWidth-1:0] event_ctx_d;
  logic [FrameNumberWidth-1:0] log_frame_number;
  logic [ChirpWidth-1:0] log_chirp;
  logic [StampWidth-1:0] log_stamp_q;

  // Charge header events to the context the header names, fragment events to the fragment's
  assign header_event = !insert_pending_q && word_s4_q.header;
  assign event_ctx_d = header_event ? header_ctx_s4 : fragment_ctx_q;
  assign event_charged_d = header_event ? frame_still_open_s4 :
      ctx_info[fragment_ctx_q].open && !fragment_stale_q;

  assign any_event_d = insert_done ||
      (consume && (bad_header_d || late_duplicate_d || sequence_gap_d || length_error_d ||
                   crc_error_d));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_header_pulse     <= 1'b0;
      late_duplicate_pulse <= 1'b0;
      sequence_gap_pulse   <= 1'b0;
      length_error_pulse   <= 1'b0;
      crc_error_pulse      <= 1'b0;
      log_frame_number     <= '0;
      log_chirp            <= '0;
      event_charged        <= 1'b0;
      event_ctx            <= '0;
    end else begin
      bad_header_pulse     <= consume && bad_header_d;
      late_duplicate_pulse <= consume && late_duplicate_d;
      sequence_gap_pulse   <= consume && sequence_gap_d;
      length_error_pulse   <= (consume && length_error_d) || insert_done;
      crc_error_pulse      <= consume && crc_error_d;
      event_charged        <= any_event_d && event_charged_d;
      if (any_event_d) begin
        event_ctx <= event_ctx_d;
      end
      if (any_event_d) begin
        if (!insert_pending_q && word_s4_q.header) begin
          log_frame_number <= frame_s4;
          log_chirp        <= chirp_s4;
        end else begin
          log_frame_number <= fragment_frame_q;
          log_chirp        <= fragment_chirp_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (any_event_d) begin
      log_stamp_q <= word_s4_q.stamp;
    end
  end

  // Write the CRC-error log
  crc_entry_t [LogEntries-1:0] crc_log_q;
  logic [LogEntryWidth-1:0] crc_pointer_q;
  logic crc_wrapped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_log_q     <= '0;
      crc_pointer_q <= '0;
      crc_wrapped_q <= 1'b0;
    end else if (crc_error_pulse) begin
      crc_log_q[crc_pointer_q] <= '{
          chirp: log_chirp,
          frame_number: log_frame_number,
          stamp: log_stamp_q
      };
      crc_pointer_q <= crc_pointer_q + 1'b1;
      if (crc_pointer_q == LogEntryWidth'(LogEntries - 1)) begin
        crc_wrapped_q <= 1'b1;
      end
    end
  end

  // Read one log word, the entry's first word at even indices
  crc_entry_t crc_read_entry;

  assign crc_read_entry = crc_log_q[log_read_index[LogIndexWidth-1:1]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_log_read_data <= '0;
    end else if (log_read_index[0]) begin
      crc_log_read_data <= crc_read_entry.stamp;
    end else begin
      crc_log_read_data <= ApbDataWidth'({crc_read_entry.chirp, crc_read_entry.frame_number});
    end
  end

  assign crc_log_pointer = {crc_wrapped_q, crc_pointer_q};

  // Keep the skid FIFO high-water mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_high_water <= '0;
    end else if (fifo_fill_count > skid_high_water) begin
      skid_high_water <= fifo_fill_count;
    end
  end

  // Bound the stamps of beats not yet taken by the aligner
  // Beats leave in stamp order, so the first valid stage from the output back holds the oldest. A
  // RAM FIFO can hold beats before its head is shown, and then the previous bound still holds.
  logic [StampWidth-1:0] oldest_stamp_d;

  always_comb begin
    if (frag_valid) begin
      oldest_stamp_d = frag_beat.stamp;
    end else if (insert_pending_q) begin
      oldest_stamp_d = sent_stamp_q;
    end else if (valid_s4_q) begin
      oldest_stamp_d = word_s4_q.stamp;
    end else if (valid_s3_q) begin
      oldest_stamp_d = word_s3_q.stamp;
    end else if (valid_s2_q) begin
      oldest_stamp_d = word_s2_q.stamp;
    end else if (valid_s1_q) begin
      oldest_stamp_d = word_s1_q.stamp;
    end else if (fifo_pop_valid) begin
      oldest_stamp_d = fifo_pop_word.stamp;
    end else if (fifo_fill_count != '0) begin
      oldest_stamp_d = oldest_stamp_q;
    end else begin
      oldest_stamp_d = cycle_stamp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_stamp_q <= '0;
    end else begin
      oldest_stamp_q <= oldest_stamp_d;
    end
  end

  // Register the output
  hr_skid #(
      .WIDTH($bits(frag_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (emit_beat),
      .out_valid(frag_valid),
      .out_ready(frag_ready),
      .out_data (frag_beat)
  );

endmodule
