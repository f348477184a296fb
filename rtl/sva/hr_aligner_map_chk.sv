// Aligner fragment map checker

module hr_aligner_map_chk
  import hr_pkg::*;
#(
    parameter  int unsigned NUM_MMIC       = hr_pkg::NumMmic,
    localparam int unsigned ReceivedMargin = 2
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
    input logic [ContextWidth-1:0] ctx_end_ctx,

    // Close taken by the frame-end timer or an untriggered chirp
    input logic close_fire,
    input logic close_cut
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
  // Only the first fragment of a (chirp, MMIC) counts, because a second one is dropped as late.
  longint unsigned cycle_q;
  longint unsigned delivered_q[NumContexts][ChirpsMax][NUM_MMIC];
  logic [StampWidth-1:0] trailer_stamp_q[NumContexts][ChirpsMax][NUM_MMIC];
  logic seen_q[NumContexts][ChirpsMax][NUM_MMIC];
  logic [NUM_MMIC-1:0] first_q;

  // Earliest header stamp of each chirp or a later one, as the chirp deadline counts it, and of a
  // chirp three or more places later, as the close by a later chirp counts it
  logic first_valid_q[NumContexts][ChirpsMax];
  logic [StampWidth-1:0] first_stamp_q[NumContexts][ChirpsMax];
  logic reuse_valid_q[NumContexts][ChirpsMax];
  logic [StampWidth-1:0] reuse_stamp_q[NumContexts][ChirpsMax];
  logic [ContextWidth-1:0] newest_q;
  logic [NumContexts-1:0][StampWidth-1:0] timeout_q;
  logic [NUM_MMIC-1:0] in_frag_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] frag_ctx_q;
  logic [NUM_MMIC-1:0][ChirpWidth-1:0] frag_chirp_q;
  logic [NUM_MMIC-1:0][ChirpWidth:0] payload_q;
  logic [NumContexts-1:0][Log2LenWidth-1:0] log2_samples;

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_samples
    assign log2_samples[ctx] = ctx_info[ctx].desc.log2_samples;
  end

  // Flag the headers taken in this cycle
  logic [NUM_MMIC-1:0] header_fire;

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_header
    assign header_fire[mmic] = frag_valid[mmic] && frag_ready[mmic] &&
        frag_beat[mmic].kind == BeatHeader;
  end

  function automatic logic stamp_before(input logic [StampWidth-1:0] stamp,
                                        input logic [StampWidth-1:0] reference);
    logic [StampWidth-1:0] difference;
    difference = stamp - reference;
    return difference[StampWidth-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= 1;
      in_frag_q <= '0;
      payload_q <= '0;
      first_q   <= '0;
      newest_q  <= '0;
      timeout_q <= '0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
          first_valid_q[ctx][chirp] <= 1'b0;
          for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
            delivered_q[ctx][chirp][mmic] <= 0;
            seen_q[ctx][chirp][mmic] <= 1'b0;
          end
        end
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx] || discard) begin
          for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
            first_valid_q[ctx][chirp] <= 1'b0;
            for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
              delivered_q[ctx][chirp][mmic] <= 0;
              seen_q[ctx][chirp][mmic] <= 1'b0;
            end
          end
        end
        if (ctx_open_pulse[ctx]) begin
          newest_q <= ContextWidth'(ctx);
          timeout_q[ctx] <= StampWidth'(ctx_info[ctx].desc.chirp_timeout);
        end
      end

      // Lower the first stamp of this chirp, the earlier ones and every chirp of an older frame
      // A frame opening in this cycle is newer than the header even though newest_q still names
      // the header's own context, so its chirps are left alone. Headers taken in the same cycle
      // are compared with each other as well, so that the earliest of them is kept.
      if (!discard && header_fire != '0) begin
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
            logic valid;
            logic [StampWidth-1:0] stamp;
            logic lower;
            valid = first_valid_q[ctx][chirp];
            stamp = first_stamp_q[ctx][chirp];
            lower = 1'b0;
            for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
              if (header_fire[mmic] && !ctx_open_pulse[frag_beat[mmic].ctx] &&
                  ((ctx == int'(frag_beat[mmic].ctx) && chirp <= int'(frag_beat[mmic].chirp)) ||
                   (ctx != int'(frag_beat[mmic].ctx) && frag_beat[mmic].ctx == newest_q &&
                    !ctx_open_pulse[ctx] && ctx_info[ctx].open)) &&
                  (!valid || stamp_before(
                      frag_beat[mmic].stamp, stamp
                  ))) begin
                valid = 1'b1;
                stamp = frag_beat[mmic].stamp;
                lower = 1'b1;
              end
            end
            if (lower) begin
              first_valid_q[ctx][chirp] <= 1'b1;
              first_stamp_q[ctx][chirp] <= stamp;
            end
          end
        end
      end
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (discard) begin
          in_frag_q[mmic] <= 1'b0;
        end else if (frag_valid[mmic] && frag_ready[mmic]) begin
          if (frag_beat[mmic].kind == BeatHeader) begin
            in_frag_q[mmic] <= 1'b1;
            frag_ctx_q[mmic] <= frag_beat[mmic].ctx;
            frag_chirp_q[mmic] <= frag_beat[mmic].chirp;
            payload_q[mmic] <= '0;
            first_q[mmic] <= !seen_q[frag_beat[mmic].ctx][frag_beat[mmic].chirp][mmic];
            seen_q[frag_beat[mmic].ctx][frag_beat[mmic].chirp][mmic] <= 1'b1;
          end else if (frag_beat[mmic].kind == BeatPayload) begin
            payload_q[mmic] <= payload_q[mmic] + 1'b1;
          end else begin
            in_frag_q[mmic] <= 1'b0;
            if (in_frag_q[mmic] && first_q[mmic] && frag_beat[mmic].good &&
                !ctx_open_pulse[frag_ctx_q[mmic]] &&
                payload_q[mmic] == (ChirpWidth + 1)'(1) << log2_samples[frag_ctx_q[mmic]]) begin
              delivered_q[frag_ctx_q[mmic]][frag_chirp_q[mmic]][mmic] <= cycle_q;
              trailer_stamp_q[frag_ctx_q[mmic]][frag_chirp_q[mmic]][mmic] <= frag_beat[mmic].stamp;
            end
          end
        end
      end
    end
  end

  // Lower the stamp of a chirp three or more places later, taking the earliest of same-cycle headers
  // The loop over every chirp is skipped in a cycle without a header, an open or a discard, where
  // it would write back every entry unchanged. Run each cycle, it was most of the simulation time
  // of the aligner test and of the top-level cases.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
          reuse_valid_q[ctx][chirp] <= 1'b0;
        end
      end
    end else if (discard || ctx_open_pulse != '0 || header_fire != '0) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
          logic valid;
          logic [StampWidth-1:0] stamp;
          logic later;
          valid = reuse_valid_q[ctx][chirp] && !ctx_open_pulse[ctx] && !discard;
          stamp = reuse_stamp_q[ctx][chirp];
          for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
            later = ctx == int'(frag_beat[mmic].ctx) ? chirp + 3 <= int'(frag_beat[mmic].chirp) :
                frag_beat[mmic].ctx == newest_q && !ctx_open_pulse[ctx] && ctx_info[ctx].open &&
                chirp + 3 <= int'(chirps_q[ctx]) + int'(frag_beat[mmic].chirp);
            if (!discard && header_fire[mmic] && !ctx_open_pulse[frag_beat[mmic].ctx] && later &&
                (!valid || stamp_before(
                    frag_beat[mmic].stamp, stamp
                ))) begin
              valid = 1'b1;
              stamp = frag_beat[mmic].stamp;
            end
          end
          reuse_valid_q[ctx][chirp] <= valid;
          reuse_stamp_q[ctx][chirp] <= stamp;
        end
      end
    end
  end

  // Register the close cause for the map write that follows it
  logic cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
    end else if (close_fire) begin
      cut_q <= close_cut;
    end
  end

  // Compare each map write with the deliveries of its chirp and their cutoff
  logic received_ok;
  logic missing_ok;
  logic deadline_ok;
  logic [StampWidth-1:0] deadline;
  logic [NUM_MMIC-1:0] in_time;

  always_comb begin
    received_ok = 1'b1;
    missing_ok  = 1'b1;
    deadline_ok = 1'b1;
    deadline    = first_stamp_q[chirp_ctx][map_write_chirp] + timeout_q[chirp_ctx];
    if (reuse_valid_q[chirp_ctx][map_write_chirp] && stamp_before(
            reuse_stamp_q[chirp_ctx][map_write_chirp], deadline
        )) begin
      deadline = reuse_stamp_q[chirp_ctx][map_write_chirp];
    end
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      in_time[mmic] = delivered_q[chirp_ctx][map_write_chirp][mmic] != 0 &&
          first_valid_q[chirp_ctx][map_write_chirp] &&
          stamp_before(trailer_stamp_q[chirp_ctx][map_write_chirp][mmic], deadline);
      if (map_write_bits[mmic] && delivered_q[chirp_ctx][map_write_chirp][mmic] == 0) begin
        received_ok = 1'b0;
      end
      if (!map_write_bits[mmic] && in_time[mmic] &&
          cycle_q >= delivered_q[chirp_ctx][map_write_chirp][mmic] + 64'(ReceivedMargin)) begin
        missing_ok = 1'b0;
      end
      if (map_write_bits[mmic] != in_time[mmic]) begin
        deadline_ok = 1'b0;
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

  // Mark a fragment that met its deadline and ended before the close as received
  // The map write follows the close by a cycle, and a trailer taken in the cycle of the close is cut.
  a_map_missing :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(map_write_valid) || (missing_ok));

  // Decide a chirp closed by its fragments, its deadline or a later chirp on the trailer stamps alone
  a_map_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
                   !(map_write_valid && !cut_q) || (deadline_ok));

endmodule
