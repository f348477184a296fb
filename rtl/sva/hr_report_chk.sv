// Report writer checker

module hr_report_chk
  import hr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic                       abort_active,
    input logic                       busy,
    input logic    [AxiAddrWidth-1:5] list_beat,
    input logic    [AxiAddrWidth-6:0] stats_beat,
    input logic    [            12:0] tail_beats,
    input logic                       record_ready,
    input logic                       other_writes_done,
    input logic                       report_tag_readable,
    input logic                       report_tag_answered,
    input logic                       tag_close_valid,
    input logic                       header_request,
    input logic                       source_waiting,
    input logic                       wr_cmd_valid,
    input logic                       wr_cmd_ready,
    input wr_cmd_t                    wr_cmd,
    input logic                       wr_beat_valid,
    input logic                       wr_beat_ready,
    input logic                       wr_beat_last,
    input logic                       phase_response,
    input logic                       phase_done,
    input logic                       header_wait,
    input logic                       frame_done
);

  localparam int unsigned PointerWidth = $clog2(QUEUE_DEPTH);
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 5;
  localparam int unsigned HeaderBeats = 2;

  logic                     cmd_fire;
  logic                     beat_fire;
  logic                     burst_end;
  logic                     match;
  logic [  AxiLenWidth-1:0] length_q              [QUEUE_DEPTH];
  logic [  AxiLenWidth-1:0] sent_q                [QUEUE_DEPTH];
  logic [ PointerWidth-1:0] length_write_q;
  logic [ PointerWidth-1:0] sent_write_q;
  logic [ PointerWidth-1:0] read_pointer_q;
  logic [   PointerWidth:0] lengths_q;
  logic [   PointerWidth:0] sents_q;
  logic [  AxiLenWidth-1:0] beat_count_q;
  logic                     closed_q;
  logic                     header_q;
  logic                     header_sent_q;
  logic [              1:0] header_beats_q;
  logic [              1:0] header_beats_next;
  logic                     header_last_command;
  logic                     header_commanded;
  logic [              1:0] header_last_history_q;
  logic [              1:0] abort_history_q;
  logic                     header_counted_q;
  logic [BeatAddrWidth-1:0] cmd_beat;
  logic [BeatAddrWidth-1:0] region_end;

  assign cmd_fire   = wr_cmd_valid && wr_cmd_ready;
  assign beat_fire  = wr_beat_valid && wr_beat_ready;
  assign burst_end  = beat_fire && wr_beat_last;
  assign match      = lengths_q != '0 && sents_q != '0;
  assign cmd_beat   = wr_cmd.address[AxiAddrWidth-1:5];
  assign region_end = stats_beat + BeatAddrWidth'(tail_beats);

  // Pair command lengths with the beat counts of finished bursts, in order
  // A requester may finish a burst before its command is taken, so either side can lead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_write_q <= '0;
      sent_write_q   <= '0;
      read_pointer_q <= '0;
      lengths_q      <= '0;
      sents_q        <= '0;
      beat_count_q   <= '0;
    end else begin
      if (cmd_fire) begin
        length_q[length_write_q] <= wr_cmd.beats_minus_one;
        length_write_q           <= length_write_q + 1'b1;
      end
      if (burst_end) begin
        sent_q[sent_write_q] <= beat_count_q;
        sent_write_q         <= sent_write_q + 1'b1;
        beat_count_q         <= '0;
      end else if (beat_fire) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      if (match) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      lengths_q <= lengths_q + (PointerWidth + 1)'(cmd_fire) - (PointerWidth + 1)'(match);
      sents_q   <= sents_q + (PointerWidth + 1)'(burst_end) - (PointerWidth + 1)'(match);
    end
  end

  // Track the tag close and the header of the frame
  // An abort clears them once the writer has left its wait for the header's response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q      <= 1'b0;
      header_q      <= 1'b0;
      header_sent_q <= 1'b0;
    end else if (start || (abort_active && !phase_response && !phase_done)) begin
      closed_q      <= 1'b0;
      header_q      <= 1'b0;
      header_sent_q <= 1'b0;
    end else begin
      if (tag_close_valid) begin
        closed_q <= 1'b1;
      end
      if (header_request) begin
        header_q <= 1'b1;
      end
      if (cmd_fire && header_q) begin
        header_sent_q <= 1'b1;
      end
    end
  end

  // Note the whole header commanded, then its count on the tag
  // The header splits into two one-beat bursts at the end of a 4 KB page, and the first may be
  // answered before the second is counted, so the tag can read readable for a cycle in between.
  // Only a reading after the last command marks the header counted. Both clear with the header
  // flags above and once the writer has reached its done phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_beats_q   <= '0;
      header_counted_q <= 1'b0;
    end else if (start || (abort_active && !phase_response && !phase_done) || phase_done) begin
      header_beats_q   <= '0;
      header_counted_q <= 1'b0;
    end else begin
      if (cmd_fire && header_q) begin
        header_beats_q <= header_beats_next;
      end
      if (header_commanded && !report_tag_readable) begin
        header_counted_q <= 1'b1;
      end
    end
  end

  // Delay the header's last command and the abort by two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_last_history_q <= '0;
      abort_history_q       <= '0;
    end else begin
      header_last_history_q <= {header_last_history_q[0], header_last_command};
      abort_history_q       <= {abort_history_q[0], abort_active};
    end
  end

  assign header_beats_next = header_beats_q + 2'(wr_cmd.beats_minus_one) + 2'd1;
  assign header_last_command = cmd_fire && header_q && header_beats_next == 2'(HeaderBeats);
  assign header_commanded = header_beats_q == 2'(HeaderBeats);

  // Issue no command during an abort except that of a burst whose beats have begun
  a_abort_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_active && wr_cmd_valid |-> sents_q > lengths_q || beat_count_q != '0);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active && $past(
      abort_active
  ) && !$past(
      header_wait
  ) && lengths_q == sents_q && beat_count_q == '0 |-> !busy);

  // Keep waiting through an abort only for a header the port has taken whole
  a_abort_header_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_active && header_wait |-> header_sent_q && lengths_q == sents_q && beat_count_q == '0);

  // Finish a frame in an abort exactly when its header's response came back before the abort
  a_abort_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active && frame_done |-> $past(
      phase_done && report_tag_answered
  ));

  a_abort_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active && $past(
      abort_active && phase_done && report_tag_answered
  ) |-> frame_done);

  // See the header counted before its response raises the readable bit
  // Once the header is counted, the readable bit may rise again only in the done phase, which the
  // writer reaches by seeing the count. If the count and the response both land before the writer
  // looks, it waits in its response phase for good, or drops a finished frame in an abort.
  a_header_counted_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_counted_q && report_tag_readable |-> phase_done);

  // See the port count the header's last command two cycles after taking it, outside aborts
  // A count and a response in one cycle would leave the tag readable throughout, which only this
  // shows. The port may drop a buffered burst in an abort, so the three cycles carry no abort.
  a_header_count_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_last_history_q[1] && !abort_active && abort_history_q == '0 |-> !report_tag_readable);

  // Command no more header beats than the header holds
  a_header_beats :
  assert property (@(posedge clk) disable iff (!rst_n) header_beats_q <= 2'(HeaderBeats));

  // Start only when idle and take records only while busy
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_record_idle :
  assert property (@(posedge clk) disable iff (!rst_n) record_ready |-> busy);

  // Keep bursts whole, at most 64 beats and inside one 4 KB page
  a_cmd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_valid |-> wr_cmd.address[4:0] == '0);

  a_cmd_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cmd_valid |-> wr_cmd.beats_minus_one < AxiLenWidth'(MaxBurstBeats));

  a_cmd_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cmd_valid |-> {1'b0, wr_cmd.address[11:5]} + wr_cmd.beats_minus_one < 8'd128);

  a_cmd_tag :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_valid |-> wr_cmd.tag == TagReport);

  // Write only inside the list region
  a_cmd_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cmd_valid |-> cmd_beat >= list_beat &&
      cmd_beat + BeatAddrWidth'(wr_cmd.beats_minus_one) < region_end);

  // Send exactly the beats of each command
  a_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    match |-> sent_q[read_pointer_q] == length_q[read_pointer_q]);

  a_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire |-> beat_count_q < AxiLenWidth'(MaxBurstBeats));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    lengths_q < (PointerWidth + 1)'(QUEUE_DEPTH) && sents_q < (PointerWidth + 1)'(QUEUE_DEPTH));

  // Write the header last, after the tag close and every other response
  a_header_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_request |-> closed_q && report_tag_readable && other_writes_done && source_waiting);

  a_header_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && header_q |-> cmd_beat < list_beat + BeatAddrWidth'(2));

  a_body_before_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_fire && !header_q |-> cmd_beat >= list_beat + BeatAddrWidth'(2));

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) tag_close_valid |-> !closed_q);

  a_done_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_done |-> header_sent_q && lengths_q == '0 && sents_q == '0 && !wr_beat_valid);

endmodule
