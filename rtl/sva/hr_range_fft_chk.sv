// Range FFT path checker

module hr_range_fft_chk #(
    parameter int unsigned COUNT_WIDTH = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 flush,
    input logic                                 lane_in_valid,
    input logic                                 lane_in_ready,
    input hr_pkg::lane_t                        lane_in,
    input logic                                 range_out_valid,
    input logic                                 range_out_ready,
    input hr_pkg::range_out_t                   range_out,
    input logic                                 enable,
    input logic                                 marker_due,
    input logic               [COUNT_WIDTH-1:0] started_q,
    input logic               [COUNT_WIDTH-1:0] finished_q
);

  import hr_pkg::*;

  // Transforms the core can hold at once, with margin for the counter wrap
  localparam int unsigned InFlightLimit = 8;

  logic in_channel_q;
  logic out_channel_q;
  logic in_fire;
  logic out_fire;

  assign in_fire  = lane_in_valid && lane_in_ready;
  assign out_fire = range_out_valid && range_out_ready;

  // Track whether each side is inside a channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_channel_q  <= 1'b0;
      out_channel_q <= 1'b0;
    end else begin
      if (in_fire && (lane_in.kind == LaneSample)) begin
        in_channel_q <= !lane_in.last;
      end
      if (out_fire && (range_out.kind == LaneSample)) begin
        out_channel_q <= !range_out.last;
      end
    end
  end

  // Check both handshakes with the shared stream checker
  // The checker stays on through a flush, which empties the output and so withdraws its offer.
  // Outside a flush, its reset is the path reset.
  hr_stream_chk #(
      .WIDTH      ($bits(lane_in)),
      .RESET_READY(1'b1)
  ) u_in_stream_chk (
      .clk     (clk),
      .rst_n   (rst_n || flush),
      .valid   (lane_in_valid),
      .ready   (lane_in_ready),
      .data    (lane_in),
      .withdraw(flush)
  );

  hr_stream_chk #(
      .WIDTH      ($bits(range_out)),
      .RESET_VALID(1'b1)
  ) u_out_stream_chk (
      .clk     (clk),
      .rst_n   (rst_n || flush),
      .valid   (range_out_valid),
      .ready   (range_out_ready),
      .data    (range_out),
      .withdraw(flush)
  );

  // Start channels with a first sample and send markers only between channels
  a_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> (lane_in.kind == LaneSample) && (lane_in.first == !in_channel_q) ||
      (lane_in.kind != LaneSample) && !in_channel_q);
  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> (range_out.kind == LaneSample) && (range_out.first == !out_channel_q) ||
      (range_out.kind != LaneSample) && !out_channel_q);

  // Hold the core while a marker goes out, so it cannot overtake a later channel
  a_marker_holds_core :
  assert property (@(posedge clk) disable iff (!rst_n) marker_due |-> !enable);

  // Keep the transform counters within reach of each other
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_WIDTH'(started_q - finished_q) <= COUNT_WIDTH'(InFlightLimit));

  // Pass nothing on during a flush
  a_flush_quiet :
  assert property (@(posedge clk) flush |-> lane_in_ready && !range_out_valid);

endmodule
