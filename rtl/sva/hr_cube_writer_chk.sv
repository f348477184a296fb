// Cube writer checker

module hr_cube_writer_chk (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                flush,
    input hr_pkg::ingest_ctx_t [ hr_pkg::NumContexts-1:0]      ctx_info,
    input logic                [    hr_pkg::NumLanes-1:0]      range_in_valid,
    input logic                [    hr_pkg::NumLanes-1:0]      range_in_ready,
    input hr_pkg::range_out_t  [    hr_pkg::NumLanes-1:0]      range_in,
    input logic                                                wr_cmd_valid,
    input hr_pkg::wr_cmd_t                                     wr_cmd,
    input logic                [hr_pkg::ContextWidth-1:0]      wr_cmd_ctx,
    input logic                                                wr_beat_valid,
    input logic                                                wr_beat_ready,
    input logic                                                wr_beat_last,
    input logic                                                tag_close_valid,
    input logic                [    hr_pkg::TagWidth-1:0]      tag_close_tag,
    input logic                [hr_pkg::ContextWidth-1:0]      tag_close_ctx,
    input logic                [    hr_pkg::NumLanes-1:0]      row_request,
    input logic                [    hr_pkg::NumLanes-1:0]      grant,
    input logic                [    hr_pkg::NumLanes-1:0]      beat_push_valid,
    input logic                [    hr_pkg::NumLanes-1:0]      beat_push_ready,
    input logic                [    hr_pkg::NumLanes-1:0][1:0] half_free,
    input logic                [    hr_pkg::NumLanes-1:0][1:0] half_full
);

  import hr_pkg::*;

  logic [    NumLanes-1:0][NumContexts-1:0] end_frame_q;
  logic [ NumContexts-1:0]                  closed_q;
  logic                                     beat_odd_q;
  logic [    NumLanes-1:0]                  owed_q;
  logic [AxiAddrWidth-1:0]                  buffer_base;
  logic [AxiAddrWidth-1:0]                  buffer_size;

  // Size the buffer of the context that owns the command
  assign buffer_base = {ctx_info[wr_cmd_ctx].cube_base, 12'h000};
  assign buffer_size  = (AxiAddrWidth'(ctx_info[wr_cmd_ctx].desc.kept_bins) *
      AxiAddrWidth'(ctx_info[wr_cmd_ctx].desc.tx_count)) << (32'(ctx_info[wr_cmd_ctx].desc.log2_doppler) + 6);

  // Track end-of-frame markers, closes and beat parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_frame_q <= '0;
      closed_q    <= '0;
      beat_odd_q  <= 1'b0;
      owed_q      <= '0;
    end else begin
      // Owe the next grant to a lane that was passed over
      // A flush drops the rows it grants, so it cancels every debt and the arbiter may start afresh.
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (flush || grant[lane]) begin
          owed_q[lane] <= 1'b0;
        end else if ((grant != '0) && row_request[lane]) begin
          owed_q[lane] <= 1'b1;
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (range_in_valid[lane] && range_in_ready[lane]) begin
          if (range_in[lane].kind == LaneEndFrame) begin
            end_frame_q[lane][range_in[lane].ctx] <= 1'b1;
          end else begin
            closed_q[range_in[lane].ctx] <= 1'b0;
          end
        end
      end
      if (tag_close_valid) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          end_frame_q[lane][tag_close_ctx] <= 1'b0;
        end
        closed_q[tag_close_ctx] <= 1'b1;
      end
      if (wr_beat_valid && wr_beat_ready) begin
        beat_odd_q <= !beat_odd_q;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // Never push a beat the queue has no room for
    a_beat_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_push_valid[lane] |-> beat_push_ready[lane]);

    // Never fill a half that is still waiting to drain
    for (genvar half = 0; half < 2; half++) begin : g_half
      a_half_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(half_free[lane][half] && half_full[lane][half]));
    end

    // Give a passed-over lane the next grant while it still asks, outside a flush
    a_fair_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush && owed_q[lane] && row_request[lane] && (grant != '0) |-> grant[lane]);
  end

  // Write aligned two-beat rows inside the context's buffer with its tag
  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd.beats_minus_one == AxiLenWidth'(1) && wr_cmd.address[5:0] == '0);
  a_cmd_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd.tag == ctx_info[wr_cmd_ctx].cube_tag);
  a_cmd_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd.address >= buffer_base &&
      wr_cmd.address - buffer_base + AxiAddrWidth'(64) <= buffer_size);
  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_beat_valid |-> wr_beat_last == beat_odd_q);

  // Close a tag only after both lanes passed its end of frame, and write nothing after
  a_close_after_end_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_close_valid |-> (end_frame_q[0][tag_close_ctx] && end_frame_q[1][tag_close_ctx] &&
      tag_close_tag == ctx_info[tag_close_ctx].cube_tag));
  a_no_write_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_valid |-> !closed_q[wr_cmd_ctx]);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tag_close_valid);

endmodule
