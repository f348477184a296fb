// Aligner fragment map checker

module hr_aligner_map_chk
  import hr_pkg::*;
#(
    parameter  int unsigned NUM_MMIC       = hr_pkg::NumMmic,
    localparam int unsigned ReceivedMargin = 9
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Contexts
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [NumContexts-1:0] ctx_open_pulse,

    // Fragment streams
    input logic       [NUM_MMIC-1:0] frag_valid,
    input logic       [NUM_MMIC-1:0] frag_ready,
    input frag_beat_t [NUM_MMIC-1:0] frag_beat,

    // Fragment map writes and frame ends
    input logic                    map_write_valid,
    input logic                    map_write_buffer,
    input logic [  ChirpWidth-1:0] map_write_chirp,
    input logic [     NumMmic-1:0] map_write_bits,
    input logic [ContextWidth-1:0] chirp_ctx,
    input logic                    ctx_end,
    input logic [ContextWidth-1:0] ctx_end_ctx
);

  // Chirps of each open frame and the next one to record
  logic [NumContexts-1:0][ChirpWidth:0] chirps_q;
  logic [NumContexts-1:0]               buffer_q;
  logic [NumContexts-1:0][ChirpWidth:0] next_write_q;
  logic [NumContexts-1:0]               ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirps_q     <= '0;
      buffer_q     <= '0;
      next_write_q <= '0;
      ended_q      <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx] || discard) begin
          chirps_q[ctx] <= (ChirpWidth + 1)'(ctx_info[ctx].desc.tx_count) <<
              ctx_info[ctx].desc.log2_doppler;
          buffer_q[ctx] <= ctx_info[ctx].cube_tag == TagCubeB;
          next_write_q[ctx] <= '0;
          ended_q[ctx] <= 1'b0;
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

  // Cycle at which each (chirp, MMIC) of each context was delivered good, zero when not
  longint unsigned cycle_q;
  longint unsigned delivered_q[NumContexts][ChirpsMax][NUM_MMIC];
  logic [NUM_MMIC-1:0] in_frag_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] frag_ctx_q;
  logic [NUM_MMIC-1:0][ChirpWidth-1:0] frag_chirp_q;
  logic [NUM_MMIC-1:0][ChirpWidth:0] payload_q;
  logic [NumContexts-1:0][Log2LenWidth-1:0] log2_samples;

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_samples
    assign log2_samples[ctx] = ctx_info[ctx].desc.log2_samples;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= 1;
      in_frag_q <= '0;
      payload_q <= '0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
          for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
            delivered_q[ctx][chirp][mmic] <= 0;
          end
        end
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx] || discard) begin
          for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
            for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
              delivered_q[ctx][chirp][mmic] <= 0;
            end
          end
        end
      end
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (discard) begin
          in_frag_q[mmic] <= 1'b0;
        end else if (frag_valid[mmic] && frag_ready[mmic]) begin
          if (frag_beat[mmic].kind == BeatHeader) begin
            in_frag_q[mmic]    <= 1'b1;
            frag_ctx_q[mmic]   <= frag_beat[mmic].ctx;
            frag_chirp_q[mmic] <= frag_beat[mmic].chirp;
            payload_q[mmic]    <= '0;
          end else if (frag_beat[mmic].kind == BeatPayload) begin
            payload_q[mmic] <= payload_q[mmic] + 1'b1;
          end else begin
            in_frag_q[mmic] <= 1'b0;
            if (in_frag_q[mmic] && frag_beat[mmic].good && !ctx_open_pulse[frag_ctx_q[mmic]] &&
                payload_q[mmic] == (ChirpWidth + 1)'(1) << log2_samples[frag_ctx_q[mmic]]) begin
              delivered_q[frag_ctx_q[mmic]][frag_chirp_q[mmic]][mmic] <= cycle_q;
            end
          end
        end
      end
    end
  end

  // Compare each map write with the deliveries of its chirp
  logic received_ok;
  logic missing_ok;

  always_comb begin
    received_ok = 1'b1;
    missing_ok  = 1'b1;
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      if (map_write_bits[mmic] && delivered_q[chirp_ctx][map_write_chirp][mmic] == 0) begin
        received_ok = 1'b0;
      end
      if (!map_write_bits[mmic] && delivered_q[chirp_ctx][map_write_chirp][mmic] != 0 &&
          cycle_q >= delivered_q[chirp_ctx][map_write_chirp][mmic] + 64'(ReceivedMargin)) begin
        missing_ok = 1'b0;
      end
    end
  end

  // Record every chirp of a frame once, in order, into its own buffer
  a_map_order :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(map_write_valid) || (ctx_info[chirp_ctx].open &&
                   (ChirpWidth + 1)'(map_write_chirp) == next_write_q[chirp_ctx] &&
                   (ChirpWidth + 1)'(map_write_chirp) < chirps_q[chirp_ctx] &&
                   map_write_buffer == buffer_q[chirp_ctx]));

  // End a frame once, after its last chirp is recorded
  a_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(ctx_end) || (!ended_q[ctx_end_ctx] &&
                   next_write_q[ctx_end_ctx] == chirps_q[ctx_end_ctx]));

  // Mark a fragment received only when it was delivered whole and good
  a_map_received :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(map_write_valid) || (received_ok));

  // Mark a fragment delivered well before its chirp closed as received
  a_map_missing :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(map_write_valid) || (missing_ok));

endmodule
