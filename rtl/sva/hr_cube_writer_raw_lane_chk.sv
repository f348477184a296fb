// Raw capture lane row checker

module hr_cube_writer_raw_lane_chk (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              flush,
    input logic                                              tap_valid,
    input hr_pkg::lane_kind_e                                tap_kind,
    input logic               [    hr_pkg::ContextWidth-1:0] tap_ctx,
    input logic               [      hr_pkg::ChirpWidth-1:0] tap_chirp,
    input logic               [         hr_pkg::RxWidth-1:0] tap_rx,
    input logic                                              tap_capture,
    input logic               [hr_pkg::SampleIndexWidth-1:0] tap_index
);

  import hr_pkg::*;

  typedef struct packed {
    lane_kind_e                  kind;
    logic [ContextWidth-1:0]     ctx;
    logic [ChirpWidth-1:0]       chirp;
    logic [RxWidth-1:0]          rx;
    logic                        capture;
    logic [SampleIndexWidth-1:0] index;
  } position_t;

  logic      accepted;
  logic      previous_valid_q;
  position_t previous_q;
  position_t current;
  logic      same_row;

  // Remember the position of the last item taken, forgotten at a flush
  assign accepted = tap_valid && !flush;
  assign current = '{
          kind: tap_kind,
          ctx: tap_ctx,
          chirp: tap_chirp,
          rx: tap_rx,
          capture: tap_capture,
          index: tap_index
      };
  assign same_row = previous_valid_q && previous_q.kind == LaneSample && current.kind == LaneSample &&
      current.ctx == previous_q.ctx && current.chirp == previous_q.chirp &&
      current.rx == previous_q.rx && current.capture == previous_q.capture &&
      current.index == previous_q.index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_q       <= '0;
    end else if (flush) begin
      previous_valid_q <= 1'b0;
    end else if (accepted) begin
      previous_valid_q <= 1'b1;
      previous_q       <= current;
    end
  end

  // Follow sample 0 of a row with its sample 1
  // The M40 proof of the shifted row bit holds only while rows are at least two samples long.
  a_row_two_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && previous_valid_q && previous_q.kind == LaneSample && previous_q.index == '0
      |-> same_row);

  // Take every later sample right after the one before it in the same row
  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted && current.kind == LaneSample && current.index != '0 |-> same_row);

endmodule
