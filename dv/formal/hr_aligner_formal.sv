// Aligner formal harness

module hr_aligner_formal
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned NUM_MMIC      = 2,
    parameter  int unsigned RANGE_LEN_MAX = 16,
    localparam int unsigned ChirpTagWidth = 3,
    localparam int unsigned TagWidth      = ChirpTagWidth + 3,
    localparam int unsigned CountWidth    = $clog2(RANGE_LEN_MAX + 1),
    localparam int unsigned AgeWidth      = 4
) (
    input logic clk,

    // Frame sequencer choices
    input logic                    frame_start,
    input logic                    trigger,
    input logic                    open_buffer,
    input logic [             1:0] open_tx_count,
    input logic [             4:0] open_chirp_timeout,
    input logic [             5:0] open_frame_timeout,
    input logic [NumContexts-1:0] eof_go,

    // Fragment streams
    input logic       [NUM_MMIC-1:0] frag_valid,
    input frag_beat_t [NUM_MMIC-1:0] frag_choice,

    // Lane back-pressure
    input logic [NumLanes-1:0] lane_ready,

    // Watched chirp and MMIC, held over the run
    input logic [ChirpTagWidth-1:0] watch_chirp,
    input logic                     watch_mmic
);

  // Fragment tag carried in the low I bits of every payload sample
  typedef struct packed {
    logic                     mmic;
    logic                     ctx;
    logic                     parity;
    logic [ChirpTagWidth-1:0] chirp;
  } tag_t;

  localparam int unsigned Samples = RANGE_LEN_MAX;
  localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + $clog2(RANGE_LEN_MAX / WordSamples);
  localparam int unsigned DopplerLog2 = 1;

  // Open frames of two, four or six chirps
  always_comb begin
    assume (open_tx_count != 2'd0);
  end

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Hold the watched chirp and MMIC
  logic [ChirpTagWidth-1:0] watch_chirp_q;
  logic                     watch_mmic_q;

  always_ff @(posedge clk) begin
    watch_chirp_q <= watch_chirp;
    watch_mmic_q  <= watch_mmic;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch_chirp == watch_chirp_q && watch_mmic == watch_mmic_q);
    end
  end

  // DUT ports
  ingest_ctx_t [NumContexts-1:0]                    ctx_info;
  logic        [NumContexts-1:0]                    ctx_open_pulse_q;
  logic                                             chirp_trigger_q;
  logic        [   NUM_MMIC-1:0]                    frag_ready;
  frag_beat_t  [   NUM_MMIC-1:0]                    frag_beat;
  logic        [   NumLanes-1:0]                    lane_valid;
  lane_t       [   NumLanes-1:0]                    lane_data;
  logic                                             map_write_valid;
  logic                                             map_write_buffer;
  logic        [ ChirpWidth-1:0]                    map_write_chirp;
  logic        [    NumMmic-1:0]                    map_write_bits;
  logic                                             map_limit_valid;
  logic                                             map_limit_buffer;
  logic        [   ChirpWidth:0]                    map_limit_chirps;
  logic                                             chirp_closed;
  logic                                             chirp_missing;
  logic                                             chirp_empty;
  logic        [    MmicWidth:0]                    missing_count;
  logic        [ContextWidth-1:0]                   chirp_ctx;
  logic        [   NUM_MMIC-1:0]                    late_fragment;
  logic        [   NUM_MMIC-1:0][ContextWidth-1:0]  late_ctx;
  logic                                             ctx_end;
  logic        [ContextWidth-1:0]                   ctx_end_ctx;
  logic                                             offset_valid;
  logic        [ContextWidth-1:0]                   offset_ctx;
  logic        [   NUM_MMIC-1:0]                    offset_joined;
  logic        [   NUM_MMIC-1:0][  StampWidth-1:0]  offset;
  logic        [   NUM_MMIC-1:0][ApbDataWidth-1:0]  arrival_data;
  logic        [   NUM_MMIC-1:0][ApbDataWidth-1:0]  histogram_data;
  logic        [   NUM_MMIC-1:0][             4:0]  arrival_pointer;

  // Ring slot of a chirp, its sequence number modulo three
  // Frames hold two, four or six chirps, so the sum stays below nine.
  function automatic logic [SlotWidth-1:0] chirp_slot(input logic [SlotWidth-1:0] base,
                                                      input logic [ChirpTagWidth-1:0] chirp);
    logic [ChirpTagWidth:0] sum;
    sum = (ChirpTagWidth + 1)'(base) + (ChirpTagWidth + 1)'(chirp);
    if (sum >= (ChirpTagWidth + 1)'(6)) begin
      sum = sum - (ChirpTagWidth + 1)'(6);
    end
    if (sum >= (ChirpTagWidth + 1)'(3)) begin
      sum = sum - (ChirpTagWidth + 1)'(3);
    end
    return SlotWidth'(sum);
  endfunction

  // Context model of the frame sequencer
  logic        [NumContexts-1:0]                    ctx_open_q;
  logic        [NumContexts-1:0]                    ctx_buffer_q;
  logic        [NumContexts-1:0][              1:0] ctx_tx_count_q;
  logic        [NumContexts-1:0][              4:0] ctx_chirp_timeout_q;
  logic        [NumContexts-1:0][              5:0] ctx_frame_timeout_q;
  logic        [NumContexts-1:0][   ChirpWidth:0]   ctx_trigger_q;
  logic        [NumContexts-1:0][   ChirpWidth:0]   ctx_chirps;
  logic        [NumContexts-1:0]                    ctx_parity_q;
  logic        [NumContexts-1:0][   NumLanes-1:0]   ctx_eof_q;
  logic        [NumContexts-1:0][  SlotWidth-1:0]   ctx_base_q;
  logic        [  SlotWidth-1:0]                    next_base_q;
  logic                                             newest_q;
  logic                                             newest_valid_q;
  logic                                             load;
  logic                                             take_ctx;
  logic                                             trigger_counted;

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
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lane_valid[lane] && lane_ready[lane] && lane_data[lane].kind == LaneEndFrame &&
              lane_data[lane].ctx == ContextWidth'(ctx)) begin
            ctx_eof_q[ctx][lane] <= 1'b1;
          end
        end
        if (eof_go[ctx] && ctx_open_q[ctx] && (&ctx_eof_q[ctx])) begin
          ctx_open_q[ctx] <= 1'b0;
        end
      end
      if (load) begin
        ctx_open_q[take_ctx]          <= 1'b1;
        ctx_buffer_q[take_ctx]        <= open_buffer;
        ctx_tx_count_q[take_ctx]      <= open_tx_count;
        ctx_chirp_timeout_q[take_ctx] <= open_chirp_timeout;
        ctx_frame_timeout_q[take_ctx] <= open_frame_timeout;
        ctx_trigger_q[take_ctx]       <= (ChirpWidth + 1)'(trigger);
        ctx_parity_q[take_ctx]        <= !ctx_parity_q[take_ctx];
        ctx_eof_q[take_ctx]           <= '0;
        ctx_open_pulse_q[take_ctx]    <= 1'b1;
        ctx_base_q[take_ctx]          <= next_base_q;
        next_base_q                   <= chirp_slot(next_base_q, 3'(open_tx_count) << DopplerLog2);
        newest_q                      <= take_ctx;
        newest_valid_q                <= 1'b1;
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
      ctx_info[ctx].desc.log2_samples  = Log2LenWidth'($clog2(Samples));
      ctx_info[ctx].desc.chirp_timeout = 20'(ctx_chirp_timeout_q[ctx]);
      ctx_info[ctx].desc.frame_timeout = 24'(ctx_frame_timeout_q[ctx]);
    end
  end

  // Fragment stream state of every port
  logic [NUM_MMIC-1:0]                                   held_q;
  frag_beat_t [NUM_MMIC-1:0]                             held_beat_q;
  logic [NUM_MMIC-1:0]                                   in_frag_q;
  logic [NUM_MMIC-1:0][CountWidth-1:0]                   payload_q;
  tag_t [NUM_MMIC-1:0]                                   frag_tag_q;
  logic [NUM_MMIC-1:0][NumContexts-1:0]                  has_last_q;
  logic [NUM_MMIC-1:0][NumContexts-1:0][ChirpWidth-1:0]  last_chirp_q;
  logic [NUM_MMIC-1:0]                                   beat_fire;

  // Drive beats from the choices, with the tag as payload
  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      frag_beat[mmic]      = frag_choice[mmic];
      frag_beat[mmic].data = '0;
      if (frag_choice[mmic].kind == BeatPayload) begin
        for (int rx = 0; rx < RxPerMmic; rx++) begin
          frag_beat[mmic].data[rx*32+:TagWidth] = frag_tag_q[mmic];
        end
      end
      beat_fire[mmic] = frag_valid[mmic] && frag_ready[mmic];
    end
  end

  // Assume legal streams as the ingress checkers deliver them
  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (held_q[mmic]) begin
        assume (frag_valid[mmic] && frag_beat[mmic] == held_beat_q[mmic]);
      end
      if (frag_valid[mmic]) begin
        assume (frag_choice[mmic].kind != beat_kind_e'(2'd3));
        if (!in_frag_q[mmic]) begin
          assume (frag_choice[mmic].kind == BeatHeader);
        end else begin
          assume (frag_choice[mmic].kind != BeatHeader);
        end
        if (frag_choice[mmic].kind == BeatPayload) begin
          assume (payload_q[mmic] < CountWidth'(Samples));
        end
        if (frag_choice[mmic].kind == BeatTrailer && frag_choice[mmic].good) begin
          assume (payload_q[mmic] == CountWidth'(Samples));
        end
        if (frag_choice[mmic].kind == BeatHeader && !held_q[mmic]) begin
          assume (ctx_open_q[frag_choice[mmic].ctx] && !ctx_open_pulse_q[frag_choice[mmic].ctx]);
          assume ((ChirpWidth + 1)'(frag_choice[mmic].chirp) < ctx_trigger_q[frag_choice[mmic].ctx]);
          assume (!has_last_q[mmic][frag_choice[mmic].ctx] ||
                  frag_choice[mmic].chirp > last_chirp_q[mmic][frag_choice[mmic].ctx]);
        end
      end
    end
  end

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
        frag_tag_q[mmic] <= '{
            mmic: 1'(mmic),
            ctx: frag_beat[mmic].ctx,
            parity: ctx_parity_q[frag_beat[mmic].ctx],
            chirp: frag_beat[mmic].chirp[ChirpTagWidth-1:0]
        };
      end
    end
  end

  hr_aligner #(
      .NUM_MMIC     (NUM_MMIC),
      .RANGE_LEN_MAX(RANGE_LEN_MAX)
  ) u_aligner (
      .clk             (clk),
      .rst_n           (rst_n),
      .discard         (1'b0),
      .ctx_info        (ctx_info),
      .ctx_open_pulse  (ctx_open_pulse_q),
      .chirp_trigger   (chirp_trigger_q),
      .frag_valid      (frag_valid),
      .frag_ready      (frag_ready),
      .frag_beat       (frag_beat),
      .lane_valid      (lane_valid),
      .lane_ready      (lane_ready),
      .lane_data       (lane_data),
      .map_write_valid (map_write_valid),
      .map_write_buffer(map_write_buffer),
      .map_write_chirp (map_write_chirp),
      .map_write_bits  (map_write_bits),
      .map_limit_valid (map_limit_valid),
      .map_limit_buffer(map_limit_buffer),
      .map_limit_chirps(map_limit_chirps),
      .chirp_closed    (chirp_closed),
      .chirp_missing   (chirp_missing),
      .chirp_empty     (chirp_empty),
      .missing_count   (missing_count),
      .chirp_ctx       (chirp_ctx),
      .late_fragment   (late_fragment),
      .late_ctx        (late_ctx),
      .ctx_end         (ctx_end),
      .ctx_end_ctx     (ctx_end_ctx),
      .skew_shift      ('0),
      .offset_valid    (offset_valid),
      .offset_ctx      (offset_ctx),
      .offset_joined   (offset_joined),
      .offset          (offset),
      .read_index      ('0),
      .arrival_data    (arrival_data),
      .histogram_data  (histogram_data),
      .arrival_pointer (arrival_pointer)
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

  // Shadow of the watched chirp and MMIC in every context
  // A fragment counts as delivered once its trailer is taken with N payload beats and a good
  // flag. Its age counts the cycles since then.
  logic [NumContexts-1:0]               watch_header_q;
  logic [NumContexts-1:0]               watch_delivered_q;
  logic [NumContexts-1:0][AgeWidth-1:0] watch_age_q;
  logic [NumContexts-1:0][         1:0] watch_writes_q;
  logic                                 watch_in_frag_q;
  logic                                 watch_ctx_q;
  logic                                 watch_header_fire;

  assign watch_header_fire = beat_fire[watch_mmic_q] &&
      frag_beat[watch_mmic_q].kind == BeatHeader &&
      frag_beat[watch_mmic_q].chirp == ChirpWidth'(watch_chirp_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_header_q    <= '0;
      watch_delivered_q <= '0;
      watch_age_q       <= '0;
      watch_writes_q    <= '0;
      watch_in_frag_q   <= 1'b0;
      watch_ctx_q       <= 1'b0;
    end else begin
      if (watch_header_fire) begin
        watch_in_frag_q <= 1'b1;
        watch_ctx_q     <= frag_beat[watch_mmic_q].ctx;
      end else if (beat_fire[watch_mmic_q] && frag_beat[watch_mmic_q].kind == BeatTrailer) begin
        watch_in_frag_q <= 1'b0;
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse_q[ctx]) begin
          watch_header_q[ctx]    <= 1'b0;
          watch_delivered_q[ctx] <= 1'b0;
          watch_age_q[ctx]       <= '0;
          watch_writes_q[ctx]    <= '0;
        end else begin
          if (watch_header_fire && frag_beat[watch_mmic_q].ctx == ContextWidth'(ctx)) begin
            watch_header_q[ctx] <= 1'b1;
          end
          if (watch_in_frag_q && watch_ctx_q == ctx && beat_fire[watch_mmic_q] &&
              frag_beat[watch_mmic_q].kind == BeatTrailer && frag_beat[watch_mmic_q].good) begin
            watch_delivered_q[ctx] <= 1'b1;
          end
          if (watch_delivered_q[ctx] && watch_age_q[ctx] != '1) begin
            watch_age_q[ctx] <= watch_age_q[ctx] + 1'b1;
          end
          if (map_write_valid && chirp_ctx == ContextWidth'(ctx) &&
              map_write_chirp == ChirpWidth'(watch_chirp_q) && watch_writes_q[ctx] != '1) begin
            watch_writes_q[ctx] <= watch_writes_q[ctx] + 1'b1;
          end
        end
      end
    end
  end

`ifdef HR_FORMAL_MAP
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

  // Record the watched fragment once, as received only when it was delivered
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        assert (watch_writes_q[ctx] <= 2'd1);
        if (ended_q[ctx] && !ctx_open_pulse_q[ctx] && ctx_chirps[ctx] > (ChirpWidth + 1)'(watch_chirp_q)) begin
          assert (watch_writes_q[ctx] == 2'd1);
        end
      end
      if (map_write_valid && map_write_chirp == ChirpWidth'(watch_chirp_q)) begin
        if (map_write_bits[watch_mmic_q]) begin
          assert (watch_delivered_q[chirp_ctx]);
        end
        if (watch_delivered_q[chirp_ctx] && watch_age_q[chirp_ctx] >= AgeWidth'(8)) begin
          assert (map_write_bits[watch_mmic_q]);
        end
      end
    end
  end

`endif

`ifdef HR_FORMAL_RING
  // Write each fragment only into its own chirp's slot, before that chirp is recorded
  typedef logic [BankAddrWidth-1:0] bank_address_t;

  bank_address_t [NUM_MMIC-1:0] bank_address;
  tag_t          [NUM_MMIC-1:0] bank_tag;

  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      bank_address[mmic] = u_aligner.port_bank_address[mmic];
      bank_tag[mmic]     = u_aligner.port_bank_data[mmic][TagWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (u_aligner.port_bank_write[mmic]) begin
          assert (bank_tag[mmic].mmic == 1'(mmic));
          assert (bank_tag[mmic].parity == ctx_parity_q[bank_tag[mmic].ctx]);
          assert (bank_address[mmic][BankAddrWidth-1-:SlotWidth] ==
                  chirp_slot(ctx_base_q[bank_tag[mmic].ctx], bank_tag[mmic].chirp));
          assert (next_write_q[bank_tag[mmic].ctx] <= (ChirpWidth + 1)'(bank_tag[mmic].chirp));
        end
      end
    end
  end
`endif

  // Reach a frame end, a received fragment and a ring write
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (ctx_end);
      cover (map_write_valid && map_write_bits[watch_mmic_q] && map_write_chirp == ChirpWidth'(watch_chirp_q));
      cover (u_aligner.port_bank_write[1]);
    end
  end

endmodule
