// Raw capture lane row checker

module hr_cube_writer_raw_lane_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input logic          tap_valid,
    input hr_pkg::lane_t tap
);

  import hr_pkg::*;

  logic  accepted;
  logic  previous_valid_q;
  lane_t previous_q;
  logic  same_row;

  // Remember the last item taken, forgotten at a flush
  assign accepted = tap_valid && !flush;
  assign same_row = previous_valid_q && previous_q.kind == LaneSample && tap.kind == LaneSample &&
      tap.ctx == previous_q.ctx && tap.chirp == previous_q.chirp && tap.rx == previous_q.rx &&
      tap.capture == previous_q.capture && tap.index == previous_q.index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_q       <= '0;
    end else if (flush) begin
      previous_valid_q <= 1'b0;
    end else if (accepted) begin
      previous_valid_q <= 1'b1;
      previous_q       <= tap;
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
      accepted && tap.kind == LaneSample && tap.index != '0 |-> same_row);

endmodule

bind hr_cube_writer_raw_lane hr_cube_writer_raw_lane_chk u_raw_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .tap_valid(tap_valid),
    .tap      (tap)
);
