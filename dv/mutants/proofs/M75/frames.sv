// Aligner builder fed frames, headers and aborts

module hr_aligner_builder_frames
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter int unsigned NUM_MMIC       = hr_pkg::NumMmic,
    parameter int unsigned DEADLINE_WIDTH = hr_pkg::StampWidth
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Frame sequencer choices
    input logic                     frame_start,
    input logic  [     TxWidth-1:0] open_tx_count,
    input logic  [Log2LenWidth-1:0] open_log2_doppler,
    input desc_t                    open_desc,
    input logic                     trigger,
    input logic  [ NumContexts-1:0] eof_go,

    // Headers taken by the ports and the rest of the port outputs
    input logic [NUM_MMIC-1:0]                   header_fire,
    input logic [NUM_MMIC-1:0][ContextWidth-1:0] header_ctx,
    input logic [NUM_MMIC-1:0][  ChirpWidth-1:0] header_chirp,
    input logic [NUM_MMIC-1:0][  StampWidth-1:0] header_stamp,
    input logic [NUM_MMIC-1:0]                   port_builder_end,
    input logic [NUM_MMIC-1:0][   SlotWidth-1:0] port_builder_end_slot,
    input logic [NUM_MMIC-1:0]                   port_builder_end_good,
    input logic [NUM_MMIC-1:0][  StampWidth-1:0] port_builder_end_stamp,
    input logic [NUM_MMIC-1:0]                   port_builder_ending,
    input logic [NUM_MMIC-1:0][   SlotWidth-1:0] port_builder_ending_slot,
    input logic [NUM_MMIC-1:0][  StampWidth-1:0] port_builder_oldest,

    // Readout
    input logic                 builder_readout_ready,
    input logic                 readout_builder_free,
    input logic [SlotWidth-1:0] readout_builder_free_slot
);

  localparam int unsigned ChirpsWidth = ChirpWidth + 1;
  localparam int unsigned RemainWidth = ChirpWidth + 2;

  // Start in reset, then let reset come at any time
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Context model of the frame sequencer
  logic          [NumContexts-1:0]                   ctx_open_q;
  logic          [NumContexts-1:0]                   ctx_ended_q;
  logic          [NumContexts-1:0][     TxWidth-1:0] ctx_tx_count_q;
  logic          [NumContexts-1:0][Log2LenWidth-1:0] ctx_log2_doppler_q;
  desc_t         [NumContexts-1:0]                   ctx_desc_q;
  logic          [NumContexts-1:0][ ChirpsWidth-1:0] ctx_trigger_q;
  logic          [NumContexts-1:0][ ChirpsWidth-1:0] ctx_chirps;
  logic          [NumContexts-1:0]                   ctx_open_pulse_q;
  logic                                              chirp_trigger_q;
  logic                                              newest_q;
  logic                                              newest_valid_q;
  logic          [  ChirpsWidth:0]                   open_chirps;
  logic                                              load;
  logic                                              take_ctx;
  logic                                              trigger_counted;
  ingest_ctx_t   [NumContexts-1:0]                   ctx_info;

  // Frame ends of the builder
  logic                                              builder_readout_valid;
  closed_chirp_t                                     builder_readout_chirp;
  logic                                              frame_end;

  assign take_ctx = ctx_open_q[0];
  assign load = frame_start && !(&ctx_open_q);
  assign open_chirps = (ChirpsWidth + 1)'(open_tx_count) << open_log2_doppler;
  assign frame_end = builder_readout_valid && builder_readout_ready &&
      builder_readout_chirp.end_of_frame;

  // Open frames of 1 to ChirpsMax chirps
  always_comb begin
    if (frame_start) begin
      assume (open_chirps != '0 && open_chirps <= (ChirpsWidth + 1)'(ChirpsMax));
    end
  end

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx_chirps
    assign ctx_chirps[ctx] = ChirpsWidth'(ctx_tx_count_q[ctx]) << ctx_log2_doppler_q[ctx];
  end

  assign trigger_counted = trigger && !load && newest_valid_q && ctx_open_q[newest_q] &&
      ctx_trigger_q[newest_q] < ctx_chirps[newest_q];

  // Close a context after the builder has ended its frame, or in an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_q         <= '0;
      ctx_ended_q        <= '0;
      ctx_tx_count_q     <= '0;
      ctx_log2_doppler_q <= '0;
      ctx_desc_q         <= '0;
      ctx_trigger_q      <= '0;
      ctx_open_pulse_q   <= '0;
      chirp_trigger_q    <= 1'b0;
      newest_q           <= 1'b0;
      newest_valid_q     <= 1'b0;
    end else begin
      ctx_open_pulse_q <= '0;
      chirp_trigger_q  <= trigger;
      if (trigger_counted) begin
        ctx_trigger_q[newest_q] <= ctx_trigger_q[newest_q] + 1'b1;
      end
      if (frame_end) begin
        ctx_ended_q[builder_readout_chirp.ctx] <= 1'b1;
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (eof_go[ctx] && (ctx_ended_q[ctx] || discard)) begin
          ctx_open_q[ctx] <= 1'b0;
        end
      end
      if (load) begin
        ctx_open_q[take_ctx]         <= 1'b1;
        ctx_ended_q[take_ctx]        <= 1'b0;
        ctx_tx_count_q[take_ctx]     <= open_tx_count;
        ctx_log2_doppler_q[take_ctx] <= open_log2_doppler;
        ctx_desc_q[take_ctx]         <= open_desc;
        ctx_trigger_q[take_ctx]      <= ChirpsWidth'(trigger);
        ctx_open_pulse_q[take_ctx]   <= 1'b1;
        newest_q                     <= take_ctx;
        newest_valid_q               <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                   = '0;
      ctx_info[ctx].open              = ctx_open_q[ctx];
      ctx_info[ctx].trigger_count     = ctx_trigger_q[ctx];
      ctx_info[ctx].desc              = ctx_desc_q[ctx];
      ctx_info[ctx].desc.tx_count     = ctx_tx_count_q[ctx];
      ctx_info[ctx].desc.log2_doppler = ctx_log2_doppler_q[ctx];
    end
  end

  // Take headers of chirps below the trigger count of an open context, as the ingress checker does
  always_comb begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (rst_n && header_fire[port]) begin
        assume (ctx_open_q[header_ctx[port]]);
        assume (ChirpsWidth'(header_chirp[port]) < ctx_trigger_q[header_ctx[port]]);
      end
    end
  end

  // Request a decision a cycle after each header, as the port does
  // A port takes no beat during a discard.
  logic [NUM_MMIC-1:0]                   port_builder_request_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] port_builder_ctx_q;
  logic [NUM_MMIC-1:0][  ChirpWidth-1:0] port_builder_chirp_q;
  logic [NUM_MMIC-1:0][  StampWidth-1:0] port_builder_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_builder_request_q <= '0;
    end else begin
      port_builder_request_q <= header_fire & {NUM_MMIC{!discard}};
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (header_fire[port]) begin
        port_builder_ctx_q[port]   <= header_ctx[port];
        port_builder_chirp_q[port] <= header_chirp[port];
        port_builder_stamp_q[port] <= header_stamp[port];
      end
    end
  end

  hr_aligner_builder #(
      .NUM_MMIC      (NUM_MMIC),
      .DEADLINE_WIDTH(DEADLINE_WIDTH)
  ) u_builder (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .discard                  (discard),
      .ctx_info                 (ctx_info),
      .ctx_open_pulse           (ctx_open_pulse_q),
      .chirp_trigger            (chirp_trigger_q),
      .port_builder_request     (port_builder_request_q),
      .port_builder_ctx         (port_builder_ctx_q),
      .port_builder_chirp       (port_builder_chirp_q),
      .port_builder_stamp       (port_builder_stamp_q),
      .builder_port_grant       (),
      .builder_port_accept      (),
      .builder_port_slot        (),
      .builder_port_log2_samples(),
      .port_builder_end         (port_builder_end),
      .port_builder_end_slot    (port_builder_end_slot),
      .port_builder_end_good    (port_builder_end_good),
      .port_builder_end_stamp   (port_builder_end_stamp),
      .port_builder_ending      (port_builder_ending),
      .port_builder_ending_slot (port_builder_ending_slot),
      .port_builder_oldest      (port_builder_oldest),
      .builder_close            (),
      .builder_close_slot       (),
      .builder_readout_valid    (builder_readout_valid),
      .builder_readout_ready    (builder_readout_ready),
      .builder_readout_chirp    (builder_readout_chirp),
      .builder_readout_params_q (),
      .readout_builder_free     (readout_builder_free),
      .readout_builder_free_slot(readout_builder_free_slot),
      .map_write_valid_q        (),
      .map_write_buffer_q       (),
      .map_write_chirp_q        (),
      .map_write_bits_q         (),
      .map_limit_valid_q        (),
      .map_limit_buffer_q       (),
      .map_limit_chirps_q       (),
      .chirp_closed_q           (),
      .chirp_missing_q          (),
      .chirp_empty_q            (),
      .missing_count_q          (),
      .chirp_ctx_q              (),
      .late_fragment_q          (),
      .late_ctx_q               (),
      .close_joined_q           (),
      .close_stamps_q           ()
  );

  // Chirps left to close in the builder's current and next frames
  logic                    cur_valid;
  logic                    next_valid;
  logic [ContextWidth-1:0] cur_ctx;
  logic [ContextWidth-1:0] next_ctx;
  logic [ RemainWidth-1:0] remaining;

  assign cur_valid = u_builder.cur_valid_q;
  assign next_valid = u_builder.next_valid_q;
  assign cur_ctx = u_builder.cur_ctx_q;
  assign next_ctx = u_builder.next_ctx_q;
  assign remaining = RemainWidth'(u_builder.ctx_chirps_q[cur_ctx]) -
      RemainWidth'(u_builder.close_chirp_q) +
      (next_valid ? RemainWidth'(u_builder.ctx_chirps_q[next_ctx]) : '0);

  // Hold the builder's frames open in the sequencer with the chirp counts of their frame start
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_q[ctx]) begin
          assert (ctx_chirps[ctx] != '0 && ctx_chirps[ctx] <= ChirpsWidth'(ChirpsMax));
          assert (ctx_trigger_q[ctx] <= ctx_chirps[ctx]);
        end
      end
      assert (ctx_open_pulse_q != '1);
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse_q[ctx]) begin
          assert (ctx_open_q[ctx] && !ctx_ended_q[ctx]);
        end
      end
      assert (!next_valid || cur_valid);
      if (cur_valid) begin
        assert (ctx_open_q[cur_ctx] && !ctx_ended_q[cur_ctx] && !ctx_open_pulse_q[cur_ctx]);
        assert (u_builder.ctx_chirps_q[cur_ctx] == ctx_chirps[cur_ctx]);
        assert (u_builder.ctx_last_q[cur_ctx] == ChirpWidth'(ctx_chirps[cur_ctx] - 1'b1));
        assert (ChirpsWidth'(u_builder.close_chirp_q) < ctx_chirps[cur_ctx]);
      end
      if (next_valid) begin
        assert (next_ctx != cur_ctx);
        assert (ctx_open_q[next_ctx] && !ctx_ended_q[next_ctx] && !ctx_open_pulse_q[next_ctx]);
        assert (u_builder.ctx_chirps_q[next_ctx] == ctx_chirps[next_ctx]);
        assert (u_builder.ctx_last_q[next_ctx] == ChirpWidth'(ctx_chirps[next_ctx] - 1'b1));
      end
    end
  end

  // Keep every pending header that may still open a chirp within the frames left to close
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (port_builder_request_q[port] && ((cur_valid && cur_ctx == port_builder_ctx_q[port]) ||
                                             (next_valid && next_ctx == port_builder_ctx_q[port])))
        begin
          assert (ChirpsWidth'(port_builder_chirp_q[port]) < ctx_chirps[port_builder_ctx_q[port]]);
        end
        if (u_builder.pend_q[port] && u_builder.dist_q[port] >= 0) begin
          assert (cur_valid && RemainWidth'(u_builder.dist_q[port]) < remaining);
        end
      end
    end
  end

endmodule
