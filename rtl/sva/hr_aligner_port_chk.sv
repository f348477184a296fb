// Aligner port ring write checker

module hr_aligner_port_chk
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned HOLD_COUNT_WIDTH = 3,
    parameter  int unsigned COUNT_WIDTH      = 5,
    localparam int unsigned AgeWidth         = 4
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Fragment mode and payload count
    input logic                   fragment_active,
    input logic [COUNT_WIDTH-1:0] beat_count,

    // Ring words still to write
    input logic [HOLD_COUNT_WIDTH-1:0] hold_count,
    input logic [       SlotWidth-1:0] hold_slot,

    // Mean pipeline and end report
    input logic                      mean_busy,
    input logic                      mean_last,
    input logic                      end_report,
    input rx_index_t                 mean_rx,
    input logic      [SlotWidth-1:0] mean_slot,

    // Stamps of the header in decision, the trailer in the mean pipeline and the oldest one
    input logic                  deciding,
    input logic                  mean_idle,
    input logic [StampWidth-1:0] header_stamp,
    input logic [StampWidth-1:0] mean_stamp,
    input logic [StampWidth-1:0] end_stamp,
    input logic [StampWidth-1:0] oldest_stamp
);

  logic                pipe_live;
  logic [AgeWidth-1:0] age;

  assign pipe_live = mean_busy || mean_last || end_report;
  assign age = mean_busy ? AgeWidth'(mean_rx) + AgeWidth'(1) :
      (mean_last ? AgeWidth'(RxPerMmic + 1) : AgeWidth'(RxPerMmic + 2));

  // Finish the ring writes of a fragment before its end report
  property p_hold_before_end;
    @(posedge clk) disable iff (!rst_n || discard)
        pipe_live && hold_count != '0 |->
        mean_busy && hold_slot == mean_slot &&
        (HOLD_COUNT_WIDTH + 1)'(hold_count) + (HOLD_COUNT_WIDTH + 1)'(mean_rx) <=
        (HOLD_COUNT_WIDTH + 1)'(RxPerMmic);
  endproperty
  a_hold_before_end :
  assert property (p_hold_before_end);

  // Let the next fragment's payload lag its header while the end report is on its way
  property p_next_lag;
    @(posedge clk) disable iff (!rst_n || discard)
        pipe_live && fragment_active |->
        (COUNT_WIDTH + 1)'(beat_count) + (COUNT_WIDTH + 1)'(2) <= (COUNT_WIDTH + 1)'(age);
  endproperty
  a_next_lag :
  assert property (p_next_lag);

  function automatic logic stamp_before(input logic [StampWidth-1:0] stamp,
                                        input logic [StampWidth-1:0] reference);
    logic [StampWidth-1:0] difference;
    difference = stamp - reference;
    return difference[StampWidth-1];
  endfunction

  // Keep the oldest stamp at or before the header awaiting its decision
  property p_oldest_header;
    @(posedge clk) disable iff (!rst_n || discard) deciding |-> !stamp_before(
        header_stamp, oldest_stamp
    );
  endproperty
  a_oldest_header :
  assert property (p_oldest_header);

  // Keep the oldest stamp at or before the trailer whose end report is on its way
  property p_oldest_trailer;
    @(posedge clk) disable iff (!rst_n || discard) !mean_idle || end_report |-> !stamp_before(
        mean_stamp, oldest_stamp
    );
  endproperty
  a_oldest_trailer :
  assert property (p_oldest_trailer);

  // Report the end with the stamp of its own trailer
  property p_end_stamp;
    @(posedge clk) disable iff (!rst_n || discard) end_report |-> end_stamp == mean_stamp;
  endproperty
  a_end_stamp :
  assert property (p_end_stamp);

endmodule
