// Chirp aligner event builder

module hr_aligner_builder
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter int unsigned NUM_MMIC       = hr_pkg::NumMmic,
    parameter int unsigned DEADLINE_WIDTH = hr_pkg::StampWidth
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Contexts and timing pulses
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [NumContexts-1:0] ctx_open_pulse,
    input logic                          chirp_trigger,

    // Header requests and decisions
    input  logic [NUM_MMIC-1:0]                   port_builder_request,
    input  logic [NUM_MMIC-1:0][ContextWidth-1:0] port_builder_ctx,
    input  logic [NUM_MMIC-1:0][  ChirpWidth-1:0] port_builder_chirp,
    input  logic [NUM_MMIC-1:0][  StampWidth-1:0] port_builder_stamp,
    output logic [NUM_MMIC-1:0]                   builder_port_grant,
    output logic [NUM_MMIC-1:0]                   builder_port_accept,
    output logic [NUM_MMIC-1:0][   SlotWidth-1:0] builder_port_slot,
    output logic [NUM_MMIC-1:0][Log2LenWidth-1:0] builder_port_log2_samples,

    // Fragment ends
    input logic [NUM_MMIC-1:0]                 port_builder_end,
    input logic [NUM_MMIC-1:0][ SlotWidth-1:0] port_builder_end_slot,
    input logic [NUM_MMIC-1:0]                 port_builder_end_good,
    input logic [NUM_MMIC-1:0][StampWidth-1:0] port_builder_end_stamp,
    input logic [NUM_MMIC-1:0]                 port_builder_ending,
    input logic [NUM_MMIC-1:0][ SlotWidth-1:0] port_builder_ending_slot,

    // Oldest stamp each port has not yet resolved
    input logic [NUM_MMIC-1:0][StampWidth-1:0] port_builder_oldest,

    // Chirp close broadcast to the ports
    output logic                 builder_close,
    output logic [SlotWidth-1:0] builder_close_slot,

    // Opened chirps and frame ends in sequence order
    output logic                            builder_readout_valid,
    input  logic                            builder_readout_ready,
    output closed_chirp_t                   builder_readout_chirp,
    output frame_params_t [NumContexts-1:0] builder_readout_params_q,
    input  logic                            readout_builder_free,
    input  logic          [  SlotWidth-1:0] readout_builder_free_slot,

    // Fragment map writes and chirp counts of a buffer
    output logic                  map_write_valid_q,
    output logic                  map_write_buffer_q,
    output logic [ChirpWidth-1:0] map_write_chirp_q,
    output logic [   NumMmic-1:0] map_write_bits_q,
    output logic                  map_limit_valid_q,
    output logic                  map_limit_buffer_q,
    output logic [  ChirpWidth:0] map_limit_chirps_q,

    // Counter pulses
    output logic                                      chirp_closed_q,
    output logic                                      chirp_missing_q,
    output logic                                      chirp_empty_q,
    output logic [     MmicWidth:0]                   missing_count_q,
    output logic [ContextWidth-1:0]                   chirp_ctx_q,
    output logic [    NUM_MMIC-1:0]                   late_fragment_q,
    output logic [    NUM_MMIC-1:0][ContextWidth-1:0] late_ctx_q,

    // Headers that joined the closed chirp and their port stamps
    output logic [NUM_MMIC-1:0]                 close_joined_q,
    output logic [NUM_MMIC-1:0][StampWidth-1:0] close_stamps_q
);

  localparam int unsigned ChirpTimerWidth = 20;
  localparam int unsigned FrameTimerWidth = 24;
  localparam int unsigned OpenCountWidth = 2;
  localparam int unsigned MaskWidth = NUM_MMIC;

  // Context copies taken at frame start
  logic      [   NumContexts-1:0][       ChirpWidth:0]                     ctx_chirps_q;
  logic      [   NumContexts-1:0][     ChirpWidth-1:0]                     ctx_last_q;
  logic      [   NumContexts-1:0][ChirpTimerWidth-1:0]                     ctx_chirp_timeout_q;
  logic      [   NumContexts-1:0][FrameTimerWidth-1:0]                     ctx_frame_timeout_q;
  logic      [   NumContexts-1:0]                                          ctx_buffer_q;
  logic      [   NumContexts-1:0][FrameTimerWidth-1:0]                     frame_timer_q;
  logic      [   NumContexts-1:0]                                          frame_expired_q;
  logic      [   NumContexts-1:0][       ChirpWidth:0]                     open_chirps;
  logic      [   NumContexts-1:0]                                          open_buffer;
  logic      [   NumContexts-1:0]                                          trigger_restart;
  logic      [   NumContexts-1:0][       ChirpWidth:0]                     trigger_count_q;

  // Frame order
  logic                                                                    cur_valid_q;
  logic      [  ContextWidth-1:0]                                          cur_ctx_q;
  logic                                                                    next_valid_q;
  logic      [  ContextWidth-1:0]                                          next_ctx_q;
  logic                                                                    newest_valid_q;
  logic      [  ContextWidth-1:0]                                          newest_ctx_q;
  logic                                                                    cur_valid_after;

  // Oldest unclosed chirp and the open window behind it
  logic      [    ChirpWidth-1:0]                                          close_chirp_q;
  logic      [     SlotWidth-1:0]                                          close_slot_q;
  logic      [OpenCountWidth-1:0]                                          open_count_q;

  // Slot state
  logic      [     RingSlots-1:0]                                          slot_busy_q;
  logic      [     RingSlots-1:0]                                          slot_open_q;
  logic      [     RingSlots-1:0][      MaskWidth-1:0]                     seen_q;
  logic      [     RingSlots-1:0][      MaskWidth-1:0]                     ended_q;
  logic      [     RingSlots-1:0][      MaskWidth-1:0]                     good_q;
  logic      [     RingSlots-1:0][ DEADLINE_WIDTH-1:0]                     deadline_q;
  logic      [     RingSlots-1:0]                                          cut_valid_q;
  logic      [     RingSlots-1:0][ DEADLINE_WIDTH-1:0]                     cut_q;
  logic      [     RingSlots-1:0][       NUM_MMIC-1:0][DEADLINE_WIDTH-1:0] end_stamp_q;
  logic      [     RingSlots-1:0][   ContextWidth-1:0]                     slot_ctx_q;
  logic      [     RingSlots-1:0][       NUM_MMIC-1:0][    StampWidth-1:0] slot_stamp_q;

  // Pending header requests
  logic      [      NUM_MMIC-1:0]                                          pend_q;
  distance_t [      NUM_MMIC-1:0]                                          dist_q;
  logic      [      NUM_MMIC-1:0][   ContextWidth-1:0]                     pend_ctx_q;
  logic      [      NUM_MMIC-1:0][     StampWidth-1:0]                     pend_stamp_q;
  logic      [      NUM_MMIC-1:0][    NumContexts-1:0][DEADLINE_WIDTH-1:0] pend_deadline_q;
  logic      [      NUM_MMIC-1:0]                                          dist_negative;
  logic      [      NUM_MMIC-1:0]                                          dist_in_window;
  logic      [      NUM_MMIC-1:0][      SlotWidth-1:0]                     dist_slot;
  logic      [      NUM_MMIC-1:0]                                          decide_accept;
  logic      [      NUM_MMIC-1:0]                                          decide_late;
  logic      [      NUM_MMIC-1:0]                                          wants_open;
  logic      [   NumContexts-1:0][       NUM_MMIC-1:0][      NUM_MMIC-1:0] pend_first;
  logic      [      NUM_MMIC-1:0][       NUM_MMIC-1:0]                     pend_stamp_first;

  // Close and open decisions
  logic                                                                    close_opened;
  logic                                                                    close_want;
  logic                                                                    close_fire;
  logic                                                                    close_last;
  logic                                                                    close_queued;
  logic                                                                    close_untriggered;
  logic      [     MaskWidth-1:0]                                          close_good;
  logic      [     MaskWidth-1:0]                                          close_in_time;
  logic      [     MaskWidth-1:0]                                          close_header_in_time;
  logic      [     MaskWidth-1:0]                                          close_header_late;
  logic      [     MaskWidth-1:0]                                          close_late;
  logic                                                                    close_drained;
  logic                                                                    close_complete_q;
  logic                                                                    close_ending;
  logic                                                                    frame_close;
  logic      [      ChirpWidth:0]                                          open_index;
  logic                                                                    open_in_next;
  logic      [  ContextWidth-1:0]                                          open_ctx;
  logic                                                                    open_exists;
  logic      [     SlotWidth-1:0]                                          open_slot;
  logic                                                                    open_fire;

  // Compare stamps modulo the counter wrap
  // Only the low DEADLINE_WIDTH bits take part, which the formal harness narrows.
  function automatic logic stamp_before(input logic [DEADLINE_WIDTH-1:0] stamp,
                                        input logic [DEADLINE_WIDTH-1:0] reference);
    logic [DEADLINE_WIDTH-1:0] difference;
    difference = stamp - reference;
    return difference[DEADLINE_WIDTH-1];
  endfunction

  // Compare a stamp with the cutoff of a slot, the earlier of its deadline and its cut
  function automatic logic before_cutoff(input logic [DEADLINE_WIDTH-1:0] stamp,
                                         input logic [SlotWidth-1:0] slot);
    return stamp_before(stamp, deadline_q[slot]) &&
        (!cut_valid_q[slot] || stamp_before(stamp, cut_q[slot]));
  endfunction

  // Distance of a header's chirp from the oldest unclosed chirp
  function automatic distance_t header_distance(input logic [ContextWidth-1:0] ctx,
                                                input logic [ChirpWidth-1:0] chirp);
    if (cur_valid_q && ctx == cur_ctx_q) begin
      return distance_t'(chirp) - distance_t'(close_chirp_q);
    end else if (cur_valid_q && next_valid_q && ctx == next_ctx_q) begin
      return distance_t'(ctx_chirps_q[cur_ctx_q]) - distance_t'(close_chirp_q) + distance_t'(chirp);
    end
    return '1;
  endfunction

  // Distance of an open slot from the oldest unclosed chirp
  function automatic logic [SlotWidth-1:0] slot_distance(input logic [SlotWidth-1:0] slot);
    return slot >= close_slot_q ? slot - close_slot_q : slot + SlotWidth'(RingSlots) - close_slot_q;
  endfunction

  // Capture a context's parameters at its frame start
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx
    assign open_chirps[ctx] = (ChirpWidth + 1)'(ctx_info[ctx].desc.tx_count) <<
        ctx_info[ctx].desc.log2_doppler;
    assign open_buffer[ctx] = ctx_info[ctx].cube_tag == TagCubeB;
    assign trigger_restart[ctx] = chirp_trigger && newest_valid_q &&
        newest_ctx_q == ContextWidth'(ctx) && !(|ctx_open_pulse);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_chirps_q[ctx]             <= '0;
        ctx_last_q[ctx]               <= '0;
        ctx_chirp_timeout_q[ctx]      <= '0;
        ctx_frame_timeout_q[ctx]      <= '0;
        ctx_buffer_q[ctx]             <= 1'b0;
        builder_readout_params_q[ctx] <= '0;
      end else if (ctx_open_pulse[ctx]) begin
        ctx_chirps_q[ctx] <= open_chirps[ctx];
        ctx_chirp_timeout_q[ctx] <= ctx_info[ctx].desc.chirp_timeout;
        ctx_frame_timeout_q[ctx] <= ctx_info[ctx].desc.frame_timeout;
        ctx_buffer_q[ctx] <= open_buffer[ctx];
        ctx_last_q[ctx] <= ChirpWidth'(open_chirps[ctx] - 1'b1);
        builder_readout_params_q[ctx].tx_last <= ctx_info[ctx].desc.tx_count - 1'b1;
        builder_readout_params_q[ctx].raw_first <= ctx_info[ctx].desc.raw_first;
        builder_readout_params_q[ctx].raw_end      <= (ChirpWidth + 1)'(ctx_info[ctx].desc.raw_first) +
            (ChirpWidth + 1)'(ctx_info[ctx].desc.raw_count);
        builder_readout_params_q[ctx].log2_samples <= ctx_info[ctx].desc.log2_samples;
      end
    end

    // Copy the trigger count for the untriggered close
    // The count of a context is final from the frame start of the next one, at least two cycles
    // before that frame is known here, so the copy a cycle late gives the same decisions.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trigger_count_q[ctx] <= '0;
      end else begin
        trigger_count_q[ctx] <= ctx_info[ctx].trigger_count;
      end
    end

    // Run the frame-end timer from frame start and every trigger
    // Expiry is kept until the next frame start of the context, so a trigger after expiry
    // cannot reopen a frame whose remaining chirps are already being closed.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_timer_q[ctx]   <= '0;
        frame_expired_q[ctx] <= 1'b0;
      end else if (discard) begin
        frame_timer_q[ctx]   <= '0;
        frame_expired_q[ctx] <= 1'b0;
      end else if (ctx_open_pulse[ctx]) begin
        frame_timer_q[ctx]   <= ctx_info[ctx].desc.frame_timeout;
        frame_expired_q[ctx] <= 1'b0;
      end else if (trigger_restart[ctx] && !frame_expired_q[ctx]) begin
        frame_timer_q[ctx] <= ctx_frame_timeout_q[ctx];
      end else if (frame_timer_q[ctx] != '0) begin
        frame_timer_q[ctx] <= frame_timer_q[ctx] - 1'b1;
        if (frame_timer_q[ctx] == FrameTimerWidth'(1)) begin
          frame_expired_q[ctx] <= 1'b1;
        end
      end
    end
  end

  // Classify every pending header against the open window
  always_comb begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      dist_negative[port] = dist_q[port] < 0;
      dist_in_window[port] = !dist_negative[port] && dist_q[port] < distance_t'(open_count_q);
      dist_slot[port] = slot_ahead(close_slot_q, SlotWidth'(dist_q[port]));
      wants_open[port] = pend_q[port] && !dist_negative[port] && dist_q[port] >= distance_t'(open_count_q);
      decide_late[port] = pend_q[port] && (dist_negative[port] ||
          (dist_in_window[port] && seen_q[dist_slot[port]][port]));
    end
  end

  // Accept a header into an open chirp unless that chirp closes in this cycle
  always_comb begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      decide_accept[port] = pend_q[port] && dist_in_window[port] && !seen_q[dist_slot[port]][port] &&
          !(close_fire && dist_q[port] == '0);
    end
  end

  // Close the oldest chirp when it is ready
  // Only an opened chirp or the last chirp of a frame needs room in the readout queue, so a run
  // of chirps that never opened closes at one per cycle whatever the readout is doing.
  assign close_opened = open_count_q != '0;
  assign close_last = close_chirp_q == ctx_last_q[cur_ctx_q];
  assign close_queued = close_opened || close_last;
  assign close_good = close_opened ? ended_q[close_slot_q] & good_q[close_slot_q] & close_in_time : '0;

  // Pass the cutoff once no port holds an unresolved beat stamped before it
  always_comb begin
    close_drained = 1'b1;
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (before_cutoff(DEADLINE_WIDTH'(port_builder_oldest[port]), close_slot_q)) begin
        close_drained = 1'b0;
      end
    end
  end

  // Close an untriggered chirp of an older frame without opening it
  // The ingress refuses a header at or above its context's trigger count, and an older context
  // gets no more triggers, so such a chirp can never receive a fragment. Opening it would only
  // hold the next frame back behind the readout of the slot it maps to.
  assign close_untriggered = next_valid_q &&
      (ChirpWidth + 1)'(close_chirp_q) >= trigger_count_q[cur_ctx_q];

  // Close by the frame-end timer, the one close that arrival rather than the stamps decides
  assign frame_close = frame_expired_q[cur_ctx_q];

  always_comb begin
    close_want = 1'b0;
    if (cur_valid_q) begin
      if (close_opened) begin
        close_want = close_complete_q ||
            (slot_open_q[close_slot_q] && close_drained) || (frame_close && !close_ending);
      end else begin
        close_want = frame_close || close_untriggered;
      end
    end
  end

  assign close_fire = close_want && (builder_readout_ready || !close_queued) && !discard;
  assign builder_close = close_fire && close_opened;
  assign builder_close_slot = close_slot_q;

  // Count a joined header stamped at or after the cutoff as late at the close
  assign close_header_late = seen_q[close_slot_q] & ~close_header_in_time;
  assign close_late = builder_close ? close_header_late : '0;

  always_comb begin
    builder_readout_chirp              = '0;
    builder_readout_chirp.opened       = close_opened;
    builder_readout_chirp.slot         = close_slot_q;
    builder_readout_chirp.ctx          = cur_ctx_q;
    builder_readout_chirp.chirp        = close_chirp_q;
    builder_readout_chirp.end_of_frame = close_last;
    builder_readout_chirp.good         = NumMmic'(close_good);
  end

  assign builder_readout_valid = close_fire && close_queued;

  // Open the next chirp in sequence when a pending header reaches past the window
  assign open_index = (ChirpWidth + 1)'(close_chirp_q) + (ChirpWidth + 1)'(open_count_q);
  assign open_in_next = open_index >= ctx_chirps_q[cur_ctx_q];
  assign open_ctx = open_in_next ? next_ctx_q : cur_ctx_q;
  assign open_exists = cur_valid_q && (!open_in_next || next_valid_q);
  assign open_slot = slot_ahead(close_slot_q, SlotWidth'(open_count_q));
  assign open_fire = |wants_open && open_count_q < OpenCountWidth'(RingSlots) && open_exists &&
      !slot_busy_q[open_slot] && !close_fire && !discard;

  // Step the close pointer and the frame order
  assign cur_valid_after = cur_valid_q && !(close_fire && close_last && !next_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q    <= 1'b0;
      cur_ctx_q      <= '0;
      next_valid_q   <= 1'b0;
      next_ctx_q     <= '0;
      newest_valid_q <= 1'b0;
      newest_ctx_q   <= '0;
      close_chirp_q  <= '0;
      close_slot_q   <= '0;
    end else if (discard) begin
      cur_valid_q    <= 1'b0;
      next_valid_q   <= 1'b0;
      newest_valid_q <= 1'b0;
      close_chirp_q  <= '0;
      close_slot_q   <= '0;
    end else begin
      if (close_fire) begin
        close_slot_q <= slot_next(close_slot_q);
        if (close_last) begin
          close_chirp_q <= '0;
          cur_ctx_q     <= next_ctx_q;
          cur_valid_q   <= next_valid_q;
          next_valid_q  <= 1'b0;
        end else begin
          close_chirp_q <= close_chirp_q + 1'b1;
        end
      end

      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx]) begin
          newest_valid_q <= 1'b1;
          newest_ctx_q   <= ContextWidth'(ctx);
          if (cur_valid_after) begin
            next_valid_q <= 1'b1;
            next_ctx_q   <= ContextWidth'(ctx);
          end else begin
            cur_valid_q   <= 1'b1;
            cur_ctx_q     <= ContextWidth'(ctx);
            close_chirp_q <= '0;
          end
        end
      end
    end
  end

  // Count the open chirps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else if (discard) begin
      open_count_q <= '0;
    end else if (close_fire && close_opened) begin
      open_count_q <= open_count_q - 1'b1;
    end else if (open_fire) begin
      open_count_q <= open_count_q + 1'b1;
    end
  end

  // Order the pending deadlines of each context, later port against earlier port
  always_comb begin
    pend_first = '0;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int port = 1; port < NUM_MMIC; port++) begin
        for (int other = 0; other < port; other++) begin
          pend_first[ctx][port][other] =
              stamp_before(pend_deadline_q[port][ctx], pend_deadline_q[other][ctx]);
        end
      end
    end
  end

  // Track the state of every slot
  for (genvar slot = 0; slot < RingSlots; slot++) begin : g_slot
    logic opening;
    logic closing;

    assign opening = open_fire && open_slot == SlotWidth'(slot);
    assign closing = builder_close && close_slot_q == SlotWidth'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_busy_q[slot] <= 1'b0;
        slot_open_q[slot] <= 1'b0;
      end else if (discard) begin
        slot_busy_q[slot] <= 1'b0;
        slot_open_q[slot] <= 1'b0;
      end else begin
        if (opening) begin
          slot_busy_q[slot] <= 1'b1;
          slot_open_q[slot] <= 1'b1;
        end else if (closing) begin
          slot_open_q[slot] <= 1'b0;
        end
        if (readout_builder_free && readout_builder_free_slot == SlotWidth'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end

    // Lower the deadline to the earliest one of a pending header of this chirp or a later one
    // The opening header is pending in the same cycle, so a slot never opens without a deadline.
    logic [NUM_MMIC-1:0] eligible_open;
    logic [NUM_MMIC-1:0] eligible_kept;
    logic [NUM_MMIC-1:0] eligible;
    logic [NumContexts-1:0][NUM_MMIC-1:0] below_deadline;
    logic [NumContexts-1:0][NUM_MMIC-1:0] take;
    logic [ContextWidth-1:0] deadline_ctx;
    logic [DEADLINE_WIDTH-1:0] deadline_next;

    always_comb begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        eligible_open[port] = pend_q[port] && !dist_negative[port] &&
            dist_q[port] >= distance_t'(open_count_q);
        eligible_kept[port] = pend_q[port] && !dist_negative[port] &&
            dist_q[port] >= distance_t'(slot_distance(SlotWidth'(slot)));
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          below_deadline[ctx][port] = stamp_before(pend_deadline_q[port][ctx], deadline_q[slot]);
        end
      end
    end

    assign eligible = opening ? eligible_open : eligible_kept;
    assign deadline_ctx = opening ? open_ctx : slot_ctx_q[slot];

    // Take the first earliest eligible deadline, if it is below the current one
    // Stamps in flight lie well within half the stamp range, so the pairwise order is a total
    // order and this gives the minimum, as a compare chain over the ports would.
    always_comb begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int port = 0; port < NUM_MMIC; port++) begin
          take[ctx][port] = eligible[port] && (opening || below_deadline[ctx][port]);
          for (int other = 0; other < NUM_MMIC; other++) begin
            if (other < port && eligible[other] && !pend_first[ctx][port][other]) begin
              take[ctx][port] = 1'b0;
            end
            if (other > port && eligible[other] && pend_first[ctx][other][port]) begin
              take[ctx][port] = 1'b0;
            end
          end
        end
      end
    end

    always_comb begin
      deadline_next = take[deadline_ctx] == '0 ? deadline_q[slot] : '0;
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (take[deadline_ctx][port]) begin
          deadline_next = deadline_next | pend_deadline_q[port][deadline_ctx];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deadline_q[slot] <= '0;
        slot_ctx_q[slot] <= '0;
      end else begin
        if (opening || slot_open_q[slot]) begin
          deadline_q[slot] <= deadline_next;
        end
        if (opening) begin
          slot_ctx_q[slot] <= open_ctx;
        end
      end
    end

    // Keep the port stamp of every header that joins the chirp
    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (decide_accept[port] && dist_slot[port] == SlotWidth'(slot)) begin
          slot_stamp_q[slot][port] <= pend_stamp_q[port];
        end
      end
    end

    // Keep the trailer stamp of every fragment end
    always_ff @(posedge clk) begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (slot_open_q[slot] && port_builder_end[port] &&
            port_builder_end_slot[port] == SlotWidth'(slot)) begin
          end_stamp_q[slot][port] <= DEADLINE_WIDTH'(port_builder_end_stamp[port]);
        end
      end
    end

    // Record headers and fragment ends of the open chirp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[slot]  <= '0;
        ended_q[slot] <= '0;
        good_q[slot]  <= '0;
      end else if (opening) begin
        seen_q[slot]  <= '0;
        ended_q[slot] <= '0;
        good_q[slot]  <= '0;
      end else if (slot_open_q[slot]) begin
        for (int port = 0; port < NUM_MMIC; port++) begin
          if (decide_accept[port] && dist_slot[port] == SlotWidth'(slot)) begin
            seen_q[slot][port] <= 1'b1;
          end
          if (port_builder_end[port] && port_builder_end_slot[port] == SlotWidth'(slot)) begin
            ended_q[slot][port] <= 1'b1;
            good_q[slot][port]  <= port_builder_end_good[port];
          end
        end
      end
    end
  end

  // Judge each fragment end and each joined header against the cutoff
  always_comb begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      close_in_time[port] = before_cutoff(end_stamp_q[close_slot_q][port], close_slot_q);
      close_header_in_time[port] =
          before_cutoff(DEADLINE_WIDTH'(slot_stamp_q[close_slot_q][port]), close_slot_q);
    end
  end

  // Hold a cut close while a trailer of the chirp is still on its way
  always_comb begin
    close_ending = 1'b0;
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (port_builder_ending[port] && port_builder_ending_slot[port] == close_slot_q) begin
        close_ending = 1'b1;
      end
    end
  end

  // Settle a chirp whose fragments have all ended once no port holds a beat up to their trailers
  // A header of a chirp three places later can still lower the cutoff until then. The result is
  // registered to keep sixteen stamp compares off the close path, which is safe because ended
  // fragments keep their stamps and every port's oldest stamp only moves forward.
  logic close_settled;

  always_comb begin
    close_settled = 1'b1;
    for (int port = 0; port < NUM_MMIC; port++) begin
      for (int other = 0; other < NUM_MMIC; other++) begin
        if (!stamp_before(
                end_stamp_q[close_slot_q][other], DEADLINE_WIDTH'(port_builder_oldest[port])
            )) begin
          close_settled = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_complete_q <= 1'b0;
    end else begin
      close_complete_q <= close_opened && &ended_q[close_slot_q] && close_settled && !close_fire &&
          !discard;
    end
  end

  // Order the pending header stamps, later port against earlier port
  always_comb begin
    pend_stamp_first = '0;
    for (int port = 1; port < NUM_MMIC; port++) begin
      for (int other = 0; other < port; other++) begin
        pend_stamp_first[port][other] =
            stamp_before(DEADLINE_WIDTH'(pend_stamp_q[port]), DEADLINE_WIDTH'(pend_stamp_q[other]));
      end
    end
  end

  for (genvar slot = 0; slot < RingSlots; slot++) begin : g_cut
    logic                           opening;
    distance_t                      slot_offset;
    distance_t                      reuse_distance;
    logic      [      NUM_MMIC-1:0] needs_slot;
    logic      [      NUM_MMIC-1:0] below_cut;
    logic      [      NUM_MMIC-1:0] take_cut;
    logic      [DEADLINE_WIDTH-1:0] cut_next;

    // Lower the cut to the earliest stamp of a pending header that needs this slot again
    assign opening = open_fire && open_slot == SlotWidth'(slot);
    assign slot_offset = opening ? distance_t'(open_count_q) : distance_t'(slot_distance(
        SlotWidth'(slot)
    ));
    assign reuse_distance = slot_offset + distance_t'(RingSlots);

    always_comb begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        needs_slot[port] = pend_q[port] && !dist_negative[port] && dist_q[port] >= reuse_distance;
        below_cut[port]  = stamp_before(DEADLINE_WIDTH'(pend_stamp_q[port]), cut_q[slot]);
      end
    end

    always_comb begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        take_cut[port] = needs_slot[port] && (opening || !cut_valid_q[slot] || below_cut[port]);
        for (int other = 0; other < NUM_MMIC; other++) begin
          if (other < port && needs_slot[other] && !pend_stamp_first[port][other]) begin
            take_cut[port] = 1'b0;
          end
          if (other > port && needs_slot[other] && pend_stamp_first[other][port]) begin
            take_cut[port] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      cut_next = '0;
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (take_cut[port]) begin
          cut_next = cut_next | DEADLINE_WIDTH'(pend_stamp_q[port]);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_valid_q[slot] <= 1'b0;
        cut_q[slot]       <= '0;
      end else if (opening) begin
        cut_valid_q[slot] <= |take_cut;
        cut_q[slot]       <= cut_next;
      end else if (slot_open_q[slot] && |take_cut) begin
        cut_valid_q[slot] <= 1'b1;
        cut_q[slot]       <= cut_next;
      end
    end
  end

  // Keep each pending header's distance in step with the close pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
      dist_q <= '0;
    end else if (discard) begin
      pend_q <= '0;
    end else begin
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (port_builder_request[port]) begin
          pend_q[port] <= 1'b1;
          dist_q[port] <= header_distance(
              port_builder_ctx[port], port_builder_chirp[port]
          ) - distance_t'(close_fire);
        end else begin
          if (decide_accept[port] || decide_late[port]) begin
            pend_q[port] <= 1'b0;
          end
          dist_q[port] <= dist_q[port] - distance_t'(close_fire);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (port_builder_request[port]) begin
        pend_ctx_q[port]   <= port_builder_ctx[port];
        pend_stamp_q[port] <= port_builder_stamp[port];
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          pend_deadline_q[port][ctx] <= DEADLINE_WIDTH'(port_builder_stamp[port]) +
              DEADLINE_WIDTH'(ctx_chirp_timeout_q[ctx]);
        end
      end
    end
  end

  // Answer the ports
  always_comb begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      builder_port_grant[port] = decide_accept[port] || decide_late[port];
      builder_port_accept[port] = decide_accept[port];
      builder_port_slot[port] = dist_slot[port];
      builder_port_log2_samples[port] = builder_readout_params_q[slot_ctx_q[dist_slot[port]]].log2_samples;
    end
  end

  // Pass on the stamps of the closed chirp
  always_ff @(posedge clk) begin
    if (close_fire) begin
      close_stamps_q <= slot_stamp_q[close_slot_q];
    end
  end

  // Owe a late pulse of the close to a port whose header is found late in the same cycle
  // A port's header decisions are at least three cycles apart, so one owed pulse per port is enough.
  logic [NUM_MMIC-1:0]                   owed_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] owed_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= close_late & (decide_late | owed_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_MMIC; port++) begin
      if (close_late[port]) begin
        owed_ctx_q[port] <= cur_ctx_q;
      end
    end
  end

  // Write the fragment map and pulse the counters at every close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_write_valid_q  <= 1'b0;
      map_limit_valid_q  <= 1'b0;
      chirp_closed_q     <= 1'b0;
      chirp_missing_q    <= 1'b0;
      chirp_empty_q      <= 1'b0;
      late_fragment_q    <= '0;
      map_write_buffer_q <= 1'b0;
      map_write_chirp_q  <= '0;
      map_write_bits_q   <= '0;
      map_limit_buffer_q <= 1'b0;
      map_limit_chirps_q <= '0;
      missing_count_q    <= '0;
      chirp_ctx_q        <= '0;
      late_ctx_q         <= '0;
      close_joined_q     <= '0;
    end else begin
      map_write_valid_q <= close_fire;
      chirp_closed_q    <= close_fire;
      chirp_missing_q   <= close_fire && close_good != {MaskWidth{1'b1}};
      chirp_empty_q     <= close_fire && close_good == '0;
      late_fragment_q   <= decide_late | owed_q | close_late;
      if (close_fire) begin
        map_write_buffer_q <= ctx_buffer_q[cur_ctx_q];
        map_write_chirp_q  <= close_chirp_q;
        map_write_bits_q   <= NumMmic'(close_good);
        missing_count_q    <= (MmicWidth + 1)'(NUM_MMIC - $countones(close_good));
        chirp_ctx_q        <= cur_ctx_q;
      end
      for (int port = 0; port < NUM_MMIC; port++) begin
        if (decide_late[port]) begin
          late_ctx_q[port] <= pend_ctx_q[port];
        end else if (owed_q[port]) begin
          late_ctx_q[port] <= owed_ctx_q[port];
        end else if (close_late[port]) begin
          late_ctx_q[port] <= cur_ctx_q;
        end
      end
      close_joined_q    <= builder_close ? seen_q[close_slot_q] & ~close_header_late : '0;
      map_limit_valid_q <= |ctx_open_pulse;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx]) begin
          map_limit_buffer_q <= open_buffer[ctx];
          map_limit_chirps_q <= open_chirps[ctx];
        end
      end
    end
  end

endmodule
