// Ingress checker assertions

module hr_ingress_chk
  import hr_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 64,
    parameter int unsigned FILL_WIDTH = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axis_tready,
    input logic                        discard,
    input logic                        frag_valid,
    input logic                        frag_ready,
    input frag_beat_t                  frag_beat,
    input logic                        bad_header_pulse,
    input logic                        late_duplicate_pulse,
    input logic                        sequence_gap_pulse,
    input logic                        length_error_pulse,
    input logic                        crc_error_pulse,
    input logic                        fifo_push_valid,
    input logic                        fifo_push_ready,
    input logic                        fifo_pop_valid,
    input logic                        fifo_pop_ready,
    input logic       [FILL_WIDTH-1:0] fifo_fill_count,
    input logic       [FILL_WIDTH-1:0] stale_count_q,
    input logic                        skid_in_valid,
    input logic                        skid_in_ready,
    input logic                        insert_pending_q,
    input logic                        output_open_q,
    input logic                        pipe_enable,
    input logic                        event_charged,
    input logic       [           3:0] crc_log_pointer,
    input logic       [FILL_WIDTH-1:0] skid_high_water,
    input logic       [StampWidth-1:0] cycle_stamp
);

  localparam int unsigned SampleCountWidth = 11;

  // Track the forwarded fragment
  logic                        inside_q;
  logic [SampleCountWidth-1:0] payload_limit_q;
  logic [SampleCountWidth-1:0] payload_count_q;
  logic [    ContextWidth-1:0] ctx_q;
  logic [      ChirpWidth-1:0] chirp_q;
  logic                        frag_fire;

  assign frag_fire = frag_valid && frag_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q        <= 1'b0;
      payload_limit_q <= '0;
      payload_count_q <= '0;
      ctx_q           <= '0;
      chirp_q         <= '0;
    end else if (frag_fire) begin
      unique case (frag_beat.kind)
        BeatHeader: begin
          inside_q        <= 1'b1;
          payload_limit_q <= frag_beat.data[82:72];
          payload_count_q <= '0;
          ctx_q           <= frag_beat.ctx;
          chirp_q         <= frag_beat.chirp;
        end
        BeatPayload: begin
          payload_count_q <= payload_count_q + 1'b1;
        end
        default: begin
          inside_q <= 1'b0;
        end
      endcase
    end
  end

  // Tie ready to the FIFO alone
  a_tready_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !discard |-> s_axis_tready == (fifo_fill_count != FILL_WIDTH'(SKID_DEPTH)))
  else $error("tready does not follow the FIFO fill");

  a_tready_discard :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && discard |-> s_axis_tready)
  else $error("tready low while discarding");

  // Bound the FIFO
  a_fifo_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill_count <= FILL_WIDTH'(SKID_DEPTH))
  else $error("FIFO fill above depth");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_fill_count == FILL_WIDTH'(SKID_DEPTH) |-> !fifo_push_ready)
  else $error("FIFO ready while full");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop_valid |-> fifo_fill_count != '0)
  else $error("FIFO pop valid while empty");

  a_fifo_fill_step :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill_count == $past(
      fifo_fill_count
  ) + FILL_WIDTH'($past(
      fifo_push_valid && fifo_push_ready
  )) - FILL_WIDTH'($past(
      fifo_pop_valid && fifo_pop_ready
  )))
  else $error("FIFO fill does not match the handshakes");

  a_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stale_count_q <= fifo_fill_count)
  else $error("more stale beats than held beats");

  a_no_push_discard :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !fifo_push_valid)
  else $error("push while discarding");

  // Check the output beats
  a_output_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid |-> frag_beat.kind inside {BeatHeader, BeatPayload, BeatTrailer})
  else $error("unknown beat kind");

  // Check the fragment grammar
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && !inside_q |-> frag_beat.kind == BeatHeader)
  else $error("beat outside a fragment");

  a_no_nested_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && inside_q |-> frag_beat.kind != BeatHeader)
  else $error("header inside a fragment");

  a_fragment_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && inside_q |-> frag_beat.ctx == ctx_q && frag_beat.chirp == chirp_q)
  else $error("context or chirp changed inside a fragment");

  a_payload_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && inside_q && frag_beat.kind == BeatPayload
      |-> payload_count_q < payload_limit_q)
  else $error("more payload beats than the header sample count");

  a_good_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && frag_beat.kind == BeatTrailer && frag_beat.good
      |-> payload_count_q == payload_limit_q)
  else $error("good trailer after a short payload");

  a_good_only_marks_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && frag_beat.kind != BeatTrailer |-> frag_beat.good)
  else $error("good low on a header or payload beat");

  // Check the inserted trailers
  a_insert_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) insert_pending_q |-> !pipe_enable)
  else $error("pipeline moved during an inserted trailer");

  a_insert_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_pending_q && skid_in_ready |=> !insert_pending_q)
  else $error("inserted trailer sent twice");

  a_skid_quiet_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard && !insert_pending_q |-> !skid_in_valid)
  else $error("beat sent to the output while discarding");

  a_close_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      discard
  ) |-> insert_pending_q == output_open_q)
  else $error("fragment cut by a discard left open");

  // Check the event pulses
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        bad_header_pulse,
        late_duplicate_pulse,
        sequence_gap_pulse,
        length_error_pulse,
        crc_error_pulse
      }
  ))
  else $error("two events in one cycle");

  a_quiet_discard :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      discard
  ) |-> !(bad_header_pulse || late_duplicate_pulse || sequence_gap_pulse || length_error_pulse ||
          crc_error_pulse))
  else $error("event counted while discarding");

  a_charge_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) event_charged |-> (bad_header_pulse ||
      late_duplicate_pulse || sequence_gap_pulse || length_error_pulse || crc_error_pulse))
  else $error("event charged to a frame without an event pulse");

  // Check the CRC-error log pointer and the high-water mark
  a_crc_pointer_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> crc_log_pointer[2:0] == $past(
      crc_log_pointer[2:0]
  ) + 3'($past(
      crc_error_pulse
  )))
  else $error("CRC-error log pointer moved without a CRC error");

  a_crc_wrap_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      crc_log_pointer[3]
  ) |-> crc_log_pointer[3])
  else $error("CRC-error log wrap flag cleared");

  a_high_water :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> skid_high_water >= $past(
      skid_high_water
  ) && skid_high_water >= $past(
      fifo_fill_count
  ))
  else $error("skid high-water mark below an earlier fill");

  a_header_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_valid && frag_beat.kind == BeatHeader |-> frag_beat.stamp != cycle_stamp)
  else $error("header stamp equals the current cycle, it cannot have been accepted yet");

endmodule
