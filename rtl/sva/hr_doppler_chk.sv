// Doppler engine checker

module hr_doppler_chk
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned SLOT_WIDTH = 5,
    parameter int unsigned ACC_ADDR_WIDTH = 11
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 start,
    input logic                                 busy,
    input logic                                 frame_done,
    input logic                                 running,
    input logic                                 rd_cmd_valid,
    input logic                                 rd_cmd_ready,
    input rd_cmd_t                              rd_cmd,
    input logic                                 rd_beat_valid,
    input logic                                 rd_beat_ready,
    input logic                                 wr_cmd_valid,
    input wr_cmd_t                              wr_cmd,
    input logic                                 wr_beat_valid,
    input logic                                 map_wr_valid,
    input logic           [   MapAddrWidth-1:0] map_wr_address,
    input logic           [   Log2LenWidth-1:0] cfg_log2_doppler,
    input logic           [GroupCountWidth-1:0] cfg_last_group,
    input logic           [     SLOT_WIDTH-1:0] cfg_slot_mask,
    input logic           [       SLOT_WIDTH:0] started_count,
    input logic           [       SLOT_WIDTH:0] filled_count,
    input logic           [       SLOT_WIDTH:0] freed_count,
    input logic                                 buffer_read_enable,
    input logic           [GroupCountWidth-1:0] groups_read_done,
    input logic           [      PathCount-1:0] path_ready,
    input logic           [      PathCount-1:0] path_valid,
    input logic           [      PathCount-1:0] path_first,
    input logic           [      PathCount-1:0] path_last,
    input transform_tag_t                       path0_tag,
    input transform_tag_t                       path1_tag,
    input logic                                 corner_write,
    input logic                                 corner_write_half,
    input logic           [                1:0] corner_full,
    input logic                                 writer_read_enable,
    input logic                                 writer_read_half,
    input logic                                 beat_push_valid,
    input logic                                 beat_push_ready,
    input logic           [      PathCount-1:0] acc_read_enable,
    input logic           [ ACC_ADDR_WIDTH-1:0] acc_read_address,
    input logic           [      PathCount-1:0] acc_write_enable,
    input logic           [ ACC_ADDR_WIDTH-1:0] acc_write_address,
    input logic                                 acc_sum_valid,
    input logic           [      PathCount-1:0] acc_exponent_carry
);

  localparam int unsigned BeatCountWidth = 16;

  logic [BeatCountWidth-1:0] read_beats_pending_q;
  logic [      SLOT_WIDTH:0] occupancy;
  logic [    MapAddrWidth:0] map_cells;

  // Count read beats still owed by the memory port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beats_pending_q <= '0;
    end else begin
      read_beats_pending_q <= read_beats_pending_q +
          (rd_cmd_valid && rd_cmd_ready ? BeatCountWidth'(rd_cmd.beats_minus_one) + 1'b1 : '0) -
          BeatCountWidth'(rd_beat_valid && rd_beat_ready);
    end
  end

  assign occupancy = started_count - freed_count;
  assign map_cells = (MapAddrWidth + 1)'((32'(cfg_last_group) + 32'd1) << (cfg_log2_doppler + 3'd4));

  // Keep bursts aligned, short and inside one 4 KB page
  property p_rd_burst;
    @(posedge clk) disable iff (!rst_n) rd_cmd_valid |->
        rd_cmd.address[4:0] == '0 && rd_cmd.beats_minus_one < AxiLenWidth'(MaxBurstBeats) &&
        32'(rd_cmd.address[11:5]) + 32'(rd_cmd.beats_minus_one) < 32'd128;
  endproperty
  a_rd_burst :
  assert property (p_rd_burst);

  property p_wr_burst;
    @(posedge clk) disable iff (!rst_n) wr_cmd_valid |->
        wr_cmd.address[4:0] == '0 && wr_cmd.beats_minus_one < AxiLenWidth'(MaxBurstBeats) &&
        32'(wr_cmd.address[11:5]) + 32'(wr_cmd.beats_minus_one) < 32'd128;
  endproperty
  a_wr_burst :
  assert property (p_wr_burst);

  // Start frames only while idle, read only while running
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> !busy;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_read_running;
    @(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> running;
  endproperty
  a_read_running :
  assert property (p_read_running);

  property p_beat_owed;
    @(posedge clk) disable iff (!rst_n) rd_beat_valid |-> read_beats_pending_q != '0;
  endproperty
  a_beat_owed :
  assert property (p_beat_owed);

  // Write slot g - 1 only after its reads have returned
  property p_slot_read_first;
    @(posedge clk) disable iff (!rst_n) wr_cmd_valid |->
        32'(wr_cmd.tag) - 32'(TagGroupBase) <= 32'(groups_read_done);
  endproperty
  a_slot_read_first :
  assert property (p_slot_read_first);

  // Keep input slots within the buffer and read only filled ones
  property p_slot_occupancy;
    @(posedge clk) disable iff (!rst_n) running |-> 32'(occupancy) <= 32'(cfg_slot_mask) + 32'd1;
  endproperty
  a_slot_occupancy :
  assert property (p_slot_occupancy);

  property p_slot_filled;
    @(posedge clk) disable iff (!rst_n) buffer_read_enable |-> filled_count != freed_count;
  endproperty
  a_slot_filled :
  assert property (p_slot_filled);

  // Run both FFT paths in lockstep
  property p_paths_lockstep;
    @(posedge clk) disable iff (!rst_n)
        path_ready[0] == path_ready[1] && path_valid[0] == path_valid[1] &&
        (!path_valid[0] || (path_first[0] == path_first[1] && path_last[0] == path_last[1] &&
                            path0_tag == path1_tag));
  endproperty
  a_paths_lockstep :
  assert property (p_paths_lockstep);

  // Never write a half that waits for the writer, never read one that is filling
  property p_corner_write_free;
    @(posedge clk) disable iff (!rst_n) corner_write |-> !corner_full[corner_write_half];
  endproperty
  a_corner_write_free :
  assert property (p_corner_write_free);

  property p_corner_read_full;
    @(posedge clk) disable iff (!rst_n) writer_read_enable |-> corner_full[writer_read_half];
  endproperty
  a_corner_read_full :
  assert property (p_corner_read_full);

  property p_beat_room;
    @(posedge clk) disable iff (!rst_n) beat_push_valid |-> beat_push_ready;
  endproperty
  a_beat_room :
  assert property (p_beat_room);

  // Never read and write one accumulator cell in the same cycle
  property p_acc_collision;
    @(posedge clk) disable iff (!rst_n) (|acc_read_enable) && (|acc_write_enable) |->
        acc_read_address != acc_write_address;
  endproperty
  a_acc_collision :
  assert property (p_acc_collision);

  // Keep every cell exponent within its four bits, which the channel count guarantees
  property p_acc_exponent;
    @(posedge clk) disable iff (!rst_n) acc_sum_valid |-> acc_exponent_carry == '0;
  endproperty
  a_acc_exponent :
  assert property (p_acc_exponent);

  // Write only cells of the frame into the map
  property p_map_range;
    @(posedge clk) disable iff (!rst_n) map_wr_valid |-> (MapAddrWidth + 1)'(map_wr_address) < map_cells;
  endproperty
  a_map_range :
  assert property (p_map_range);

  // Finish a frame with nothing owed
  property p_done_clean;
    @(posedge clk) disable iff (!rst_n) frame_done |->
        read_beats_pending_q == '0 && !wr_cmd_valid && !wr_beat_valid && !rd_cmd_valid;
  endproperty
  a_done_clean :
  assert property (p_done_clean);

endmodule
