// Valid-ready stream checker

module hr_stream_chk #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STREAMS = 1,
    parameter bit RESET_VALID = 1'b0,
    parameter bit RESET_READY = 1'b0,
    parameter bit RESET_AT_EDGE = 1'b0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [STREAMS-1:0]            valid,
    input logic [STREAMS-1:0]            ready,
    input logic [STREAMS-1:0][WIDTH-1:0] data,
    input logic                          withdraw
);

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    // Hold an offered transfer until it is taken
    // A stream that an abort may empty ties withdraw to the abort, which excuses the cycle after.
    a_valid_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[stream] && !ready[stream] |=> withdraw || valid[stream])
    else $error("valid dropped before ready");

    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[stream] && !ready[stream] |=> withdraw || $stable(
        data[stream]
    ))
    else $error("payload changed while stalled");

    // Stay closed in reset, from its second cycle when it includes a clear taken at an edge
    if (RESET_VALID) begin : g_reset_valid
      a_reset_valid :
      assert property (@(posedge clk) !rst_n && (!RESET_AT_EDGE || $past(
          !rst_n
      )) |-> !valid[stream])
      else $error("valid high in reset");
    end

    if (RESET_READY) begin : g_reset_ready
      a_reset_ready :
      assert property (@(posedge clk) !rst_n && (!RESET_AT_EDGE || $past(
          !rst_n
      )) |-> !ready[stream])
      else $error("ready high in reset");
    end
  end

endmodule
