// Chirp aligner readout order

module hr_aligner_readout
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned NUM_MMIC    = hr_pkg::NumMmic,
    localparam int unsigned MmicPerLane = NUM_MMIC / NumLanes
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Opened chirps and frame ends from the event builder
    input  logic                            builder_readout_valid,
    output logic                            builder_readout_ready,
    input  closed_chirp_t                   builder_readout_chirp,
    input  frame_params_t [NumContexts-1:0] builder_readout_params,

    // Slot release
    output logic                 readout_builder_free_q,
    output logic [SlotWidth-1:0] readout_builder_free_slot_q,

    // Lane jobs, issued to both lanes at once
    output logic      [NumLanes-1:0] readout_lane_start,
    output lane_job_t [NumLanes-1:0] readout_lane_job,
    input  logic      [NumLanes-1:0] lane_readout_ready,

    // End-of-frame marker issued for a context
    output logic                    ctx_end_q,
    output logic [ContextWidth-1:0] ctx_end_ctx_q
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PointerWidth = $clog2(QueueDepth);
  localparam int unsigned FillWidth = $clog2(QueueDepth + 1);
  localparam int unsigned WordShift = $clog2(WordSamples);

  // Queue of opened chirps and frame ends
  closed_chirp_t [  QueueDepth-1:0] queue_q;
  logic          [PointerWidth-1:0] write_pointer_q;
  logic          [PointerWidth-1:0] read_pointer_q;
  logic          [   FillWidth-1:0] fill_q;
  closed_chirp_t                    head;
  logic                             head_valid;
  logic                             push;
  logic                             pop;

  // Next chirp in sequence to pass to the lanes
  logic                             walk_valid_q;
  logic          [ContextWidth-1:0] walk_ctx_q;
  logic          [  ChirpWidth-1:0] walk_chirp_q;
  logic          [SlotPosWidth-1:0] walk_pos_q;
  logic          [DopplerWidth-1:0] walk_doppler_q;
  logic          [ContextWidth-1:0] walk_ctx;
  logic          [  ChirpWidth-1:0] walk_chirp;
  logic          [SlotPosWidth-1:0] walk_pos;
  logic          [DopplerWidth-1:0] walk_doppler;
  frame_params_t                    params;
  logic                             walk_capture;
  logic                             head_here;

  // Job in the lanes
  logic                             busy_q;
  logic                             held_q;
  logic          [   SlotWidth-1:0] held_slot_q;
  logic                             frame_end_q;
  lane_job_t                        end_job_q;
  logic                             lanes_ready;
  logic                             finish;
  logic                             dispatch;
  logic                             start_end;
  logic                             start_chirp;
  logic                             start_empty;
  lane_job_t                        base_job;

  assign builder_readout_ready = fill_q != FillWidth'(QueueDepth);
  assign push = builder_readout_valid && builder_readout_ready;
  assign head = queue_q[read_pointer_q];
  assign head_valid = fill_q != '0;

  // Store opened chirps in order
  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_pointer_q] <= builder_readout_chirp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      fill_q          <= '0;
    end else if (discard) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      fill_q          <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      fill_q <= fill_q + FillWidth'(push) - FillWidth'(pop);
    end
  end

  // Start the walk of a frame at its first chirp
  always_comb begin
    if (walk_valid_q) begin
      walk_ctx     = walk_ctx_q;
      walk_chirp   = walk_chirp_q;
      walk_pos     = walk_pos_q;
      walk_doppler = walk_doppler_q;
    end else begin
      walk_ctx     = head.ctx;
      walk_chirp   = '0;
      walk_pos     = '0;
      walk_doppler = '0;
    end
  end

  assign params = builder_readout_params[walk_ctx];
  assign walk_capture = walk_chirp >= params.raw_first && (ChirpWidth + 1)'(walk_chirp) < params.raw_end;

  // Pass the head when the walk reaches it, and an empty chirp for every chirp before it
  assign head_here = walk_chirp == head.chirp;

  // Start the next job once both lanes issue the last read of the current one
  assign lanes_ready = &lane_readout_ready;
  assign finish = busy_q && lanes_ready;
  assign dispatch = (finish || !busy_q) && !discard;
  assign start_end = dispatch && frame_end_q;
  assign start_chirp = dispatch && !frame_end_q && head_valid && head.opened && head_here;
  assign start_empty = dispatch && !frame_end_q && head_valid && !(head.opened && head_here);
  assign pop = start_chirp || (start_empty && head_here);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q   <= 1'b0;
      walk_ctx_q     <= '0;
      walk_chirp_q   <= '0;
      walk_pos_q     <= '0;
      walk_doppler_q <= '0;
    end else if (discard || start_end) begin
      walk_valid_q <= 1'b0;
    end else if (start_chirp || start_empty) begin
      walk_valid_q <= 1'b1;
      walk_ctx_q   <= walk_ctx;
      walk_chirp_q <= walk_chirp + 1'b1;
      if (walk_pos == SlotPosWidth'(params.tx_last)) begin
        walk_pos_q     <= '0;
        walk_doppler_q <= walk_doppler + 1'b1;
      end else begin
        walk_pos_q     <= walk_pos + 1'b1;
        walk_doppler_q <= walk_doppler;
      end
    end
  end

  // Describe the chirp at the walk
  always_comb begin
    base_job = '0;
    base_job.slot = head.slot;
    base_job.ctx = walk_ctx;
    base_job.chirp = walk_chirp;
    base_job.slot_pos = walk_pos;
    base_job.doppler_index = walk_doppler;
    base_job.capture = walk_capture;
    base_job.word_last     = LaneWordWidth'(
        ((LaneWordWidth + 1)'(1) << (params.log2_samples - Log2LenWidth'(WordShift))) - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      held_q      <= 1'b0;
      held_slot_q <= '0;
      frame_end_q <= 1'b0;
    end else if (discard) begin
      busy_q      <= 1'b0;
      held_q      <= 1'b0;
      frame_end_q <= 1'b0;
    end else if (start_end) begin
      held_q      <= 1'b0;
      frame_end_q <= 1'b0;
    end else if (start_chirp || start_empty) begin
      busy_q      <= 1'b1;
      held_q      <= start_chirp;
      held_slot_q <= head.slot;
      frame_end_q <= pop && head.end_of_frame;
    end else if (finish) begin
      busy_q <= 1'b0;
      held_q <= 1'b0;
    end
  end

  // Keep the last chirp's fields for the end-of-frame marker
  always_ff @(posedge clk) begin
    if (start_chirp || start_empty) begin
      end_job_q      <= base_job;
      end_job_q.kind <= LaneEndFrame;
    end
  end

  // Build the job of each lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [MmicPerLane-1:0] mask;

    assign mask = start_chirp ? head.good[lane*MmicPerLane+:MmicPerLane] : '0;
    assign readout_lane_start[lane] = start_chirp || start_empty || start_end;

    always_comb begin
      if (start_end) begin
        readout_lane_job[lane]         = end_job_q;
        readout_lane_job[lane].capture = 1'b0;
      end else begin
        readout_lane_job[lane]           = base_job;
        readout_lane_job[lane].mmic_mask = (NumMmic / NumLanes)'(mask);
        readout_lane_job[lane].kind      = mask == '0 ? LaneEmpty : LaneSample;
      end
    end
  end

  // Release the slot after its last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_builder_free_q      <= 1'b0;
      readout_builder_free_slot_q <= '0;
      ctx_end_q                   <= 1'b0;
      ctx_end_ctx_q               <= '0;
    end else begin
      readout_builder_free_q <= finish && held_q && !discard;
      if (finish && held_q) begin
        readout_builder_free_slot_q <= held_slot_q;
      end
      ctx_end_q <= start_end;
      if (start_end) begin
        ctx_end_ctx_q <= end_job_q.ctx;
      end
    end
  end

endmodule
