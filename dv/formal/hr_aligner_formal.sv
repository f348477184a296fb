// Aligner formal harness

module hr_aligner_formal
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned NUM_MMIC      = 2,
    parameter  int unsigned RANGE_LEN_MAX = 16,
`ifdef HR_FORMAL_SHORT
    localparam int unsigned Log2Samples   = 1,
`else
    localparam int unsigned Log2Samples   = 3,
`endif
    localparam int unsigned Samples       = 1 << Log2Samples,
    localparam int unsigned CountWidth    = Log2Samples + 1,
    localparam int unsigned DopplerLog2   = 1,
    localparam int unsigned ItemWidth     = $clog2(RxPerMmic * Samples + 1),
    localparam int unsigned DeadlineWidth = 8
) (
    input logic clk,

    // Frame sequencer choices
    input logic                   frame_start,
    input logic                   trigger,
    input logic                   open_buffer,
    input logic [            1:0] open_tx_count,
    input logic [            4:0] open_chirp_timeout,
    input logic [            5:0] open_frame_timeout,
    input logic [NumContexts-1:0] eof_go,

    // Fragment streams and their stamps
    input logic       [NUM_MMIC-1:0]                 frag_valid,
    input frag_beat_t [NUM_MMIC-1:0]                 frag_choice,
    input logic       [NUM_MMIC-1:0][StampWidth-1:0] oldest_choice,

    // Lane back-pressure
    input logic [NumLanes-1:0] lane_ready,

    // Header to watch, taken at most once
    input logic [NUM_MMIC-1:0] watch_pick,

    // Chirp and MMIC whose deadline is checked, held over the run
    input logic [  ChirpWidth-1:0] deadline_chirp,
    input logic [ContextWidth-1:0] deadline_ctx,
    input logic [   MmicWidth-1:0] deadline_mmic
);

  localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + $clog2(
      RANGE_LEN_MAX / WordSamples
  );
  localparam int unsigned MmicPerLane = NUM_MMIC / NumLanes;

  // Open frames of two, four or six chirps with a legal timeout
  always_comb begin
    assume (open_tx_count != 2'd0);
    assume (open_chirp_timeout != '0);
    assume (open_frame_timeout != '0);
  end

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // DUT ports
  ingest_ctx_t [ NumContexts-1:0]                   ctx_info;
  logic        [ NumContexts-1:0]                   ctx_open_pulse_q;
  logic                                             chirp_trigger_q;
  logic        [    NUM_MMIC-1:0]                   frag_ready;
  frag_beat_t  [    NUM_MMIC-1:0]                   frag_beat;
  logic        [    NUM_MMIC-1:0][  StampWidth-1:0] frag_oldest_stamp;
  logic        [    NumLanes-1:0]                   lane_valid;
  lane_t       [    NumLanes-1:0]                   lane_data;
  logic                                             map_write_valid;
  logic                                             map_write_buffer;
  logic        [  ChirpWidth-1:0]                   map_write_chirp;
  logic        [     NumMmic-1:0]                   map_write_bits;
  logic                                             map_limit_valid;
  logic                                             map_limit_buffer;
  logic        [    ChirpWidth:0]                   map_limit_chirps;
  logic                                             chirp_closed;
  logic                                             chirp_missing;
  logic                                             chirp_empty;
  logic        [     MmicWidth:0]                   missing_count;
  logic        [ContextWidth-1:0]                   chirp_ctx;
  logic        [    NUM_MMIC-1:0]                   late_fragment;
  logic        [    NUM_MMIC-1:0][ContextWidth-1:0] late_ctx;
  logic                                             ctx_end;
  logic        [ContextWidth-1:0]                   ctx_end_ctx;
  logic                                             offset_valid;
  logic        [ContextWidth-1:0]                   offset_ctx;
  logic        [    NUM_MMIC-1:0]                   offset_joined;
  logic        [    NUM_MMIC-1:0][  StampWidth-1:0] offset;
  logic        [    NUM_MMIC-1:0][ApbDataWidth-1:0] arrival_data;
  logic        [    NUM_MMIC-1:0][ApbDataWidth-1:0] histogram_data;
  logic        [    NUM_MMIC-1:0][             4:0] arrival_pointer;

  // Ring slot of a chirp, its sequence number modulo three
  // Frames hold two, four or six chirps, so the sum stays below nine.
  function automatic logic [SlotWidth-1:0] chirp_slot(input logic [SlotWidth-1:0] base,
                                                      input logic [ChirpWidth-1:0] chirp);
    logic [3:0] sum;
    sum = 4'(base) + 4'(chirp);
    if (sum >= 4'd6) begin
      sum = sum - 4'd6;
    end
    if (sum >= 4'd3) begin
      sum = sum - 4'd3;
    end
    return SlotWidth'(sum);
  endfunction

  // Compare stamps modulo the wrap of the deadline width
  function automatic logic stamp_before(input logic [DeadlineWidth-1:0] stamp,
                                        input logic [DeadlineWidth-1:0] reference);
    logic [DeadlineWidth-1:0] difference;
    difference = stamp - reference;
    return difference[DeadlineWidth-1];
  endfunction

  // Context model of the frame sequencer
  logic [NumContexts-1:0]                ctx_open_q;
  logic [NumContexts-1:0]                ctx_buffer_q;
  logic [NumContexts-1:0][          1:0] ctx_tx_count_q;
  logic [NumContexts-1:0][          4:0] ctx_chirp_timeout_q;
  logic [NumContexts-1:0][          5:0] ctx_frame_timeout_q;
  logic [NumContexts-1:0][ ChirpWidth:0] ctx_trigger_q;
  logic [NumContexts-1:0][ ChirpWidth:0] ctx_chirps;
  logic [NumContexts-1:0]                ctx_parity_q;
  logic [NumContexts-1:0][ NumLanes-1:0] ctx_eof_q;
  logic [NumContexts-1:0][SlotWidth-1:0] ctx_base_q;
  logic [  SlotWidth-1:0]                next_base_q;
  logic                                  newest_q;
  logic                                  newest_valid_q;
  logic                                  load;
  logic                                  take_ctx;
  logic                                  trigger_counted;

  assign take_ctx = ctx_open_q[0];
  assign load = frame_start && !(&ctx_open_q) &&
      !(ctx_open_q[!take_ctx] && ctx_buffer_q[!take_ctx] == open_buffer);

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx_chirps
    assign ctx_chirps[ctx] = (ChirpWidth + 1)'(ctx_tx_count_q[ctx]) << DopplerLog2;
  end

  assign trigger_counted = trigger && !load && newest_valid_q && ctx_open_q[newest_q] &&
      ctx_trigger_q[newest_q] < ctx_chirps[newest_q];

  // Open and close contexts as the sequencer does
  // A context closes only after its end-of-frame marker has left both lanes, as the cube writer
  // would see it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_q          <= '0;
      ctx_buffer_q        <= '0;
      ctx_tx_count_q      <= '0;
      ctx_chirp_timeout_q <= '0;
      ctx_frame_timeout_q <= '0;
      ctx_trigger_q       <= '0;
      ctx_parity_q        <= '0;
      ctx_eof_q           <= '0;
      ctx_base_q          <= '0;
      next_base_q         <= '0;
      newest_q            <= 1'b0;
      newest_valid_q      <= 1'b0;
      ctx_open_pulse_q    <= '0;
      chirp_trigger_q     <= 1'b0;
    end else begin
      ctx_open_pulse_q <= '0;
      chirp_trigger_q  <= trigger;
      if (trigger_counted) begin
        ctx_trigger_q[newest_q] <= ctx_trigger_q[newest_q] + 1'b1;
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
`ifdef HR_FORMAL_FREE_READOUT
        // Close on the readout's frame end, which comes no later than the lanes' markers
        if (ctx_end && ctx_end_ctx == ContextWidth'(ctx)) begin
          ctx_eof_q[ctx] <= '1;
        end
`else
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lane_valid[lane] && lane_ready[lane] && lane_data[lane].kind == LaneEndFrame &&
              lane_data[lane].ctx == ContextWidth'(ctx)) begin
            ctx_eof_q[ctx][lane] <= 1'b1;
          end
        end
`endif
        if (eof_go[ctx] && ctx_open_q[ctx] && (&ctx_eof_q[ctx])) begin
          ctx_open_q[ctx] <= 1'b0;
        end
      end
      if (load) begin
        ctx_open_q[take_ctx] <= 1'b1;
        ctx_buffer_q[take_ctx] <= open_buffer;
        ctx_tx_count_q[take_ctx] <= open_tx_count;
        ctx_chirp_timeout_q[take_ctx] <= open_chirp_timeout;
        ctx_frame_timeout_q[take_ctx] <= open_frame_timeout;
        ctx_trigger_q[take_ctx] <= (ChirpWidth + 1)'(trigger);
        ctx_parity_q[take_ctx] <= !ctx_parity_q[take_ctx];
        ctx_eof_q[take_ctx] <= '0;
        ctx_open_pulse_q[take_ctx] <= 1'b1;
        ctx_base_q[take_ctx] <= next_base_q;
        next_base_q <= chirp_slot(next_base_q, ChirpWidth'(open_tx_count) << DopplerLog2);
        newest_q <= take_ctx;
        newest_valid_q <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                    = '0;
      ctx_info[ctx].open               = ctx_open_q[ctx];
      ctx_info[ctx].frame_number       = FrameNumberWidth'(ctx_parity_q[ctx]);
      ctx_info[ctx].trigger_count      = ctx_trigger_q[ctx];
      ctx_info[ctx].cube_tag           = ctx_buffer_q[ctx] ? TagCubeB : TagCubeA;
      ctx_info[ctx].desc.tx_count      = TxWidth'(ctx_tx_count_q[ctx]);
      ctx_info[ctx].desc.log2_doppler  = Log2LenWidth'(DopplerLog2);
      ctx_info[ctx].desc.log2_samples  = Log2LenWidth'(Log2Samples);
      ctx_info[ctx].desc.chirp_timeout = 20'(ctx_chirp_timeout_q[ctx]);
      ctx_info[ctx].desc.frame_timeout = 24'(ctx_frame_timeout_q[ctx]);
    end
  end

  // Line cycle counter for the stamps
  // It counts in the deadline width only and wraps as the full counter does. The deadline task's
  // invariants keep every live stamp within 128 cycles of it, where the compares are exact.
  logic [DeadlineWidth-1:0] time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Fragment stream state of every port
  logic       [    NUM_MMIC-1:0]                                  held_q;
  frag_beat_t [    NUM_MMIC-1:0]                                  held_beat_q;
  logic       [    NUM_MMIC-1:0]                                  in_frag_q;
  logic       [    NUM_MMIC-1:0][ CountWidth-1:0]                 payload_q;
  logic       [    NUM_MMIC-1:0][NumContexts-1:0]                 has_last_q;
  logic       [    NUM_MMIC-1:0][NumContexts-1:0][ChirpWidth-1:0] last_chirp_q;
  logic       [    NUM_MMIC-1:0]                                  beat_fire;

  // Watched fragment
  // One accepted header is picked at will. Its payload carries a 1 in bit 0 of every sample and
  // every other payload carries 0, so the ring and lanes can be followed with one bit per sample.
  logic                                                           watch_valid_q;
  logic       [ContextWidth-1:0]                                  watch_ctx_q;
  logic       [  ChirpWidth-1:0]                                  watch_chirp_q;
  logic       [   MmicWidth-1:0]                                  watch_mmic_q;
  logic                                                           watch_in_frag_q;
  logic                                                           watch_live_q;
  logic       [    NUM_MMIC-1:0]                                  watch_take;

  always_comb begin
    watch_take = '0;
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (!watch_valid_q && watch_pick[mmic] && beat_fire[mmic] && frag_beat[mmic].kind == BeatHeader &&
          watch_take == '0) begin
        watch_take[mmic] = 1'b1;
      end
    end
  end

  // Drive beats from the choices, with the watched bit as payload
  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      frag_beat[mmic]      = held_q[mmic] ? held_beat_q[mmic] : frag_choice[mmic];
      frag_beat[mmic].data = '0;
      if (frag_beat[mmic].kind == BeatPayload && watch_in_frag_q && watch_mmic_q == MmicWidth'(mmic)) begin
        for (int rx = 0; rx < RxPerMmic; rx++) begin
          frag_beat[mmic].data[rx*32] = 1'b1;
        end
      end
`ifdef HR_FORMAL_DEADLINE
      // Stamp each beat with the cycle it was first offered, as the ingress would
      if (!held_q[mmic]) begin
        frag_beat[mmic].stamp = StampWidth'(time_q);
      end
      frag_oldest_stamp[mmic] = frag_valid[mmic] ? frag_beat[mmic].stamp : StampWidth'(time_q);
`else
      // Leave stamps free, which makes every deadline decision free
      frag_oldest_stamp[mmic] = oldest_choice[mmic];
`endif
      beat_fire[mmic] = frag_valid[mmic] && frag_ready[mmic];
    end
  end

  // Assume legal streams as the ingress checkers deliver them
  // The order proof cuts the ports off the builder, so it needs no stream rules.
`ifndef HR_FORMAL_ORDER
  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (held_q[mmic]) begin
        assume (frag_valid[mmic]);
      end
      if (frag_valid[mmic]) begin
        assume (frag_beat[mmic].kind != beat_kind_e'(2'd3));
        if (!in_frag_q[mmic]) begin
          assume (frag_beat[mmic].kind == BeatHeader);
        end else begin
          assume (frag_beat[mmic].kind != BeatHeader);
        end
        if (frag_beat[mmic].kind == BeatPayload) begin
          assume (payload_q[mmic] < CountWidth'(Samples));
        end
        if (frag_beat[mmic].kind == BeatTrailer && frag_beat[mmic].good) begin
          assume (payload_q[mmic] == CountWidth'(Samples));
        end
        if (frag_beat[mmic].kind == BeatHeader && !held_q[mmic]) begin
          assume (ctx_open_q[frag_beat[mmic].ctx] && !ctx_open_pulse_q[frag_beat[mmic].ctx]);
          assume ((ChirpWidth + 1)'(frag_beat[mmic].chirp) < ctx_trigger_q[frag_beat[mmic].ctx]);
          assume (!has_last_q[mmic][frag_beat[mmic].ctx] ||
                  frag_beat[mmic].chirp > last_chirp_q[mmic][frag_beat[mmic].ctx]);
        end
      end
    end
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      in_frag_q  <= '0;
      payload_q  <= '0;
      has_last_q <= '0;
    end else begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        held_q[mmic] <= frag_valid[mmic] && !frag_ready[mmic];
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (ctx_open_pulse_q[ctx]) begin
            has_last_q[mmic][ctx] <= 1'b0;
          end
        end
        if (beat_fire[mmic]) begin
          unique case (frag_beat[mmic].kind)
            BeatHeader: begin
              in_frag_q[mmic] <= 1'b1;
              payload_q[mmic] <= '0;
              has_last_q[mmic][frag_beat[mmic].ctx] <= 1'b1;
            end
            BeatPayload: payload_q[mmic] <= payload_q[mmic] + 1'b1;
            default: in_frag_q[mmic] <= 1'b0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      held_beat_q[mmic] <= frag_beat[mmic];
      if (beat_fire[mmic] && frag_beat[mmic].kind == BeatHeader) begin
        last_chirp_q[mmic][frag_beat[mmic].ctx] <= frag_beat[mmic].chirp;
      end
    end
  end

  hr_aligner #(
      .NUM_MMIC      (NUM_MMIC),
      .RANGE_LEN_MAX (RANGE_LEN_MAX),
      .DEADLINE_WIDTH(DeadlineWidth)
  ) u_aligner (
      .clk              (clk),
      .rst_n            (rst_n),
      .discard          (1'b0),
      .ctx_info         (ctx_info),
      .ctx_open_pulse   (ctx_open_pulse_q),
      .chirp_trigger    (chirp_trigger_q),
      .frag_valid       (frag_valid),
      .frag_ready       (frag_ready),
      .frag_beat        (frag_beat),
      .frag_oldest_stamp(frag_oldest_stamp),
      .lane_valid       (lane_valid),
      .lane_ready       (lane_ready),
      .lane_data        (lane_data),
      .map_write_valid  (map_write_valid),
      .map_write_buffer (map_write_buffer),
      .map_write_chirp  (map_write_chirp),
      .map_write_bits   (map_write_bits),
      .map_limit_valid  (map_limit_valid),
      .map_limit_buffer (map_limit_buffer),
      .map_limit_chirps (map_limit_chirps),
      .chirp_closed     (chirp_closed),
      .chirp_missing    (chirp_missing),
      .chirp_empty      (chirp_empty),
      .missing_count    (missing_count),
      .chirp_ctx        (chirp_ctx),
      .late_fragment    (late_fragment),
      .late_ctx         (late_ctx),
      .ctx_end          (ctx_end),
      .ctx_end_ctx      (ctx_end_ctx),
      .skew_shift       ('0),
      .offset_valid     (offset_valid),
      .offset_ctx       (offset_ctx),
      .offset_joined    (offset_joined),
      .offset           (offset),
      .read_index       ('0),
      .arrival_data     (arrival_data),
      .histogram_data   (histogram_data),
      .arrival_pointer  (arrival_pointer)
  );

  // Shadow of the map writes of every context
  logic [NumContexts-1:0][ChirpWidth:0] next_write_q;
  logic [NumContexts-1:0]               ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write_q <= '0;
      ended_q      <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse_q[ctx]) begin
          next_write_q[ctx] <= '0;
          ended_q[ctx]      <= 1'b0;
        end else begin
          if (map_write_valid && chirp_ctx == ContextWidth'(ctx)) begin
            next_write_q[ctx] <= next_write_q[ctx] + 1'b1;
          end
          if (ctx_end && ctx_end_ctx == ContextWidth'(ctx)) begin
            ended_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  // Follow the watched fragment until its frame's context opens again
  // It counts as delivered once its trailer is taken with N payload beats and a good flag.
  logic                               watch_delivered_q;
  logic [         1:0]                watch_writes_q;
  logic                               watch_received_q;
  logic                               watch_write;
  logic [NumLanes-1:0][ItemWidth-1:0] watch_items_q;
  logic                               watch_trailer;

  assign watch_write = watch_live_q && map_write_valid && chirp_ctx == watch_ctx_q &&
      map_write_chirp == watch_chirp_q;
  assign watch_trailer = watch_in_frag_q && beat_fire[watch_mmic_q] &&
      frag_beat[watch_mmic_q].kind == BeatTrailer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid_q     <= 1'b0;
      watch_live_q      <= 1'b0;
      watch_in_frag_q   <= 1'b0;
      watch_delivered_q <= 1'b0;
      watch_writes_q    <= '0;
      watch_received_q  <= 1'b0;
      watch_ctx_q       <= '0;
      watch_chirp_q     <= '0;
      watch_mmic_q      <= '0;
    end else begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (watch_take[mmic]) begin
          watch_valid_q   <= 1'b1;
          watch_live_q    <= 1'b1;
          watch_in_frag_q <= 1'b1;
          watch_ctx_q     <= frag_beat[mmic].ctx;
          watch_chirp_q   <= frag_beat[mmic].chirp;
          watch_mmic_q    <= MmicWidth'(mmic);
        end
      end
      if (watch_trailer) begin
        watch_in_frag_q <= 1'b0;
        if (frag_beat[watch_mmic_q].good && payload_q[watch_mmic_q] == CountWidth'(Samples)) begin
          watch_delivered_q <= 1'b1;
        end
      end
      if (watch_write) begin
        if (watch_writes_q != '1) begin
          watch_writes_q <= watch_writes_q + 1'b1;
        end
        watch_received_q <= map_write_bits[watch_mmic_q];
      end
      if (watch_live_q && ctx_open_pulse_q[watch_ctx_q]) begin
        watch_live_q <= 1'b0;
      end
    end
  end

  // Lane items against the watched fragment
  logic [NumLanes-1:0] item_fire;
  logic [NumLanes-1:0] item_watched;
  logic [NumLanes-1:0] item_bit;
  logic [NumLanes-1:0] item_past_watch;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      item_fire[lane] = lane_valid[lane] && lane_ready[lane];
      item_bit[lane] = lane_data[lane].sample.i[0];
      item_watched[lane] = watch_live_q && lane_data[lane].kind == LaneSample &&
          lane_data[lane].ctx == watch_ctx_q && lane_data[lane].chirp == watch_chirp_q &&
          MmicWidth'(lane_data[lane].rx / RxWidth'(RxPerMmic)) == watch_mmic_q;
      item_past_watch[lane] = watch_live_q && lane_data[lane].ctx == watch_ctx_q &&
          (lane_data[lane].kind == LaneEndFrame || lane_data[lane].chirp > watch_chirp_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_items_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (item_fire[lane] && item_watched[lane] && watch_items_q[lane] != '1) begin
          watch_items_q[lane] <= watch_items_q[lane] + 1'b1;
        end
      end
    end
  end

`ifdef HR_FORMAL_ORDER
  // Record every chirp of a frame once, in order, and only while its context is open
  always_ff @(posedge clk) begin
    if (rst_n && map_write_valid) begin
      assert (ctx_open_q[chirp_ctx]);
      assert ((ChirpWidth + 1)'(map_write_chirp) == next_write_q[chirp_ctx]);
      assert ((ChirpWidth + 1)'(map_write_chirp) < ctx_chirps[chirp_ctx]);
      assert (map_write_buffer == ctx_buffer_q[chirp_ctx]);
    end
  end

  // End a frame once, after its last chirp is recorded
  always_ff @(posedge clk) begin
    if (rst_n && ctx_end) begin
      assert (ctx_open_q[ctx_end_ctx] && !ended_q[ctx_end_ctx]);
      assert (next_write_q[ctx_end_ctx] == ctx_chirps[ctx_end_ctx]);
    end
  end
`endif

`ifdef HR_FORMAL_FRAMES
  // Induction invariants of the frame order
  // They read the builder's close pointer and frame order and the readout's queue, walk and
  // pending frame end. Every open context is in exactly one phase: the builder's current frame,
  // its next frame, recorded whole with its frame end still in the readout, or ended.
  logic          [NumContexts-1:0]               is_current;
  logic          [NumContexts-1:0]               is_next;
  logic          [NumContexts-1:0]               write_pending;
  logic          [NumContexts-1:0][ChirpWidth:0] recorded;
  logic          [NumContexts-1:0][         2:0] end_count;
  logic          [NumContexts-1:0][         2:0] item_count;
  logic          [            2:0]               queue_fill;
  closed_chirp_t                                 queue_entry;
  closed_chirp_t                                 walk_entry;

  always_comb begin
    queue_fill = 3'(u_aligner.u_readout.fill_q);
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      is_current[ctx] = u_aligner.u_builder.cur_valid_q &&
          u_aligner.u_builder.cur_ctx_q == ContextWidth'(ctx);
      is_next[ctx] = u_aligner.u_builder.next_valid_q &&
          u_aligner.u_builder.next_ctx_q == ContextWidth'(ctx);
      write_pending[ctx] = map_write_valid && chirp_ctx == ContextWidth'(ctx);
      recorded[ctx] = next_write_q[ctx] + (ChirpWidth + 1)'(write_pending[ctx]);
      end_count[ctx] = 3'(u_aligner.u_readout.frame_end_q &&
                          u_aligner.u_readout.end_job_q.ctx == ContextWidth'(ctx)) +
          3'(ctx_end && ctx_end_ctx == ContextWidth'(ctx));
      item_count[ctx] = 3'(u_aligner.u_readout.frame_end_q &&
                           u_aligner.u_readout.end_job_q.ctx == ContextWidth'(ctx)) +
          3'(u_aligner.u_readout.walk_valid_q && u_aligner.u_readout.walk_ctx_q == ContextWidth'(ctx));
      for (int index = 0; index < 4; index++) begin
        queue_entry = u_aligner.u_readout.queue_q[2'(u_aligner.u_readout.read_pointer_q+2'(index))];
        if (3'(index) < queue_fill && queue_entry.ctx == ContextWidth'(ctx)) begin
          item_count[ctx] = item_count[ctx] + 1'b1;
          if (queue_entry.end_of_frame) begin
            end_count[ctx] = end_count[ctx] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (queue_fill <= 3'd4);
      assert (2'(u_aligner.u_readout.write_pointer_q - u_aligner.u_readout.read_pointer_q) ==
              2'(queue_fill));
      assert (!u_aligner.u_builder.next_valid_q || u_aligner.u_builder.cur_valid_q);
      assert (!(is_current[0] && is_next[0]) && !(is_current[1] && is_next[1]));
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (!ctx_open_q[ctx] || ctx_open_pulse_q[ctx]) begin
          assert (!is_current[ctx] && !is_next[ctx]);
          assert (end_count[ctx] == '0 && item_count[ctx] == '0 && !write_pending[ctx]);
        end else begin
          assert (ctx_tx_count_q[ctx] != '0);
          assert (ctx_trigger_q[ctx] <= ctx_chirps[ctx]);
          assert (u_aligner.u_builder.ctx_chirps_q[ctx] == ctx_chirps[ctx]);
          assert (u_aligner.u_builder.ctx_last_q[ctx] == ChirpWidth'(ctx_chirps[ctx] - 1'b1));
          assert (u_aligner.u_builder.ctx_buffer_q[ctx] == ctx_buffer_q[ctx]);
`ifdef HR_FORMAL_FREE_READOUT
          assert ((&ctx_eof_q[ctx]) == ended_q[ctx] && (|ctx_eof_q[ctx]) == ended_q[ctx]);
`else
          assert (ctx_eof_q[ctx] == '0 || ended_q[ctx]);
`endif
          if (is_current[ctx]) begin
            assert (recorded[ctx] == (ChirpWidth + 1)'(u_aligner.u_builder.close_chirp_q));
            assert ((ChirpWidth + 1)'(u_aligner.u_builder.close_chirp_q) < ctx_chirps[ctx]);
            assert (end_count[ctx] == '0 && !ended_q[ctx]);
            if (write_pending[ctx]) begin
              assert ((ChirpWidth + 1)'(map_write_chirp) == next_write_q[ctx]);
            end
          end else if (is_next[ctx]) begin
            assert (recorded[ctx] == '0 && end_count[ctx] == '0 && item_count[ctx] == '0);
            assert (!ended_q[ctx]);
          end else begin
            assert (recorded[ctx] == ctx_chirps[ctx]);
            assert (end_count[ctx] == (ended_q[ctx] ? 3'd0 : 3'd1));
            if (ended_q[ctx]) begin
              assert (item_count[ctx] == '0);
            end
            if (write_pending[ctx]) begin
              assert ((ChirpWidth + 1)'(map_write_chirp) == next_write_q[ctx]);
            end
          end
        end
      end
    end
  end

  // Keep the frames in sequence from the walk through the queue to the builder
  // A frame's entries are contiguous, and only its end-of-frame entry may be followed by another
  // frame.
  logic                    chain_valid;
  logic                    chain_eof;
  logic [ContextWidth-1:0] chain_ctx;

  always_comb begin
    chain_valid = u_aligner.u_readout.walk_valid_q && !u_aligner.u_readout.frame_end_q;
    chain_eof   = 1'b0;
    chain_ctx   = u_aligner.u_readout.walk_ctx_q;
    for (int index = 0; index < 4; index++) begin
      walk_entry = u_aligner.u_readout.queue_q[2'(u_aligner.u_readout.read_pointer_q+2'(index))];
      if (3'(index) < queue_fill) begin
        if (rst_n && chain_valid && !chain_eof) begin
          assert (walk_entry.ctx == chain_ctx);
        end
        chain_valid = 1'b1;
        chain_eof   = walk_entry.end_of_frame;
        chain_ctx   = walk_entry.ctx;
      end
    end
    if (rst_n && chain_valid && !chain_eof) begin
      assert (u_aligner.u_builder.cur_valid_q && u_aligner.u_builder.cur_ctx_q == chain_ctx);
    end
  end

`endif

`ifdef HR_FORMAL_ORDER
  // Reach the record of a second chirp
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (map_write_valid && ChirpWidth'(map_write_chirp) == ChirpWidth'(1));
    end
  end
`endif

`ifdef HR_FORMAL_RECEIVED
  // Record the watched fragment as received only when it was delivered whole and good
  // That each chirp is recorded exactly once is the order task's property.
  always_ff @(posedge clk) begin
    if (rst_n && watch_live_q) begin
      assert (watch_writes_q <= 2'd1);
      if (watch_write && map_write_bits[watch_mmic_q]) begin
        assert (watch_delivered_q);
      end
    end
  end
`endif

`ifdef HR_FORMAL_SLOTS
  // Fragment of each port, and the last one whose trailer was written
  logic [NUM_MMIC-1:0][ContextWidth-1:0] frag_ctx_q;
  logic [NUM_MMIC-1:0][  ChirpWidth-1:0] frag_chirp_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] pipe_ctx_q;
  logic [NUM_MMIC-1:0][  ChirpWidth-1:0] pipe_chirp_q;
  logic [NUM_MMIC-1:0]                   pipe_good_q;
  logic [NUM_MMIC-1:0]                   trailer_end;

  always_ff @(posedge clk) begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (beat_fire[mmic] && frag_beat[mmic].kind == BeatHeader) begin
        frag_ctx_q[mmic]   <= frag_beat[mmic].ctx;
        frag_chirp_q[mmic] <= frag_beat[mmic].chirp;
      end
      if (trailer_end[mmic]) begin
        pipe_ctx_q[mmic]   <= frag_ctx_q[mmic];
        pipe_chirp_q[mmic] <= frag_chirp_q[mmic];
        pipe_good_q[mmic]  <= frag_beat[mmic].good && payload_q[mmic] == CountWidth'(Samples);
      end
    end
  end

  // Distance of a chirp from the builder's oldest unclosed one, negative once closed
  function automatic distance_t chirp_distance(input logic [ContextWidth-1:0] ctx,
                                               input logic [ChirpWidth-1:0] chirp);
    if (is_current[ctx]) begin
      return distance_t'(chirp) - distance_t'(u_aligner.u_builder.close_chirp_q);
    end else if (is_next[ctx]) begin
      return distance_t'(ctx_chirps[u_aligner.u_builder.cur_ctx_q]) -
          distance_t'(u_aligner.u_builder.close_chirp_q) + distance_t'(chirp);
    end
    return '1;
  endfunction

  // Slot state of the builder against the chirps it holds
  localparam int unsigned OpenCountWidth = 2;

  logic [   SlotWidth-1:0] close_slot;
  logic [OpenCountWidth:0] open_count;
  logic [RingSlots-1:0][SlotWidth-1:0] slot_distance;

  assign close_slot = u_aligner.u_builder.close_slot_q;
  assign open_count = (OpenCountWidth + 1)'(u_aligner.u_builder.open_count_q);

  logic [RingSlots-1:0][ContextWidth-1:0] slot_ctx;
  logic [RingSlots-1:0][  ChirpWidth-1:0] slot_chirp;

  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      slot_chirp[slot] = u_aligner.u_builder.close_chirp_q + ChirpWidth'(slot_distance[slot]);
      slot_ctx[slot]   = u_aligner.u_builder.cur_ctx_q;
      if ((ChirpWidth + 1)'(slot_chirp[slot]) >= ctx_chirps[u_aligner.u_builder.cur_ctx_q]) begin
        slot_chirp[slot] = slot_chirp[slot] - ChirpWidth'(ctx_chirps[u_aligner.u_builder.cur_ctx_q]);
        slot_ctx[slot] = u_aligner.u_builder.next_ctx_q;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      slot_distance[slot] = SlotWidth'(slot) >= close_slot ? SlotWidth'(slot) - close_slot :
          SlotWidth'(slot) + SlotWidth'(RingSlots) - close_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (close_slot < SlotWidth'(RingSlots));
      assert (open_count <= 3'(RingSlots));
      assert (open_count == '0 || u_aligner.u_builder.cur_valid_q);
      assert (!u_aligner.u_builder.close_complete_q ||
              (open_count != '0 && &u_aligner.u_builder.ended_q[close_slot]));
      assert (!u_aligner.u_builder.cur_valid_q ||
              ((ChirpWidth + 2)'(u_aligner.u_builder.close_chirp_q) + (ChirpWidth + 2)'(open_count) <=
              (ChirpWidth + 2)'(ctx_chirps[u_aligner.u_builder.cur_ctx_q]) +
              (u_aligner.u_builder.next_valid_q ?
               (ChirpWidth + 2)'(ctx_chirps[u_aligner.u_builder.next_ctx_q]) : '0)));
      for (int slot = 0; slot < RingSlots; slot++) begin
        assert (u_aligner.u_builder.slot_open_q[slot] == (3'(slot_distance[slot]) < open_count));
        if (u_aligner.u_builder.slot_open_q[slot]) begin
          assert (u_aligner.u_builder.slot_busy_q[slot]);
          assert (u_aligner.u_builder.slot_ctx_q[slot] ==
                  ((ChirpWidth + 2)'(u_aligner.u_builder.close_chirp_q) +
                   (ChirpWidth + 2)'(slot_distance[slot]) <
                   (ChirpWidth + 2)'(ctx_chirps[u_aligner.u_builder.cur_ctx_q]) ?
                   u_aligner.u_builder.cur_ctx_q : u_aligner.u_builder.next_ctx_q));
          for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
            assert (!u_aligner.u_builder.ended_q[slot][mmic] ||
                    u_aligner.u_builder.seen_q[slot][mmic]);
            if (u_aligner.u_builder.seen_q[slot][mmic]) begin
              assert (has_last_q[mmic][slot_ctx[slot]] &&
                      last_chirp_q[mmic][slot_ctx[slot]] >= slot_chirp[slot]);
            end
          end
        end
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_q[ctx] && !ctx_open_pulse_q[ctx]) begin
          assert (u_aligner.u_builder.builder_readout_params_q[ctx].log2_samples ==
                  Log2LenWidth'(Log2Samples));
        end
      end
    end
  end

  // Hold every busy slot in exactly one place: open, queued, in the lanes or being released
  logic          [RingSlots-1:0][2:0] slot_users;
  closed_chirp_t                      slot_entry;

  always_comb begin
    for (int slot = 0; slot < RingSlots; slot++) begin
      slot_users[slot] = 3'(u_aligner.u_builder.slot_open_q[slot]) +
          3'(u_aligner.u_readout.held_q && u_aligner.u_readout.held_slot_q == SlotWidth'(slot)) +
          3'(u_aligner.u_readout.readout_builder_free_q &&
             u_aligner.u_readout.readout_builder_free_slot_q == SlotWidth'(slot));
      for (int index = 0; index < 4; index++) begin
        slot_entry = u_aligner.u_readout.queue_q[2'(u_aligner.u_readout.read_pointer_q+2'(index))];
        if (rst_n && slot == 0 && 3'(index) < queue_fill && slot_entry.opened) begin
          assert (slot_entry.slot < SlotWidth'(RingSlots));
        end
        if (3'(index) < queue_fill && slot_entry.opened && slot_entry.slot == SlotWidth'(slot)) begin
          slot_users[slot] = slot_users[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        assert (slot_users[slot] <= 3'd1);
        assert (u_aligner.u_builder.slot_busy_q[slot] == (slot_users[slot] == 3'd1));
      end
      assert (!u_aligner.u_readout.held_q || u_aligner.u_readout.held_slot_q < SlotWidth'(RingSlots));
      assert (!u_aligner.u_readout.held_q || u_aligner.u_readout.busy_q);
    end
  end

  // Port state against its stream and the builder
  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_port_check
    logic      [1:0] mode;
    logic            deciding;
    distance_t       frag_distance;
    distance_t       pipe_distance;
    distance_t       pend_distance;
    logic            frag_live;
    logic            pipe_live;

    assign trailer_end[mmic] = u_aligner.g_mmic[mmic].u_port.trailer_end;
    assign mode = u_aligner.g_mmic[mmic].u_port.mode_q;
    assign deciding = mode == 2'd1;
    assign frag_distance = chirp_distance(frag_ctx_q[mmic], frag_chirp_q[mmic]);
    assign pipe_distance = chirp_distance(pipe_ctx_q[mmic], pipe_chirp_q[mmic]);
    assign pend_distance = u_aligner.u_builder.dist_q[mmic];
    assign pipe_live = u_aligner.g_mmic[mmic].u_port.mean_busy_q ||
        u_aligner.g_mmic[mmic].u_port.mean_last_q || u_aligner.g_mmic[mmic].u_port.port_builder_end_q;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert ((mode == 2'd0) == !in_frag_q[mmic]);
        assert (!(held_q[mmic] && frag_beat[mmic].kind == BeatHeader));
        assert (!u_aligner.g_mmic[mmic].u_port.collect_full_q ||
                (in_frag_q[mmic] && int'(payload_q[mmic]) == WordSamples));
        assert (deciding == (u_aligner.g_mmic[mmic].u_port.port_builder_request_q ||
                             u_aligner.u_builder.pend_q[mmic]));
        assert (!(u_aligner.g_mmic[mmic].u_port.port_builder_request_q &&
                  u_aligner.u_builder.pend_q[mmic]));
        if (deciding || mode == 2'd2) begin
          assert (u_aligner.g_mmic[mmic].u_port.beat_count_q == 5'(payload_q[mmic]));
          assert (!u_aligner.g_mmic[mmic].u_port.excess_q);
        end
        if (u_aligner.g_mmic[mmic].u_port.port_builder_request_q) begin
          assert (u_aligner.g_mmic[mmic].u_port.port_builder_ctx_q == frag_ctx_q[mmic]);
          assert (u_aligner.g_mmic[mmic].u_port.port_builder_chirp_q == frag_chirp_q[mmic]);
        end
        if (u_aligner.u_builder.pend_q[mmic]) begin
          assert (u_aligner.u_builder.pend_ctx_q[mmic] == frag_ctx_q[mmic]);
          assert (pend_distance == frag_distance || (pend_distance < 0 && frag_distance < 0));
        end
        if (mode == 2'd2) begin
          assert (u_aligner.g_mmic[mmic].u_port.frag_log2_samples_q == Log2LenWidth'(Log2Samples));
          assert (frag_distance >= 0 && frag_distance < distance_t'(open_count));
          assert (u_aligner.g_mmic[mmic].u_port.frag_slot_q == slot_ahead(
              close_slot, SlotWidth'(frag_distance)
          ));
          assert (u_aligner.u_builder.seen_q[u_aligner.g_mmic[mmic].u_port.frag_slot_q][mmic]);
          assert (!u_aligner.u_builder.ended_q[u_aligner.g_mmic[mmic].u_port.frag_slot_q][mmic]);
        end
        if (pipe_live) begin
          assert (pipe_distance >= 0 && pipe_distance < distance_t'(open_count));
          assert (u_aligner.g_mmic[mmic].u_port.mean_slot_q == slot_ahead(
              close_slot, SlotWidth'(pipe_distance)
          ));
          assert (u_aligner.g_mmic[mmic].u_port.mean_good_q == pipe_good_q[mmic]);
          assert (u_aligner.u_builder.seen_q[u_aligner.g_mmic[mmic].u_port.mean_slot_q][mmic]);
          assert (!u_aligner.u_builder.ended_q[u_aligner.g_mmic[mmic].u_port.mean_slot_q][mmic]);
          assert (u_aligner.g_mmic[mmic].u_port.mean_busy_q +
                  u_aligner.g_mmic[mmic].u_port.mean_last_q +
                  u_aligner.g_mmic[mmic].u_port.port_builder_end_q == 2'd1);
        end
        if (in_frag_q[mmic] && has_last_q[mmic][frag_ctx_q[mmic]]) begin
          assert (last_chirp_q[mmic][frag_ctx_q[mmic]] == frag_chirp_q[mmic]);
        end
        if (deciding || mode == 2'd2) begin
          assert (has_last_q[mmic][frag_ctx_q[mmic]]);
        end
        if ((deciding || mode == 2'd2) &&
            (is_current[frag_ctx_q[mmic]] || is_next[frag_ctx_q[mmic]])) begin
          assert ((ChirpWidth + 1)'(frag_chirp_q[mmic]) < ctx_chirps[frag_ctx_q[mmic]]);
        end
        if (pipe_live) begin
          assert ((ChirpWidth + 1)'(pipe_chirp_q[mmic]) < ctx_chirps[pipe_ctx_q[mmic]]);
          assert (has_last_q[mmic][pipe_ctx_q[mmic]] &&
                  last_chirp_q[mmic][pipe_ctx_q[mmic]] >= pipe_chirp_q[mmic]);
          if (in_frag_q[mmic] && frag_ctx_q[mmic] == pipe_ctx_q[mmic]) begin
            assert (frag_chirp_q[mmic] > pipe_chirp_q[mmic]);
          end
        end
        if (u_aligner.g_mmic[mmic].u_port.port_builder_end_q) begin
          assert (u_aligner.g_mmic[mmic].u_port.port_builder_end_slot_q ==
                  u_aligner.g_mmic[mmic].u_port.mean_slot_q);
          assert (u_aligner.g_mmic[mmic].u_port.port_builder_end_good_q == pipe_good_q[mmic]);
        end
        if (watch_in_frag_q && watch_mmic_q == MmicWidth'(mmic)) begin
          assert (watch_valid_q && in_frag_q[mmic] && frag_ctx_q[mmic] == watch_ctx_q &&
                  frag_chirp_q[mmic] == watch_chirp_q);
          assert (!watch_delivered_q);
          if (!watch_live_q) begin
            assert (mode != 2'd2 && !u_aligner.g_mmic[mmic].u_port.port_builder_request_q);
            assert (!u_aligner.u_builder.pend_q[mmic] || pend_distance < 0);
          end
        end
        if (watch_live_q && watch_mmic_q == MmicWidth'(mmic)) begin
          if (!watch_in_frag_q && in_frag_q[mmic] && frag_ctx_q[mmic] == watch_ctx_q) begin
            assert (frag_chirp_q[mmic] != watch_chirp_q);
          end
          if (pipe_live && pipe_ctx_q[mmic] == watch_ctx_q && pipe_chirp_q[mmic] == watch_chirp_q) begin
            assert (!watch_in_frag_q && watch_delivered_q == pipe_good_q[mmic]);
          end
        end
      end
    end
  end

  // Keep the watched fragment's slot bits and map writes in step with its delivery
  distance_t                 watch_distance;
  logic      [SlotWidth-1:0] watch_slot;

  assign watch_distance = chirp_distance(watch_ctx_q, watch_chirp_q);
  assign watch_slot = slot_ahead(close_slot, SlotWidth'(watch_distance));

  always_ff @(posedge clk) begin
    if (rst_n && !watch_valid_q) begin
      assert (!watch_live_q && !watch_in_frag_q && !watch_delivered_q && watch_writes_q == '0);
    end
    if (rst_n && watch_live_q) begin
      assert (!(watch_in_frag_q && watch_delivered_q));
      assert (has_last_q[watch_mmic_q][watch_ctx_q] &&
              last_chirp_q[watch_mmic_q][watch_ctx_q] >= watch_chirp_q);
      if (is_current[watch_ctx_q] || is_next[watch_ctx_q]) begin
        assert ((ChirpWidth + 1)'(watch_chirp_q) < ctx_chirps[watch_ctx_q]);
      end
      if (watch_writes_q != '0) begin
        assert (watch_writes_q == 2'd1 && next_write_q[watch_ctx_q] > (ChirpWidth + 1)'(watch_chirp_q));
      end
      if (watch_distance >= 0 && watch_distance < distance_t'(open_count) &&
          u_aligner.u_builder.ended_q[watch_slot][watch_mmic_q]) begin
        assert (!watch_in_frag_q);
        assert (!u_aligner.u_builder.good_q[watch_slot][watch_mmic_q] || watch_delivered_q);
      end
    end
  end
`endif

`ifdef HR_FORMAL_RING
  // Reach a watched ring write
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_aligner.port_bank_write[watch_mmic_q] && u_aligner.port_bank_data[watch_mmic_q][0]);
    end
  end

  // Ring slot numbering of the builder against the sequence of the contexts
  always_ff @(posedge clk) begin
    if (rst_n && ctx_open_pulse_q == '0) begin
      if (!u_aligner.u_builder.cur_valid_q) begin
        assert (next_base_q == close_slot);
      end else begin
        assert (close_slot == chirp_slot(
            ctx_base_q[u_aligner.u_builder.cur_ctx_q], u_aligner.u_builder.close_chirp_q
        ));
        if (u_aligner.u_builder.next_valid_q) begin
          assert (ctx_base_q[u_aligner.u_builder.next_ctx_q] == chirp_slot(
              ctx_base_q[u_aligner.u_builder.cur_ctx_q],
              ChirpWidth'(ctx_chirps[u_aligner.u_builder.cur_ctx_q])
          ));
          assert (next_base_q == chirp_slot(
              ctx_base_q[u_aligner.u_builder.next_ctx_q],
              ChirpWidth'(ctx_chirps[u_aligner.u_builder.next_ctx_q])
          ));
        end else begin
          assert (next_base_q == chirp_slot(
              ctx_base_q[u_aligner.u_builder.cur_ctx_q],
              ChirpWidth'(ctx_chirps[u_aligner.u_builder.cur_ctx_q])
          ));
        end
      end
    end
  end

  // Watched bits in each port's word buffers
  logic [NUM_MMIC-1:0]                   hold_watched_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] hold_ctx_q;
  logic [NUM_MMIC-1:0][  ChirpWidth-1:0] hold_chirp_q;

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_ring_check
    logic      frag_watched;
    logic      move;
    distance_t hold_distance;

    assign frag_watched = watch_in_frag_q && watch_mmic_q == MmicWidth'(mmic);
    assign move = u_aligner.g_mmic[mmic].u_port.move_now;
    assign hold_distance = chirp_distance(hold_ctx_q[mmic], hold_chirp_q[mmic]);

    always_ff @(posedge clk) begin
      if (move) begin
        hold_watched_q[mmic] <= frag_watched;
        hold_ctx_q[mmic]     <= frag_ctx_q[mmic];
        hold_chirp_q[mmic]   <= frag_chirp_q[mmic];
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (u_aligner.g_mmic[mmic].u_port.collect_full_q) begin
          assert (in_frag_q[mmic] && payload_q[mmic] == CountWidth'(Samples));
        end
        if (in_frag_q[mmic] && (g_port_check[mmic].deciding || g_port_check[mmic].mode == 2'd2)) begin
          for (int rx = 0; rx < RxPerMmic; rx++) begin
            for (int position = 0; position < WordSamples; position++) begin
              if (CountWidth'(position) < payload_q[mmic]) begin
                assert (u_aligner.g_mmic[mmic].u_port.collect_q[rx][position*32] == frag_watched);
              end
            end
          end
        end
        if (u_aligner.g_mmic[mmic].u_port.hold_count_q != '0) begin
          assert (u_aligner.g_mmic[mmic].u_port.hold_count_q <= 3'(RxPerMmic));
          assert (3'(u_aligner.g_mmic[mmic].u_port.hold_rx_q) +
                  u_aligner.g_mmic[mmic].u_port.hold_count_q == 3'(RxPerMmic));
          assert (hold_distance >= 0 && hold_distance < distance_t'(open_count));
          assert ((ChirpWidth + 1)'(hold_chirp_q[mmic]) < ctx_chirps[hold_ctx_q[mmic]]);
          assert (u_aligner.g_mmic[mmic].u_port.hold_slot_q == slot_ahead(
              close_slot, SlotWidth'(hold_distance)
          ));
          for (int rx = 0; rx < RxPerMmic; rx++) begin
            for (int position = 0; position < WordSamples; position++) begin
              assert (u_aligner.g_mmic[mmic].u_port.hold_q[rx][position*32] == hold_watched_q[mmic]);
            end
          end
          if (hold_watched_q[mmic]) begin
            assert (watch_live_q && watch_mmic_q == MmicWidth'(mmic) &&
                    hold_ctx_q[mmic] == watch_ctx_q && hold_chirp_q[mmic] == watch_chirp_q);
          end
        end
      end
    end
  end

  // Write the watched samples only into the watched chirp's slot, before that chirp is recorded
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (u_aligner.port_bank_write[mmic] && u_aligner.port_bank_data[mmic][0]) begin
          assert (watch_live_q && watch_mmic_q == MmicWidth'(mmic));
          assert (u_aligner.port_bank_address[mmic][BankAddrWidth-1-:SlotWidth] == chirp_slot(
              ctx_base_q[watch_ctx_q], watch_chirp_q
          ));
          assert (next_write_q[watch_ctx_q] <= (ChirpWidth + 1)'(watch_chirp_q));
        end
      end
    end
  end
`endif

`ifdef HR_FORMAL_LANE
  // Open one frame of two chirps and send fragments on MMIC 0 only in the cover task
  // A watched sample needs 25 cycles to reach its lane, and the full stimulus took more than
  // 12 minutes to reach 24 cycles. The induction task keeps the full stimulus.
`ifndef HR_FORMAL_SLOTS
  always_comb begin
    assume (!frame_start || !newest_valid_q);
    assume (open_tx_count == 2'd1);
    assume (!frag_valid[1]);
  end
`endif

  // Reach a watched sample on lane 0
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (item_fire[0] && item_watched[0] && item_bit[0]);
    end
  end

  // Read the watched samples out exactly where they belong, and only once it was recorded received
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (item_fire[lane] && lane_data[lane].kind == LaneSample) begin
          assert (item_bit[lane] == item_watched[lane]);
          if (item_watched[lane]) begin
            assert (watch_writes_q == 2'd1 && watch_received_q);
          end
        end
        if (item_fire[lane] && item_past_watch[lane] &&
            (lane == int'(watch_mmic_q) / MmicPerLane)) begin
          assert (watch_items_q[lane] ==
                  (watch_received_q ? ItemWidth'(RxPerMmic * Samples) : ItemWidth'(0)));
        end
      end
    end
  end

`ifdef HR_FORMAL_SLOTS
  // Induction invariants of the lane readout
  // They follow the watched flag from the port's word buffers through the ring rows, the readout
  // queue and each lane's job, read, word queue and output register, and count the watched
  // samples still on their way.
  localparam int unsigned WordBits = BankAddrWidth - SlotWidth - RxIndexWidth;
  localparam int unsigned Stages = 7;
  localparam int unsigned ChirpSamples = RxPerMmic * Samples;

  function automatic logic watched(input logic [ContextWidth-1:0] ctx,
                                   input logic [ChirpWidth-1:0] chirp,
                                   input logic [MmicWidth-1:0] mmic);
    return watch_live_q && ctx == watch_ctx_q && chirp == watch_chirp_q && mmic == watch_mmic_q;
  endfunction

  function automatic logic flags_are(input logic [RingWordWidth-1:0] word, input logic flag);
    logic same;
    same = 1'b1;
    for (int position = 0; position < WordSamples; position++) begin
      if (word[position*SampleBits] != flag) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  // Flag bits of the ring rows of every bank
  logic [NUM_MMIC-1:0][RingSlots-1:0][RxPerMmic-1:0][RingWordWidth-1:0] ring_row;

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_ring_rows
    for (genvar slot = 0; slot < RingSlots; slot++) begin : g_slot
      for (genvar rx = 0; rx < RxPerMmic; rx++) begin : g_rx
        assign ring_row[mmic][slot][rx] = u_aligner.g_mmic[mmic].u_bank.u_ram.g_flops.storage_q[{
          SlotWidth'(slot), RxIndexWidth'(rx), WordBits'(0)
        }];
      end
    end
  end

  // Readout queue from its head
  closed_chirp_t [3:0] queued;

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      queued[index] = u_aligner.u_readout.queue_q[2'(u_aligner.u_readout.read_pointer_q+2'(index))];
    end
  end

  // Readout position against the watched chirp
  logic watch_passed;
  logic watch_queued;
  logic watch_queued_good;

  always_comb begin
    watch_passed = watch_live_q &&
        ((u_aligner.u_readout.walk_valid_q && u_aligner.u_readout.walk_ctx_q == watch_ctx_q &&
          u_aligner.u_readout.walk_chirp_q > watch_chirp_q) ||
         (ctx_end && ctx_end_ctx == watch_ctx_q) || ended_q[watch_ctx_q]);
    watch_queued = 1'b0;
    watch_queued_good = 1'b0;
    for (int index = 0; index < 4; index++) begin
      if (3'(index) < queue_fill && watch_live_q && queued[index].ctx == watch_ctx_q &&
          queued[index].chirp == watch_chirp_q) begin
        watch_queued = 1'b1;
        if (queued[index].opened && queued[index].good[watch_mmic_q]) begin
          watch_queued_good = 1'b1;
        end
      end
    end
  end

  // Ring rows that hold a fragment which may still be read
  logic [NUM_MMIC-1:0] hold_busy;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        for (int slot = 0; slot < RingSlots; slot++) begin
          if (u_aligner.u_builder.slot_open_q[slot] && u_aligner.u_builder.ended_q[slot][mmic] &&
              u_aligner.u_builder.good_q[slot][mmic]) begin
            for (int rx = 0; rx < RxPerMmic; rx++) begin
              assert (flags_are(
                  ring_row[mmic][slot][rx],
                  watched(
                      slot_ctx[slot], slot_chirp[slot], MmicWidth'(mmic))
              ));
            end
          end
        end
        for (int index = 0; index < 4; index++) begin
          if (3'(index) < queue_fill && queued[index].opened && queued[index].good[mmic]) begin
            for (int rx = 0; rx < RxPerMmic; rx++) begin
              assert (flags_are(
                  ring_row[mmic][queued[index].slot][rx],
                  watched(
                      queued[index].ctx, queued[index].chirp, MmicWidth'(mmic))
              ));
            end
          end
        end
      end
    end
  end

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_pin_check
    logic [2:0] age;
    logic [2:0] hold_count;

    assign hold_count = 3'(u_aligner.g_mmic[mmic].u_port.hold_count_q);
    assign hold_busy[mmic] = hold_count != '0;
    assign age = u_aligner.g_mmic[mmic].u_port.mean_busy_q ?
        3'(u_aligner.g_mmic[mmic].u_port.mean_rx_q) + 3'd1 :
        (u_aligner.g_mmic[mmic].u_port.mean_last_q ? 3'd5 : 3'd6);

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (g_port_check[mmic].pipe_live && in_frag_q[mmic]) begin
          assert (4'(payload_q[mmic]) + 4'd2 <= 4'(age));
        end
        if (u_aligner.g_mmic[mmic].u_port.collect_full_q) begin
          assert (u_aligner.g_mmic[mmic].u_port.collect_word_q == '0);
        end
        if (hold_busy[mmic]) begin
          assert (hold_watched_q[mmic] == watched(
              hold_ctx_q[mmic], hold_chirp_q[mmic], MmicWidth'(mmic)
          ));
          assert (u_aligner.u_builder.slot_open_q[u_aligner.g_mmic[mmic].u_port.hold_slot_q]);
          assert (!u_aligner.u_builder.ended_q[u_aligner.g_mmic[mmic].u_port.hold_slot_q][mmic]);
          assert (u_aligner.g_mmic[mmic].u_port.hold_word_q == '0);
          for (int rx = 0; rx < RxPerMmic; rx++) begin
            if (rx < int'(u_aligner.g_mmic[mmic].u_port.hold_rx_q)) begin
              assert (flags_are(
                  ring_row[mmic][u_aligner.g_mmic[mmic].u_port.hold_slot_q][rx],
                  hold_watched_q[mmic]
              ));
            end
          end
          if (g_port_check[mmic].pipe_live) begin
            assert (u_aligner.g_mmic[mmic].u_port.mean_busy_q);
            assert (hold_count + 3'(u_aligner.g_mmic[mmic].u_port.mean_rx_q) <= 3'(RxPerMmic));
            assert (hold_ctx_q[mmic] == pipe_ctx_q[mmic] && hold_chirp_q[mmic] == pipe_chirp_q[mmic]);
            assert (u_aligner.g_mmic[mmic].u_port.hold_slot_q ==
                    u_aligner.g_mmic[mmic].u_port.mean_slot_q);
          end else begin
            assert (in_frag_q[mmic] && payload_q[mmic] == CountWidth'(Samples));
            assert (g_port_check[mmic].mode == 2'd2);
            assert (u_aligner.g_mmic[mmic].u_port.hold_slot_q == u_aligner.g_mmic[mmic].u_port.frag_slot_q);
            assert (hold_ctx_q[mmic] == frag_ctx_q[mmic] && hold_chirp_q[mmic] == frag_chirp_q[mmic]);
          end
        end
        if (g_port_check[mmic].mode == 2'd1 && payload_q[mmic] == CountWidth'(Samples)) begin
          assert (u_aligner.g_mmic[mmic].u_port.collect_full_q);
        end
        if (g_port_check[mmic].mode == 2'd2 && payload_q[mmic] == CountWidth'(Samples) &&
            !u_aligner.g_mmic[mmic].u_port.collect_full_q) begin
          assert (u_aligner.g_mmic[mmic].u_port.hold_slot_q == u_aligner.g_mmic[mmic].u_port.frag_slot_q);
          assert (hold_ctx_q[mmic] == frag_ctx_q[mmic] && hold_chirp_q[mmic] == frag_chirp_q[mmic]);
          for (int rx = 0; rx < RxPerMmic; rx++) begin
            if (!hold_busy[mmic] || rx < int'(u_aligner.g_mmic[mmic].u_port.hold_rx_q)) begin
              assert (flags_are(
                  ring_row[mmic][u_aligner.g_mmic[mmic].u_port.frag_slot_q][rx],
                  watched(
                      frag_ctx_q[mmic], frag_chirp_q[mmic], MmicWidth'(mmic))
              ));
            end
          end
        end
        if (g_port_check[mmic].pipe_live && u_aligner.g_mmic[mmic].u_port.mean_good_q) begin
          for (int rx = 0; rx < RxPerMmic; rx++) begin
            if (!hold_busy[mmic] || rx < int'(u_aligner.g_mmic[mmic].u_port.hold_rx_q)) begin
              assert (flags_are(
                  ring_row[mmic][u_aligner.g_mmic[mmic].u_port.mean_slot_q][rx],
                  watched(
                      pipe_ctx_q[mmic], pipe_chirp_q[mmic], MmicWidth'(mmic))
              ));
            end
          end
        end
      end
    end
  end

  // Readout queue and walk against the records and the watched chirp

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_aligner.u_readout.walk_valid_q) begin
        assert ((ChirpWidth + 1)'(u_aligner.u_readout.walk_chirp_q) <=
                next_write_q[u_aligner.u_readout.walk_ctx_q]);
      end
      if (u_aligner.u_readout.frame_end_q) begin
        assert (u_aligner.u_readout.busy_q && u_aligner.u_readout.walk_valid_q &&
                u_aligner.u_readout.end_job_q.ctx == u_aligner.u_readout.walk_ctx_q);
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_end && ctx_end_ctx == ContextWidth'(ctx)) begin
          assert (item_count[ctx] == '0);
        end
      end
      if (queue_fill != '0 && u_aligner.u_readout.walk_valid_q && !u_aligner.u_readout.frame_end_q) begin
        assert (queued[0].chirp >= u_aligner.u_readout.walk_chirp_q);
      end
      for (int index = 0; index < 4; index++) begin
        if (index < 3 && 3'(index + 1) < queue_fill && !queued[index].end_of_frame) begin
          assert (queued[index+1].chirp > queued[index].chirp);
        end
        if (3'(index) < queue_fill) begin
          assert ((ChirpWidth + 1)'(queued[index].chirp) < recorded[queued[index].ctx]);
          assert (queued[index].opened || queued[index].end_of_frame);
          if (queued[index].end_of_frame) begin
            assert ((ChirpWidth + 1)'(queued[index].chirp) + 1'b1 == ctx_chirps[queued[index].ctx]);
          end
        end
        for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
          if (3'(index) < queue_fill && queued[index].opened && queued[index].good[mmic]) begin
            assert (has_last_q[mmic][queued[index].ctx] &&
                    last_chirp_q[mmic][queued[index].ctx] >= queued[index].chirp);
          end
        end
      end
      if (watch_writes_q == '0) begin
        assert (!watch_received_q);
      end
      if (watch_live_q) begin
        if (watch_writes_q == '0 && !watch_write) begin
          assert (!watch_queued_good);
        end
        if (watch_queued) begin
          assert (!watch_passed);
        end
        if (!watch_passed && watch_writes_q == 2'd1) begin
          assert (watch_queued_good == watch_received_q);
        end
        if (!watch_passed && watch_write) begin
          assert (watch_writes_q == '0 && watch_queued_good == map_write_bits[watch_mmic_q]);
        end
        if (watch_passed) begin
          assert (next_write_q[watch_ctx_q] > (ChirpWidth + 1)'(watch_chirp_q));
        end
        if (ctx_open_q[watch_ctx_q] && !ctx_open_pulse_q[watch_ctx_q]) begin
          assert ((ChirpWidth + 1)'(watch_chirp_q) < ctx_chirps[watch_ctx_q]);
        end
      end else begin
        assert (!watch_queued);
      end
    end
  end

  // Stages of each lane, oldest first: output register, word queue, ring read and job
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    logic       [   Stages-1:0]                   stage_valid;
    logic       [   Stages-1:0][             1:0] stage_kind;
    logic       [   Stages-1:0][ContextWidth-1:0] stage_ctx;
    logic       [   Stages-1:0][  ChirpWidth-1:0] stage_chirp;
    logic       [   Stages-1:0][   MmicWidth-1:0] stage_mmic;
    logic       [   Stages-1:0]                   stage_flags_ok;
    logic       [   Stages-1:0][             5:0] stage_items;
    logic       [   Stages-1:0]                   stage_watched;
    logic       [   Stages-1:0]                   stage_past;
    logic       [          6:0]                   remaining;
    logic       [          2:0]                   fill;
    lane_word_t                                   entry;
    lane_job_t                                    job;
    logic       [          1:0]                   state;
    logic       [MmicWidth-1:0]                   job_mmic;

    assign fill = 3'(u_aligner.g_lane[lane].u_lane.fill_q);
    assign job = u_aligner.g_lane[lane].u_lane.job_q;
    assign state = u_aligner.g_lane[lane].u_lane.state_q;
    assign job_mmic = MmicWidth'(lane * MmicPerLane) + MmicWidth'(u_aligner.g_lane[lane].u_lane.select_q);

    always_comb begin
      stage_valid    = '0;
      stage_kind     = '0;
      stage_ctx      = '0;
      stage_chirp    = '0;
      stage_mmic     = '0;
      stage_flags_ok = '1;
      stage_items    = '0;

      stage_valid[0] = lane_valid[lane];
      stage_kind[0]  = lane_data[lane].kind;
      stage_ctx[0]   = lane_data[lane].ctx;
      stage_chirp[0] = lane_data[lane].chirp;
      stage_mmic[0]  = MmicWidth'(lane_data[lane].rx / RxWidth'(RxPerMmic));
      if (lane_data[lane].kind == LaneSample) begin
        stage_flags_ok[0] = lane_data[lane].sample.i[0] ==
            watched(stage_ctx[0], stage_chirp[0], stage_mmic[0]);
        stage_items[0] = 6'd1;
      end

      for (int index = 0; index < 4; index++) begin
        entry = u_aligner.g_lane[lane].u_lane.fifo_q[
            2'(u_aligner.g_lane[lane].u_lane.read_pointer_q+2'(index))];
        stage_valid[1+index] = 3'(index) < fill;
        stage_kind[1+index] = entry.kind;
        stage_ctx[1+index] = entry.ctx;
        stage_chirp[1+index] = entry.chirp;
        stage_mmic[1+index] = MmicWidth'(entry.rx / RxWidth'(RxPerMmic));
        if (entry.kind == LaneSample) begin
          stage_flags_ok[1+index] =
              flags_are(entry.data, watched(entry.ctx, entry.chirp, stage_mmic[1+index]));
          stage_items[1+index] = index == 0 ?
              6'(WordSamples) - 6'(u_aligner.g_lane[lane].u_lane.position_q) : 6'(WordSamples);
        end
      end

      entry          = u_aligner.g_lane[lane].u_lane.pending_q;
      stage_valid[5] = u_aligner.g_lane[lane].u_lane.pending_valid_q;
      stage_kind[5]  = entry.kind;
      stage_ctx[5]   = entry.ctx;
      stage_chirp[5] = entry.chirp;
      stage_mmic[5]  = MmicWidth'(entry.rx / RxWidth'(RxPerMmic));
      if (entry.kind == LaneSample) begin
        stage_flags_ok[5] = flags_are(
          u_aligner.bank_lane_data[lane*MmicPerLane+int'(u_aligner.g_lane[lane].u_lane.pending_select_q)],
          watched(
            entry.ctx, entry.chirp, stage_mmic[5])
        );
        stage_items[5] = 6'(WordSamples);
      end

      stage_valid[6] = state != 2'd0;
      stage_kind[6]  = job.kind;
      stage_ctx[6]   = job.ctx;
      stage_chirp[6] = job.chirp;
      stage_mmic[6]  = job_mmic;
      if (job.kind == LaneSample) begin
        for (int rx = 0; rx < RxPerMmic; rx++) begin
          if (rx >= int'(u_aligner.g_lane[lane].u_lane.rx_q) && !flags_are(
                  ring_row[job_mmic][job.slot][rx], watched(job.ctx, job.chirp, job_mmic)
              )) begin
            stage_flags_ok[6] = 1'b0;
          end
        end
        stage_items[6] = 6'(WordSamples) * (6'(RxPerMmic) - 6'(u_aligner.g_lane[lane].u_lane.rx_q));
      end

      remaining = '0;
      for (int stage = 0; stage < Stages; stage++) begin
        stage_watched[stage] = stage_valid[stage] && stage_kind[stage] == LaneSample &&
            watched(stage_ctx[stage], stage_chirp[stage], stage_mmic[stage]);
        stage_past[stage] = stage_valid[stage] && watch_live_q && stage_ctx[stage] == watch_ctx_q &&
            (stage_kind[stage] == LaneEndFrame || stage_chirp[stage] > watch_chirp_q);
        if (stage_watched[stage]) begin
          remaining = remaining + 7'(stage_items[stage]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        // Word queue bookkeeping
        assert (fill <= 3'd4);
        assert (2'(u_aligner.g_lane[lane].u_lane.write_pointer_q -
                   u_aligner.g_lane[lane].u_lane.read_pointer_q) == 2'(fill));
        assert (3'(u_aligner.g_lane[lane].u_lane.reserved_q) ==
                fill + 3'(u_aligner.g_lane[lane].u_lane.pending_valid_q));
        if (u_aligner.g_lane[lane].u_lane.position_q != '0) begin
          assert (fill != '0 && stage_kind[1] == LaneSample);
        end

        // Job against the readout
        if (!u_aligner.u_readout.busy_q) begin
          assert (state == 2'd0);
        end
        if (state != 2'd0) begin
          assert (u_aligner.u_readout.busy_q);
          assert (state == 2'd1 ? job.kind == LaneSample : job.kind != LaneSample);
          assert (job.ctx == u_aligner.u_readout.end_job_q.ctx &&
                  job.chirp == u_aligner.u_readout.end_job_q.chirp &&
                  job.slot == u_aligner.u_readout.end_job_q.slot);
          assert (u_aligner.g_lane[lane].u_lane.select_q == '0);
          if (job.kind == LaneSample) begin
            assert (job.word_last == '0 && u_aligner.g_lane[lane].u_lane.word_q == '0);
            assert (u_aligner.u_readout.held_q && u_aligner.u_readout.held_slot_q == job.slot);
            assert (job.mmic_mask != '0);
          end
          if (job.kind == LaneEndFrame) begin
            assert (!u_aligner.u_readout.held_q && !u_aligner.u_readout.frame_end_q &&
                    !u_aligner.u_readout.walk_valid_q);
            assert ((ctx_end && ctx_end_ctx == job.ctx) || ended_q[job.ctx]);
          end else begin
            assert (u_aligner.u_readout.walk_valid_q && u_aligner.u_readout.walk_ctx_q == job.ctx &&
                    (ChirpWidth + 1)'(u_aligner.u_readout.walk_chirp_q) ==
                    (ChirpWidth + 1)'(job.chirp) + 1'b1);
          end
        end

        // Flags, order and frame ends of the stages
        for (int stage = 0; stage < Stages; stage++) begin
          if (stage_valid[stage]) begin
            assert (stage_flags_ok[stage]);
            assert (ctx_open_q[stage_ctx[stage]] && !ctx_eof_q[stage_ctx[stage]][lane]);
            assert (int'(stage_mmic[stage]) / MmicPerLane == lane);
            if (stage_kind[stage] == LaneEndFrame) begin
              assert (ended_q[stage_ctx[stage]] || (ctx_end && ctx_end_ctx == stage_ctx[stage]));
            end
            assert (stage_kind[stage] != 2'd3);
            if (stage_kind[stage] != LaneEndFrame) begin
              assert ((u_aligner.u_readout.walk_valid_q &&
                       u_aligner.u_readout.walk_ctx_q == stage_ctx[stage] &&
                       u_aligner.u_readout.walk_chirp_q > stage_chirp[stage]) ||
                      (ctx_end && ctx_end_ctx == stage_ctx[stage]) || ended_q[stage_ctx[stage]]);
            end
            if (stage_past[stage]) begin
              assert (watch_passed);
            end
            if (stage_watched[stage]) begin
              assert (watch_writes_q == 2'd1 && watch_received_q);
            end
            if (stage_kind[stage] == LaneSample) begin
              assert (has_last_q[stage_mmic[stage]][stage_ctx[stage]] &&
                      last_chirp_q[stage_mmic[stage]][stage_ctx[stage]] >= stage_chirp[stage]);
            end
            for (int later = stage + 1; later < Stages; later++) begin
              if (stage_valid[later]) begin
                if (stage_past[stage]) begin
                  assert (!stage_watched[later]);
                end
                if (stage_kind[stage] == LaneEndFrame) begin
                  assert (stage_ctx[later] != stage_ctx[stage]);
                end
              end
            end
          end
        end
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (ctx_open_q[ctx] && !ctx_open_pulse_q[ctx] && !ctx_eof_q[ctx][lane] &&
              (ended_q[ctx] || (ctx_end && ctx_end_ctx == ContextWidth'(ctx)))) begin
            assert ((stage_valid[0] && stage_kind[0] == LaneEndFrame && stage_ctx[0] == ContextWidth'(ctx)) ||
                    (stage_valid[1] && stage_kind[1] == LaneEndFrame && stage_ctx[1] == ContextWidth'(ctx)) ||
                    (stage_valid[2] && stage_kind[2] == LaneEndFrame && stage_ctx[2] == ContextWidth'(ctx)) ||
                    (stage_valid[3] && stage_kind[3] == LaneEndFrame && stage_ctx[3] == ContextWidth'(ctx)) ||
                    (stage_valid[4] && stage_kind[4] == LaneEndFrame && stage_ctx[4] == ContextWidth'(ctx)) ||
                    (stage_valid[5] && stage_kind[5] == LaneEndFrame && stage_ctx[5] == ContextWidth'(ctx)) ||
                    (stage_valid[6] && stage_kind[6] == LaneEndFrame && stage_ctx[6] == ContextWidth'(ctx)));
          end
        end

        // Watched samples counted out and still on their way
        if (!watch_valid_q || lane != int'(watch_mmic_q) / MmicPerLane || !watch_passed) begin
          assert (remaining == '0);
          if (!watch_valid_q || lane != int'(watch_mmic_q) / MmicPerLane ||
              (watch_live_q && !watch_passed)) begin
            assert (watch_items_q[lane] == '0);
          end
        end
        if (watch_passed && lane == int'(watch_mmic_q) / MmicPerLane) begin
          assert (7'(watch_items_q[lane]) + remaining ==
                  (watch_received_q ? 7'(ChirpSamples) : 7'd0));
        end
      end
    end
  end
`endif
`endif

`ifdef HR_FORMAL_DEADLINE
  // Hold the checked chirp and MMIC
  logic [  ChirpWidth-1:0] deadline_chirp_q;
  logic [ContextWidth-1:0] deadline_ctx_q;
  logic [   MmicWidth-1:0] deadline_mmic_q;

  always_ff @(posedge clk) begin
    deadline_chirp_q <= deadline_chirp;
    deadline_ctx_q   <= deadline_ctx;
    deadline_mmic_q  <= deadline_mmic;
  end

  // Run one frame of two chirps with the longest frame-end timeout
  // A frame-end close is outside the rule, and a frame of two chirps has no chirp three places
  // later, so no close by a later chirp can occur.
  always_comb begin
    assume (!frame_start || !newest_valid_q);
    assume (open_tx_count == 2'd1);
    assume (open_frame_timeout == '1);
    assume (deadline_mmic < MmicWidth'(NUM_MMIC));
    if (!init_q) begin
      assume (deadline_chirp == deadline_chirp_q && deadline_ctx == deadline_ctx_q &&
              deadline_mmic == deadline_mmic_q);
    end
  end

  // Earliest header stamp of the checked chirp or a later one in the sequence
  // Every frame in the checked context starts over.
  logic                     first_valid_q;
  logic [DeadlineWidth-1:0] first_stamp_q;
  logic [     NUM_MMIC-1:0] counts;

  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      counts[mmic] = beat_fire[mmic] && frag_beat[mmic].kind == BeatHeader &&
          ((frag_beat[mmic].ctx == deadline_ctx_q && frag_beat[mmic].chirp >= deadline_chirp_q) ||
           (frag_beat[mmic].ctx != deadline_ctx_q && frag_beat[mmic].ctx == newest_q));
    end
  end

  // Keep the earliest of the headers taken in one cycle
  logic                     first_valid_d;
  logic [DeadlineWidth-1:0] first_stamp_d;

  always_comb begin
    first_valid_d = first_valid_q;
    first_stamp_d = first_stamp_q;
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (counts[mmic] && (!first_valid_d || stamp_before(
              DeadlineWidth'(frag_beat[mmic].stamp), first_stamp_d
          ))) begin
        first_valid_d = 1'b1;
        first_stamp_d = DeadlineWidth'(frag_beat[mmic].stamp);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_stamp_q <= '0;
    end else if (ctx_open_pulse_q[deadline_ctx_q]) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= first_valid_d;
      first_stamp_q <= first_stamp_d;
    end
  end

  // Follow the checked fragment on its own port
  logic                           checked_in_frag_q;
  logic                           checked_delivered_q;
  logic       [DeadlineWidth-1:0] checked_trailer_q;
  frag_beat_t                     checked_beat;
  logic                           checked_fire;

  assign checked_beat = frag_beat[deadline_mmic_q];
  assign checked_fire = beat_fire[deadline_mmic_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_in_frag_q   <= 1'b0;
      checked_delivered_q <= 1'b0;
      checked_trailer_q   <= '0;
    end else begin
      if (ctx_open_pulse_q[deadline_ctx_q]) begin
        checked_delivered_q <= 1'b0;
      end
      if (checked_fire && checked_beat.kind == BeatHeader) begin
        checked_in_frag_q <= checked_beat.ctx == deadline_ctx_q && checked_beat.chirp == deadline_chirp_q;
      end else if (checked_fire && checked_beat.kind == BeatTrailer) begin
        checked_in_frag_q <= 1'b0;
        if (checked_in_frag_q && checked_beat.good &&
            payload_q[deadline_mmic_q] == CountWidth'(Samples)) begin
          checked_delivered_q <= 1'b1;
          checked_trailer_q   <= DeadlineWidth'(checked_beat.stamp);
        end
      end
    end
  end

  // Register the close cause for the map write that follows it
  logic close_cut_q;
  logic close_timer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cut_q   <= 1'b0;
      close_timer_q <= 1'b0;
    end else if (u_aligner.u_builder.close_fire) begin
      close_cut_q   <= u_aligner.u_builder.frame_close || !u_aligner.u_builder.close_opened;
      close_timer_q <= !(&u_aligner.u_builder.ended_q[u_aligner.u_builder.close_slot_q]);
    end
  end

  // Decide the checked fragment on its trailer stamp when its chirp closes by its deadline
  logic checked_write;
  logic [DeadlineWidth-1:0] checked_deadline;

  assign checked_write = map_write_valid && chirp_ctx == deadline_ctx_q &&
      map_write_chirp == deadline_chirp_q && !close_cut_q;
  assign checked_deadline = first_stamp_q + DeadlineWidth'(ctx_chirp_timeout_q[deadline_ctx_q]);

  always_ff @(posedge clk) begin
    if (rst_n && checked_write) begin
      assert (map_write_bits[deadline_mmic_q] ==
              (checked_delivered_q && first_valid_q &&
               stamp_before(checked_trailer_q, checked_deadline)));
    end
  end

`ifdef HR_FORMAL_SLOTS
  // Induction invariants of the stamps
  // Every live stamp lies in a window of about 50 cycles behind the line counter, and every slot
  // deadline at most one chirp timeout ahead of it, so the 8-bit compares are exact. The bounds
  // below hold for one frame of two chirps and were not tightened.
  localparam int unsigned HoldMax = 8;
  localparam int unsigned HoldBehindEndMax = 6;
  localparam int unsigned DecideMax = 8;
  localparam int unsigned PipeMax = 16;
  localparam int unsigned OldestMax = 18;
  localparam int unsigned CloseMax = 20;

  function automatic logic [DeadlineWidth-1:0] stamp_age(input logic [DeadlineWidth-1:0] stamp);
    return time_q - stamp;
  endfunction

  // Keep the header stamp of every port and the trailer stamp of its end report
  logic [NUM_MMIC-1:0][DeadlineWidth-1:0] header_stamp_q;
  logic [NUM_MMIC-1:0][DeadlineWidth-1:0] trailer_stamp_q;

  always_ff @(posedge clk) begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (beat_fire[mmic] && frag_beat[mmic].kind == BeatHeader) begin
        header_stamp_q[mmic] <= DeadlineWidth'(frag_beat[mmic].stamp);
      end
      if (trailer_end[mmic]) begin
        trailer_stamp_q[mmic] <= DeadlineWidth'(frag_beat[mmic].stamp);
      end
    end
  end

  // Classify the checked chirp against the builder's window
  logic [DeadlineWidth-1:0] timeout;
  distance_t                checked_distance;
  logic                     checked_live;
  logic                     checked_open;
  logic [    SlotWidth-1:0] checked_slot;
  logic [     NUM_MMIC-1:0] header_later;
  logic [     NUM_MMIC-1:0] header_first;
  logic [     NUM_MMIC-1:0] port_live;

  assign timeout = DeadlineWidth'(ctx_chirp_timeout_q[0]);
  assign checked_distance = chirp_distance(deadline_ctx_q, deadline_chirp_q);
  assign checked_live = is_current[deadline_ctx_q] && checked_distance >= 0;
  assign checked_open = checked_live && checked_distance < distance_t'(open_count);
  assign checked_slot = slot_ahead(close_slot, SlotWidth'(checked_distance));

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_header_later
    assign header_later[mmic] = (u_aligner.g_mmic[mmic].u_port.port_builder_request_q ||
                                 u_aligner.u_builder.pend_q[mmic]) &&
        frag_ctx_q[mmic] == deadline_ctx_q && frag_chirp_q[mmic] >= deadline_chirp_q;
    assign header_first[mmic] = header_later[mmic] && header_stamp_q[mmic] == first_stamp_q;
    assign port_live[mmic] = !u_aligner.g_mmic[mmic].u_port.mean_idle ||
        u_aligner.g_mmic[mmic].u_port.port_builder_end_q;
  end

  // Hold one frame in context 0 and keep the readout queue short
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!ctx_open_q[1] && !u_aligner.u_builder.next_valid_q);
      if (!newest_valid_q) begin
        assert (ctx_open_q == '0);
      end
      if (!newest_valid_q || ctx_open_pulse_q != '0) begin
        assert (next_write_q == '0 && queue_fill == '0 && in_frag_q == '0);
        assert (!first_valid_q && !checked_in_frag_q && !checked_delivered_q && port_live == '0);
        assert (u_aligner.u_builder.slot_busy_q == '0 && !u_aligner.u_readout.walk_valid_q);
        assert (close_slot == '0 && open_count == '0 && !u_aligner.u_builder.cur_valid_q);
      end
      assert (queue_fill <= 3'(recorded[0]));
      if (ctx_open_q[0] && !ctx_open_pulse_q[0]) begin
        assert (u_aligner.u_builder.ctx_chirp_timeout_q[0] == 20'(ctx_chirp_timeout_q[0]));
        assert (ctx_chirp_timeout_q[0] != '0);
        assert (ctx_tx_count_q[0] == 2'd1 && ctx_frame_timeout_q[0] == '1);
      end
      for (int slot = 0; slot < RingSlots; slot++) begin
        assert (!u_aligner.u_builder.cut_valid_q[slot]);
        if (u_aligner.u_builder.slot_busy_q[slot]) begin
          assert (3'(slot) < 3'(close_slot) + open_count || !u_aligner.u_builder.cur_valid_q);
        end
      end
      if (u_aligner.u_builder.cur_valid_q) begin
        assert (close_slot == SlotWidth'(u_aligner.u_builder.close_chirp_q));
      end
    end
  end

  // Bound the age of every stamp a port holds
  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_stamp_check
    distance_t header_distance;
    logic      header_waits;

    assign header_distance = chirp_distance(frag_ctx_q[mmic], frag_chirp_q[mmic]);
    assign header_waits = u_aligner.g_mmic[mmic].u_port.port_builder_request_q ||
        u_aligner.u_builder.pend_q[mmic];

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (stamp_age(DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_oldest_q)) <=
                8'(OldestMax));
        if (held_q[mmic]) begin
          assert (stamp_age(DeadlineWidth'(held_beat_q[mmic].stamp)) <= 8'(HoldMax));
          if (port_live[mmic]) begin
            assert (stamp_age(DeadlineWidth'(held_beat_q[mmic].stamp)) <= 8'(HoldBehindEndMax));
          end
          if (header_waits) begin
            assert (stamp_age(DeadlineWidth'(held_beat_q[mmic].stamp)) <
                    stamp_age(header_stamp_q[mmic]));
          end
          assert (stamp_age(DeadlineWidth'(held_beat_q[mmic].stamp)) <=
                  stamp_age(DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_oldest_q)));
        end
        if (u_aligner.g_mmic[mmic].u_port.port_builder_request_q) begin
          assert (DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_stamp_q) ==
                  header_stamp_q[mmic]);
          assert (stamp_age(header_stamp_q[mmic]) == 8'd1);
          assert (stamp_age(header_stamp_q[mmic]) <=
                  stamp_age(DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_oldest_q)));
        end
        if (in_frag_q[mmic]) begin
          assert (frag_ctx_q[mmic] == '0 && (ChirpWidth + 1)'(frag_chirp_q[mmic]) < ctx_chirps[0]);
        end
        if (in_frag_q[mmic] && header_distance >= 0) begin
          assert (u_aligner.g_mmic[mmic].u_port.mode_q == 2'd1 ||
                  u_aligner.g_mmic[mmic].u_port.mode_q == 2'd2);
        end
        if (in_frag_q[mmic] && header_distance >= distance_t'(open_count)) begin
          assert (u_aligner.g_mmic[mmic].u_port.mode_q == 2'd1);
        end
        if (header_waits && header_distance >= 0 && header_distance < distance_t'(open_count)) begin
          assert (!u_aligner.u_builder.seen_q[slot_ahead(
              close_slot, SlotWidth'(header_distance)
          )][mmic]);
        end
        if (u_aligner.u_builder.pend_q[mmic]) begin
          assert (DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_stamp_q) ==
                  header_stamp_q[mmic]);
          assert (DeadlineWidth'(u_aligner.u_builder.pend_stamp_q[mmic]) == header_stamp_q[mmic]);
          assert (u_aligner.u_builder.pend_deadline_q[mmic][u_aligner.u_builder.pend_ctx_q[mmic]] ==
                  header_stamp_q[mmic] + timeout);
          assert (stamp_age(header_stamp_q[mmic]) >= 8'd2);
          assert (stamp_age(header_stamp_q[mmic]) <= 8'(DecideMax));
          assert (stamp_age(header_stamp_q[mmic]) <=
                  stamp_age(DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_oldest_q)));
        end
        if (port_live[mmic]) begin
          assert (DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.mean_stamp_q) ==
                  trailer_stamp_q[mmic]);
          assert (stamp_age(trailer_stamp_q[mmic]) <= 8'(PipeMax));
          assert (stamp_age(trailer_stamp_q[mmic]) <=
                  stamp_age(DeadlineWidth'(u_aligner.g_mmic[mmic].u_port.port_builder_oldest_q)));
        end
        if (u_aligner.g_mmic[mmic].u_port.port_builder_end_q) begin
          assert (u_aligner.g_mmic[mmic].u_port.port_builder_end_stamp_q ==
                  u_aligner.g_mmic[mmic].u_port.mean_stamp_q);
        end
      end
    end
  end

  // Keep every open deadline in its window and the older chirp's deadline first
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < RingSlots; slot++) begin
        if (u_aligner.u_builder.slot_open_q[slot]) begin
          assert (DeadlineWidth'(u_aligner.u_builder.deadline_q[slot] - time_q + 8'(CloseMax)) <=
                  8'(CloseMax) + timeout);
          if (slot != close_slot) begin
            assert (!stamp_before(u_aligner.u_builder.deadline_q[slot],
                                  u_aligner.u_builder.deadline_q[close_slot]));
          end
        end
      end
    end
  end

  // Tie the checked chirp's deadline to the earliest header stamp
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (header_later[mmic]) begin
          assert (first_valid_q);
        end
        if (checked_live && header_later[mmic]) begin
          assert (stamp_age(header_stamp_q[mmic]) <= stamp_age(first_stamp_q));
        end
      end
      if (checked_open) begin
        assert (first_valid_q);
        assert (!stamp_before(u_aligner.u_builder.deadline_q[checked_slot], checked_deadline));
        assert (u_aligner.u_builder.deadline_q[checked_slot] == checked_deadline ||
                header_first != '0);
      end else if (checked_live) begin
        assert (!checked_delivered_q);
        if (first_valid_q) begin
          assert (header_first != '0);
        end
      end
      if (checked_live && first_valid_q) begin
        assert (stamp_age(first_stamp_q) <= 8'(CloseMax) + timeout);
      end
    end
  end

  // Tie the checked fragment's trailer to the slot bits and the end report
  logic checked_pipe;

  assign checked_pipe = port_live[deadline_mmic_q] &&
      pipe_ctx_q[deadline_mmic_q] == deadline_ctx_q && pipe_chirp_q[deadline_mmic_q] == deadline_chirp_q;

  always_ff @(posedge clk) begin
    if (rst_n && checked_in_frag_q) begin
      assert (in_frag_q[deadline_mmic_q]);
      assert (frag_ctx_q[deadline_mmic_q] == deadline_ctx_q);
      assert (frag_chirp_q[deadline_mmic_q] == deadline_chirp_q);
      assert (!checked_delivered_q);
      assert (first_valid_q);
      assert (has_last_q[deadline_mmic_q][deadline_ctx_q] &&
              last_chirp_q[deadline_mmic_q][deadline_ctx_q] == deadline_chirp_q);
    end
    if (rst_n && in_frag_q[deadline_mmic_q] && frag_ctx_q[deadline_mmic_q] == deadline_ctx_q &&
        frag_chirp_q[deadline_mmic_q] == deadline_chirp_q) begin
      assert (checked_in_frag_q);
    end
    if (rst_n && checked_delivered_q) begin
      assert (has_last_q[deadline_mmic_q][deadline_ctx_q] &&
              last_chirp_q[deadline_mmic_q][deadline_ctx_q] >= deadline_chirp_q);
    end
    if (rst_n && checked_live && checked_in_frag_q) begin
      assert (stamp_age(header_stamp_q[deadline_mmic_q]) >= 8'd1);
      assert (stamp_age(header_stamp_q[deadline_mmic_q]) <= stamp_age(first_stamp_q));
      if (held_q[deadline_mmic_q]) begin
        assert (stamp_age(DeadlineWidth'(held_beat_q[deadline_mmic_q].stamp)) <
                stamp_age(header_stamp_q[deadline_mmic_q]));
      end
    end
    if (rst_n && checked_live && checked_delivered_q) begin
      assert (stamp_age(checked_trailer_q) >= 8'd1);
      assert (stamp_age(checked_trailer_q) <= stamp_age(first_stamp_q));
    end
    if (rst_n && checked_open) begin
      if (u_aligner.u_builder.ended_q[checked_slot][deadline_mmic_q]) begin
        assert (!checked_in_frag_q && !checked_pipe);
        assert (u_aligner.u_builder.good_q[checked_slot][deadline_mmic_q] == checked_delivered_q);
        if (checked_delivered_q) begin
          assert (u_aligner.u_builder.end_stamp_q[checked_slot][deadline_mmic_q] ==
                  checked_trailer_q);
        end
      end else if (checked_pipe) begin
        assert (pipe_good_q[deadline_mmic_q] == checked_delivered_q);
        if (checked_delivered_q) begin
          assert (trailer_stamp_q[deadline_mmic_q] == checked_trailer_q);
        end
      end else begin
        assert (!checked_delivered_q);
      end
    end
  end

`endif

  // Reach both outcomes of a chirp closed by its deadline with the checked fragment delivered
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (checked_write && checked_delivered_q && map_write_bits[deadline_mmic_q] && close_timer_q);
      cover (checked_write && checked_delivered_q && !map_write_bits[deadline_mmic_q]);
    end
  end
`endif

  // Reach a frame end and a received fragment
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (ctx_end);
      cover (watch_write && map_write_bits[watch_mmic_q]);
    end
  end

endmodule
