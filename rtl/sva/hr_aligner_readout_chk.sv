// Aligner readout and lane job checker

module hr_aligner_readout_chk
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    localparam int unsigned QueueDepth    = 4,
    localparam int unsigned PointerWidth  = $clog2(QueueDepth),
    localparam int unsigned FillWidth     = $clog2(QueueDepth + 1),
    localparam int unsigned PositionWidth = $clog2(WordSamples)
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Readout walk, queue and job
    input logic                             busy,
    input logic                             held,
    input logic          [   SlotWidth-1:0] held_slot,
    input logic                             frame_end,
    input logic          [ContextWidth-1:0] end_ctx,
    input logic          [  ChirpWidth-1:0] end_chirp,
    input logic          [   SlotWidth-1:0] end_slot,
    input logic                             walk_valid,
    input logic          [ContextWidth-1:0] walk_ctx,
    input logic          [  ChirpWidth-1:0] walk_chirp,
    input closed_chirp_t [  QueueDepth-1:0] queue,
    input logic          [PointerWidth-1:0] queue_read_pointer,
    input logic          [   FillWidth-1:0] queue_fill,

    // Lane jobs and word queues
    input logic       [NumLanes-1:0][              1:0] lane_state,
    input lane_kind_e [NumLanes-1:0]                    lane_kind,
    input logic       [NumLanes-1:0][ ContextWidth-1:0] lane_ctx,
    input logic       [NumLanes-1:0][   ChirpWidth-1:0] lane_chirp,
    input logic       [NumLanes-1:0][    SlotWidth-1:0] lane_slot,
    input logic       [NumLanes-1:0][    FillWidth-1:0] lane_fill,
    input logic       [NumLanes-1:0][    FillWidth-1:0] lane_reserved,
    input logic       [NumLanes-1:0]                    lane_pending,
    input logic       [NumLanes-1:0][PositionWidth-1:0] lane_position,
    input lane_kind_e [NumLanes-1:0]                    lane_head_kind
);

  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRead = 2'd1;

  // Queue from its head
  closed_chirp_t [QueueDepth-1:0] queued;
  logic                           queue_order_ok;

  always_comb begin
    queue_order_ok = 1'b1;
    for (int index = 0; index < QueueDepth; index++) begin
      queued[index] = queue[PointerWidth'(queue_read_pointer+PointerWidth'(index))];
    end
    for (int index = 0; index < QueueDepth; index++) begin
      if (FillWidth'(index) < queue_fill && !queued[index].opened && !queued[index].end_of_frame) begin
        queue_order_ok = 1'b0;
      end
      if (index + 1 < QueueDepth && FillWidth'(index + 1) < queue_fill &&
          !queued[index].end_of_frame && queued[index+1].chirp <= queued[index].chirp) begin
        queue_order_ok = 1'b0;
      end
    end
  end

  // Queue only opened chirps and frame ends, in rising chirp order within a frame
  property p_queue_order;
    @(posedge clk) disable iff (!rst_n || discard) queue_order_ok;
  endproperty
  a_queue_order :
  assert property (p_queue_order);

  // Hold the frame end behind the walk of its own frame
  property p_frame_end_walk;
    @(posedge clk) disable iff (!rst_n || discard)
        frame_end |-> busy && walk_valid && end_ctx == walk_ctx;
  endproperty
  a_frame_end_walk :
  assert property (p_frame_end_walk);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // Count every reserved word as queued or on its way from the ring
    property p_lane_reserved;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_reserved[lane] == lane_fill[lane] + FillWidth'(lane_pending[lane]);
    endproperty
    a_lane_reserved :
    assert property (p_lane_reserved);

    property p_lane_position;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_position[lane] != '0 |-> lane_fill[lane] != '0 && lane_head_kind[lane] == LaneSample;
    endproperty
    a_lane_position :
    assert property (p_lane_position);

    // Keep each lane on the readout's current job
    property p_lane_idle;
      @(posedge clk) disable iff (!rst_n || discard) !busy |-> lane_state[lane] == StateIdle;
    endproperty
    a_lane_idle :
    assert property (p_lane_idle);

    property p_lane_job;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_state[lane] != StateIdle |->
          (lane_state[lane] == StateRead) == (lane_kind[lane] == LaneSample) &&
          lane_ctx[lane] == end_ctx && lane_chirp[lane] == end_chirp &&
          lane_slot[lane] == end_slot;
    endproperty
    a_lane_job :
    assert property (p_lane_job);

    // Read only the slot the readout holds
    property p_lane_slot;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_state[lane] == StateRead |-> held && held_slot == lane_slot[lane];
    endproperty
    a_lane_slot :
    assert property (p_lane_slot);

    // Keep the walk one chirp past a chirp job, and closed behind a frame end
    // Compare in the walk counter's own width, because it wraps to 0 after chirp 1,023 of a frame
    // of 1,024 chirps and stays there until the frame end.
    property p_lane_walk;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_state[lane] != StateIdle && lane_kind[lane] != LaneEndFrame |->
          walk_valid && walk_ctx == lane_ctx[lane] &&
          walk_chirp == ChirpWidth'(lane_chirp[lane] + 1'b1);
    endproperty
    a_lane_walk :
    assert property (p_lane_walk);

    property p_lane_end;
      @(posedge clk) disable iff (!rst_n || discard)
          lane_state[lane] != StateIdle && lane_kind[lane] == LaneEndFrame |->
          !held && !frame_end && !walk_valid;
    endproperty
    a_lane_end :
    assert property (p_lane_end);
  end

endmodule
