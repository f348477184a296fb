// Raw capture writer checker

module hr_cube_writer_raw_chk (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   wr_cmd_valid,
    input hr_pkg::wr_cmd_t                        wr_cmd,
    input logic                                   wr_beat_valid,
    input logic                                   wr_beat_ready,
    input logic                                   wr_beat_last,
    input logic                                   tag_close_valid,
    input logic            [hr_pkg::TagWidth-1:0] tag_close_tag,
    input logic                                   burst_active,
    input logic            [hr_pkg::NumLanes-1:0] beat_push,
    input logic            [hr_pkg::NumLanes-1:0] beat_push_ready,
    input logic            [hr_pkg::NumLanes-1:0] data_push,
    input logic            [hr_pkg::NumLanes-1:0] data_push_ready,
    input logic            [hr_pkg::NumLanes-1:0] zero_push,
    input logic            [hr_pkg::NumLanes-1:0] zero_push_ready
);

  import hr_pkg::*;

  localparam int unsigned BurstBeats = 8;

  logic [$clog2(BurstBeats)-1:0] beat_index_q;

  // Count the beats of each burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (wr_beat_valid && wr_beat_ready) begin
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  // Write aligned eight-beat bursts on a raw tag, the last flag on the eighth beat
  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> wr_cmd.beats_minus_one == AxiLenWidth'(BurstBeats - 1) &&
      wr_cmd.address[7:0] == '0 && (wr_cmd.tag == TagRawA || wr_cmd.tag == TagRawB));
  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_beat_valid |-> wr_beat_last == (beat_index_q == '1));

  // Close a raw tag only between bursts
  a_close_between_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_close_valid |-> !burst_active && !wr_cmd_valid && !wr_beat_valid &&
      (tag_close_tag == TagRawA || tag_close_tag == TagRawB));

  // The reservations keep every lane queue from refusing a push, so a lane never stalls
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_beat_room :
    assert property (@(posedge clk) disable iff (!rst_n) beat_push[lane] |-> beat_push_ready[lane]);
    a_data_room :
    assert property (@(posedge clk) disable iff (!rst_n) data_push[lane] |-> data_push_ready[lane]);
    a_zero_room :
    assert property (@(posedge clk) disable iff (!rst_n) zero_push[lane] |-> zero_push_ready[lane]);
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tag_close_valid);

endmodule
