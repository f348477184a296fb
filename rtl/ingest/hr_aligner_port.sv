// Chirp aligner fragment port

module hr_aligner_port
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned RANGE_LEN_MAX = hr_pkg::RangeLenMax,
    localparam int unsigned WordsPerRx    = RANGE_LEN_MAX / WordSamples,
    localparam int unsigned WordWidth     = $clog2(WordsPerRx),
    localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + WordWidth
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Fragment beats from the ingress checker
    input  logic                        frag_valid,
    output logic                        frag_ready,
    input  frag_beat_t                  frag_beat,
    input  logic       [StampWidth-1:0] frag_oldest_stamp,

    // Header request and decision
    output logic                    port_builder_request_q,
    output logic [ContextWidth-1:0] port_builder_ctx_q,
    output logic [  ChirpWidth-1:0] port_builder_chirp_q,
    output logic [  StampWidth-1:0] port_builder_stamp_q,
    input  logic                    builder_port_grant,
    input  logic                    builder_port_accept,
    input  logic [   SlotWidth-1:0] builder_port_slot,
    input  logic [Log2LenWidth-1:0] builder_port_log2_samples,

    // Fragment end
    output logic                  port_builder_end_q,
    output logic [ SlotWidth-1:0] port_builder_end_slot_q,
    output logic                  port_builder_end_good_q,
    output logic [StampWidth-1:0] port_builder_end_stamp_q,

    // Trailer taken whose end report has not yet reached the builder
    output logic                 port_builder_ending,
    output logic [SlotWidth-1:0] port_builder_ending_slot,

    // Oldest stamp not yet resolved at the builder
    output logic [StampWidth-1:0] port_builder_oldest_q,

    // Chirp close broadcast
    input logic                 builder_close,
    input logic [SlotWidth-1:0] builder_close_slot,

    // Ring writes, never refused
    output logic                     port_bank_write,
    output logic [BankAddrWidth-1:0] port_bank_address,
    output logic [RingWordWidth-1:0] port_bank_data,

    // Chirp means of this MMIC per slot and RX
    output iq16_t [RingSlots-1:0][RxPerMmic-1:0] port_lane_mean_q
);

  localparam int unsigned CountWidth = $clog2(RANGE_LEN_MAX) + 1;
  localparam int unsigned SumWidth = SampleWidth + $clog2(RangeLenMax);
  localparam int unsigned PositionWidth = $clog2(WordSamples);
  localparam int unsigned HoldCountWidth = $clog2(RxPerMmic + 1);

  typedef enum logic [1:0] {
    ModeIdle     = 2'd0,
    ModeDeciding = 2'd1,
    ModeWrite    = 2'd2,
    ModeDrop     = 2'd3
  } mode_e;

  typedef logic signed [SumWidth-1:0] sum_t;

  // Fragment state
  mode_e                                             mode_q;
  mode_e                                             mode_d;
  logic                                              mode_enable;
  logic      [     SlotWidth-1:0]                    frag_slot_q;
  logic      [  Log2LenWidth-1:0]                    frag_log2_samples_q;
  logic      [    CountWidth-1:0]                    beat_count_q;

  // Word assembly and ring writes
  logic                                              collect_full_q;
  logic      [     WordWidth-1:0]                    collect_word_q;
  logic      [     RxPerMmic-1:0][RingWordWidth-1:0] collect_q;
  logic      [     RxPerMmic-1:0][RingWordWidth-1:0] hold_q;
  logic      [HoldCountWidth-1:0]                    hold_count_q;
  rx_index_t                                         hold_rx_q;
  logic      [     SlotWidth-1:0]                    hold_slot_q;
  logic      [     WordWidth-1:0]                    hold_word_q;

  // Chirp sums and means
  sum_t      [     RxPerMmic-1:0]                    sum_i_q;
  sum_t      [     RxPerMmic-1:0]                    sum_q_q;
  sum_t      [     RxPerMmic-1:0]                    final_i_q;
  sum_t      [     RxPerMmic-1:0]                    final_q_q;
  logic                                              mean_busy_q;
  logic                                              mean_good_q;
  rx_index_t                                         mean_rx_q;
  logic      [     SlotWidth-1:0]                    mean_slot_q;
  logic      [  Log2LenWidth-1:0]                    mean_shift_q;
  logic      [    StampWidth-1:0]                    mean_stamp_q;
  logic                                              mean_write_q;
  rx_index_t                                         mean_write_rx_q;
  iq16_t                                             mean_value_q;
  iq16_t                                             mean_rounded;
  logic                                              mean_last_q;
  logic                                              mean_idle;
  logic                                              mean_cancel;

  // Beat decode
  logic                                              beat_fire;
  logic                                              beat_header;
  logic                                              beat_payload;
  logic                                              beat_trailer;
  logic                                              close_hit;
  logic                                              move_ready;
  logic                                              move_now;
  logic                                              header_ready;
  logic                                              payload_ready;
  logic                                              trailer_ready;
  logic                                              collect_enable;
  logic                                              trailer_taken;
  logic                                              trailer_end;
  logic                                              trailer_good;
  logic                                              excess_q;
  logic                                              active_q;
  logic      [ PositionWidth-1:0]                    position;
  logic      [    CountWidth-1:0]                    samples;

  assign beat_header = frag_beat.kind == BeatHeader;
  assign beat_payload = frag_beat.kind == BeatPayload;
  assign beat_trailer = frag_beat.kind == BeatTrailer;
  assign position = beat_count_q[PositionWidth-1:0];
  assign samples = CountWidth'(1) << frag_log2_samples_q;

  // Stop writing once the builder closes this fragment's chirp
  // The slot register still names the previous fragment's chirp until a decision arrives, so a
  // close is matched only in write mode.
  assign close_hit = mode_q == ModeWrite && builder_close && builder_close_slot == frag_slot_q;
  assign move_ready = collect_full_q && mode_q == ModeWrite && hold_count_q == '0;
  assign move_now = move_ready && !close_hit;

  // Accept a beat only when its step can complete
  // Readiness ignores the close broadcast to keep the builder's close decision off the input
  // handshake. A beat taken in the cycle of a close lands in a word that is never written.
  assign header_ready = mode_q != ModeDeciding && (!collect_full_q || mode_q == ModeDrop);
  assign payload_ready = (mode_q == ModeIdle || mode_q == ModeDrop) ? 1'b1 : !collect_full_q || move_ready;
  always_comb begin
    trailer_ready = 1'b1;
    if (mode_q == ModeDeciding) begin
      trailer_ready = 1'b0;
    end else if (mode_q == ModeWrite) begin
      trailer_ready = (!collect_full_q || move_ready) && mean_idle;
    end
  end

  // Take no beat before the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_comb begin
    frag_ready = 1'b0;
    if (!active_q) begin
      frag_ready = 1'b0;
    end else if (discard) begin
      frag_ready = 1'b1;
    end else if (beat_header) begin
      frag_ready = header_ready;
    end else if (beat_payload) begin
      frag_ready = payload_ready;
    end else begin
      frag_ready = trailer_ready;
    end
  end

  assign beat_fire = frag_valid && frag_ready && !discard;
  assign collect_enable = beat_fire && beat_payload && (mode_q == ModeDeciding || mode_q == ModeWrite) &&
      beat_count_q < CountWidth'(RANGE_LEN_MAX);
  assign trailer_taken = beat_fire && beat_trailer && mode_q == ModeWrite;
  assign trailer_end = trailer_taken && !close_hit;
  assign trailer_good = frag_beat.good && beat_count_q == samples && !excess_q;

  // Step the fragment mode
  always_comb begin
    mode_d = mode_q;
    if (beat_fire && beat_header) begin
      mode_d = ModeDeciding;
    end else if (beat_fire && beat_trailer) begin
      mode_d = ModeIdle;
    end else if (mode_q == ModeDeciding && builder_port_grant) begin
      mode_d = builder_port_accept ? ModeWrite : ModeDrop;
    end else if (mode_q == ModeWrite && close_hit) begin
      mode_d = ModeDrop;
    end
  end

  assign mode_enable = discard || mode_d != mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= ModeIdle;
    end else if (mode_enable) begin
      mode_q <= discard ? ModeIdle : mode_d;
    end
  end

  // Take the decision of the builder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_slot_q         <= '0;
      frag_log2_samples_q <= '0;
    end else if (mode_q == ModeDeciding && builder_port_grant && builder_port_accept) begin
      frag_slot_q         <= builder_port_slot;
      frag_log2_samples_q <= builder_port_log2_samples;
    end
  end

  // Request a decision for each header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_builder_request_q <= 1'b0;
    end else begin
      port_builder_request_q <= beat_fire && beat_header;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && beat_header) begin
      port_builder_ctx_q   <= frag_beat.ctx;
      port_builder_chirp_q <= frag_beat.chirp;
      port_builder_stamp_q <= frag_beat.stamp;
    end
  end

  // Count payload beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (beat_fire && beat_header) begin
      beat_count_q <= '0;
    end else if (collect_enable) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  // Flag payload beyond the ring row, which can never be a good fragment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_q <= 1'b0;
    end else if (beat_fire && beat_header) begin
      excess_q <= 1'b0;
    end else if (beat_fire && beat_payload && beat_count_q == CountWidth'(RANGE_LEN_MAX)) begin
      excess_q <= 1'b1;
    end
  end

  // Gather eight samples of every RX into one ring word each
  always_ff @(posedge clk) begin
    if (collect_enable) begin
      for (int rx = 0; rx < RxPerMmic; rx++) begin
        collect_q[rx][position*SampleBits+:SampleBits] <= frag_beat.data[rx*SampleBits+:SampleBits];
      end
    end
    if (collect_enable && position == PositionWidth'(WordSamples - 1)) begin
      collect_word_q <= beat_count_q[PositionWidth+:WordWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_full_q <= 1'b0;
    end else if (discard || (beat_fire && beat_header)) begin
      collect_full_q <= 1'b0;
    end else if (collect_enable && position == PositionWidth'(WordSamples - 1)) begin
      collect_full_q <= 1'b1;
    end else if (move_now || (collect_full_q && (mode_q == ModeDrop || close_hit))) begin
      collect_full_q <= 1'b0;
    end
  end

  // Write the four RX words of a group on consecutive cycles
  // The words load without regard to a close, which only stops the writes.
  always_ff @(posedge clk) begin
    if (move_ready) begin
      hold_q      <= collect_q;
      hold_slot_q <= frag_slot_q;
      hold_word_q <= collect_word_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
      hold_rx_q    <= '0;
    end else if (discard) begin
      hold_count_q <= '0;
      hold_rx_q    <= '0;
    end else if (move_now) begin
      hold_count_q <= HoldCountWidth'(RxPerMmic);
      hold_rx_q    <= '0;
    end else if (builder_close && builder_close_slot == hold_slot_q) begin
      hold_count_q <= '0;
      hold_rx_q    <= '0;
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 1'b1;
      hold_rx_q    <= hold_rx_q + 1'b1;
    end
  end

  assign port_bank_write   = hold_count_q != '0;
  assign port_bank_address = {hold_slot_q, hold_rx_q, hold_word_q};
  assign port_bank_data    = hold_q[hold_rx_q];

  // Add up I and Q of every RX
  always_ff @(posedge clk) begin
    if (beat_fire && beat_header) begin
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else if (collect_enable) begin
      for (int rx = 0; rx < RxPerMmic; rx++) begin
        sum_i_q[rx] <= sum_i_q[rx] + SumWidth'(signed'(frag_beat.data[rx*SampleBits+:SampleWidth]));
        sum_q_q[rx] <= sum_q_q[rx] +
            SumWidth'(signed'(frag_beat.data[rx*SampleBits+SampleWidth+:SampleWidth]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trailer_taken) begin
      final_i_q    <= sum_i_q;
      final_q_q    <= sum_q_q;
      mean_slot_q  <= frag_slot_q;
      mean_shift_q <= frag_log2_samples_q;
      mean_stamp_q <= frag_beat.stamp;
    end
  end

  // Round one RX mean per cycle after the trailer
  hr_round_sat #(
      .IN_WIDTH   (SumWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(Log2LenWidth)
  ) u_round_i (
      .value_in (final_i_q[mean_rx_q]),
      .shift    (mean_shift_q),
      .value_out(mean_rounded.i),
      /* verilator lint_off PINCONNECTEMPTY */
      // A mean of samples always fits the sample width, so the flag is never raised.
      .saturated()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hr_round_sat #(
      .IN_WIDTH   (SumWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(Log2LenWidth)
  ) u_round_q (
      .value_in (final_q_q[mean_rx_q]),
      .shift    (mean_shift_q),
      .value_out(mean_rounded.q),
      /* verilator lint_off PINCONNECTEMPTY */
      // A mean of samples always fits the sample width, so the flag is never raised.
      .saturated()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Drop the mean and end report of a chirp closed meanwhile
  assign mean_idle   = !mean_busy_q && !mean_write_q && !mean_last_q;
  assign mean_cancel = discard || (builder_close && builder_close_slot == mean_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_busy_q     <= 1'b0;
      mean_good_q     <= 1'b0;
      mean_rx_q       <= '0;
      mean_write_q    <= 1'b0;
      mean_write_rx_q <= '0;
      mean_last_q     <= 1'b0;
    end else if (trailer_end) begin
      mean_busy_q  <= 1'b1;
      mean_good_q  <= trailer_good;
      mean_rx_q    <= '0;
      mean_write_q <= 1'b0;
      mean_last_q  <= 1'b0;
    end else if (mean_cancel) begin
      mean_busy_q  <= 1'b0;
      mean_write_q <= 1'b0;
      mean_last_q  <= 1'b0;
    end else begin
      if (mean_busy_q) begin
        mean_rx_q <= mean_rx_q + 1'b1;
        if (mean_rx_q == RxIndexWidth'(RxPerMmic - 1)) begin
          mean_busy_q <= 1'b0;
        end
      end
      mean_write_q    <= mean_busy_q && mean_good_q;
      mean_write_rx_q <= mean_rx_q;
      mean_last_q     <= mean_busy_q && mean_rx_q == RxIndexWidth'(RxPerMmic - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (mean_busy_q) begin
      mean_value_q <= mean_rounded;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_write_q && !mean_cancel) begin
      port_lane_mean_q[mean_slot_q][mean_write_rx_q] <= mean_value_q;
    end
  end

  // Report the end once the words and means are stored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_builder_end_q      <= 1'b0;
      port_builder_end_slot_q <= '0;
      port_builder_end_good_q <= 1'b0;
    end else begin
      port_builder_end_q <= mean_last_q && !mean_cancel;
      if (mean_last_q) begin
        port_builder_end_slot_q <= mean_slot_q;
        port_builder_end_good_q <= mean_good_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mean_last_q) begin
      port_builder_end_stamp_q <= mean_stamp_q;
    end
  end

  // Flag a trailer still on its way to the builder
  // The builder holds a close that no stamp decides until this clears, so a fragment that ended
  // before such a close is kept.
  assign port_builder_ending      = !mean_idle || port_builder_end_q;
  assign port_builder_ending_slot = mean_slot_q;

  // Bound the stamps the builder has not yet seen
  // A trailer counts until its end report has reached the builder, and a header until its
  // decision. Both are older than anything still in the ingress, so no compare is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_builder_oldest_q <= '0;
    end else if (!mean_idle || port_builder_end_q) begin
      port_builder_oldest_q <= mean_stamp_q;
    end else if (mode_q == ModeDeciding) begin
      port_builder_oldest_q <= port_builder_stamp_q;
    end else begin
      port_builder_oldest_q <= frag_oldest_stamp;
    end
  end

endmodule
