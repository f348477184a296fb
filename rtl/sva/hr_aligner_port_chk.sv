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
    input logic      [SlotWidth-1:0] mean_slot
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

endmodule
