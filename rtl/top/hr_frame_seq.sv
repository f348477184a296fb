// Frame sequencer

module hr_frame_seq
  import hr_pkg::*;
#(
    parameter  int unsigned RANGE_LEN_MAX    = 1024,
    parameter  int unsigned KEPT_BINS_MAX    = 512,
    parameter  int unsigned DOPPLER_LEN_MAX  = 256,
    parameter  int unsigned TX_MAX           = 12,
    parameter  int unsigned AZIMUTH_LEN_MAX  = 128,
    parameter  int unsigned MAP_CELLS_MAX    = 65536,
    parameter  int unsigned LIST_RECORDS_MAX = 4096,
    localparam int unsigned Buffers          = 2,
    localparam int unsigned TableCount       = 5,
    localparam int unsigned RingIndexWidth   = 3
) (
    input logic clk,
    input logic rst_n,

    // Timing pulses
    input  logic frame_start,
    input  logic chirp_trigger,
    output logic seq_chirp_trigger,

    // Registers
    input  logic                                                         ctrl_enable,
    input  logic                                                         abort_request,
    input  logic   [FrameNumberWidth-1:0]                                expected_frame,
    input  logic   [  RingIndexWidth-1:0]                                ring_producer,
    input  logic   [     RingEntries-1:0][       15:0][ApbDataWidth-1:0] desc_words,
    input  logic   [   AxiAddrWidth-1:12]                                cube_a_base,
    input  logic   [   AxiAddrWidth-1:12]                                cube_b_base,
    input  logic   [   AxiAddrWidth-1:12]                                spare_base,
    output logic   [  RingIndexWidth-1:0]                                ring_consumer,
    output logic   [FrameNumberWidth-1:0]                                frame_number,
    output logic                                                         abort_active,
    output logic                                                         abort_next,
    output logic                                                         abort_done,
    output owner_e [         Buffers-1:0]                                buffer_owner,
    output logic   [      TableCount-1:0][Buffers-1:0]                   locked_banks,

    // Event pulses for the interrupt and counter registers
    output logic frame_done_pulse,
    output logic frame_skipped_pulse,
    output logic desc_refused_pulse,
    output logic abort_done_pulse,

    // Ingest contexts
    output ingest_ctx_t [ NumContexts-1:0] ctx_info,
    output logic        [ NumContexts-1:0] ctx_open_pulse,
    input  logic                           eof_valid,
    input  logic        [ContextWidth-1:0] eof_ctx,

    // Memory port
    input  logic [NumTags-1:0] tag_readable,
    input  logic               mem_idle,
    input  logic               units_idle,
    output logic [NumTags-1:0] tag_open,

    // Post stage
    output logic                         post_start,
    output logic                         post_busy,
    output desc_t                        post_desc,
    output logic  [   AxiAddrWidth-1:12] post_cube_base,
    output logic  [        TagWidth-1:0] post_cube_tag,
    output logic  [   AxiAddrWidth-1:12] post_spare_base,
    output logic  [FrameNumberWidth-1:0] post_frame_number,
    output logic  [                15:0] post_desc_tag,
    input  logic                         doppler_done,
    input  logic                         report_done
);

  localparam int unsigned CountWidth = ChirpWidth + 1;
  localparam int unsigned ChirpsWidth = ChirpWidth + 2;

  // Ring entries, decoded and checked
  desc_t  [     RingEntries-1:0]                       entry_desc;
  logic   [     RingEntries-1:0]                       entry_ok;
  logic   [  RingIndexWidth-1:0]                       ring_count;

  // Buffers
  owner_e [         Buffers-1:0]                       owner_q;
  desc_t  [         Buffers-1:0]                       buffer_desc_q;
  logic   [         Buffers-1:0][FrameNumberWidth-1:0] buffer_frame_q;
  logic   [         Buffers-1:0][   AxiAddrWidth-1:12] buffer_base_q;
  logic                                                older_q;

  // Contexts
  logic   [     NumContexts-1:0]                       ctx_open_q;
  logic   [     NumContexts-1:0]                       ctx_buffer_q;
  logic   [     NumContexts-1:0][      CountWidth-1:0] ctx_trigger_q;
  logic   [     NumContexts-1:0][     ChirpsWidth-1:0] ctx_chirps;
  logic                                                newest_q;
  logic                                                newest_valid_q;

  // Post stage
  logic                                                post_valid_q;
  logic                                                post_buffer_q;
  logic   [   AxiAddrWidth-1:12]                       spare_base_q;
  logic   [       GroupsMax-1:0]                       group_mask_q;
  logic                                                doppler_done_q;
  logic                                                report_done_q;

  // Ring, numbering and abort
  logic   [  RingIndexWidth-1:0]                       consumer_q;
  logic                                                last_valid_q;
  logic                                                last_buffer_q;
  logic   [FrameNumberWidth-1:0]                       frame_number_q;
  logic                                                restart_q;
  logic                                                abort_q;
  logic                                                abort_d;
  logic   [                 1:0]                       abort_age_q;
  logic                                                abort_done_q;
  logic                                                mem_idle_q;
  logic                                                units_idle_q;
  logic                                                units_idle_s2_q;

  // Input stage and output pulses
  logic                                                frame_start_q;
  logic                                                trigger_q;
  logic                                                trigger_out_q;
  logic   [     NumContexts-1:0]                       ctx_open_pulse_q;
  logic   [         NumTags-1:0]                       tag_open_q;
  logic                                                post_start_q;
  logic                                                frame_done_q;
  logic                                                skipped_q;
  logic                                                refused_q;
  logic                                                abort_done_pulse_q;
  logic   [      TableCount-1:0][         Buffers-1:0] locked_q;
  logic   [      TableCount-1:0][         Buffers-1:0] locked_d;

  // Frame start decision
  logic                                                accept;
  logic   [         Buffers-1:0]                       buffer_free;
  logic                                                take_buffer;
  logic                                                take_ctx;
  logic                                                resources;
  logic                                                ring_empty;
  logic                                                repeat_ok;
  logic   [                 1:0]                       head;
  logic                                                load_ring;
  logic                                                load_repeat;
  logic                                                load;
  logic                                                refuse;
  logic                                                skip;
  desc_t                                               new_desc;
  logic   [FrameNumberWidth-1:0]                       new_number;

  // Post start and release
  logic                                                candidate;
  logic                                                candidate_ctx_open;
  logic   [        TagWidth-1:0]                       candidate_tag;
  logic   [       GroupsMax-1:0]                       candidate_groups;
  logic                                                post_go;
  logic                                                groups_ready;
  logic                                                release_post;
  logic                                                abort_finish;
  logic                                                trigger_counted;

  // Decode and check every ring entry ahead of its frame start
  for (genvar entry = 0; entry < RingEntries; entry++) begin : g_entry
    hr_frame_seq_check #(
        .RANGE_LEN_MAX   (RANGE_LEN_MAX),
        .KEPT_BINS_MAX   (KEPT_BINS_MAX),
        .DOPPLER_LEN_MAX (DOPPLER_LEN_MAX),
        .TX_MAX          (TX_MAX),
        .AZIMUTH_LEN_MAX (AZIMUTH_LEN_MAX),
        .MAP_CELLS_MAX   (MAP_CELLS_MAX),
        .LIST_RECORDS_MAX(LIST_RECORDS_MAX)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .words    (desc_words[entry]),
        .desc     (entry_desc[entry]),
        .desc_ok_q(entry_ok[entry])
    );
  end

  // Register the timing pulses
  // The trigger leaves two cycles late, in step with the open pulse, so that a trigger in the
  // cycle of its frame start counts for the new context here and in the aligner alike.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q   <= 1'b0;
      trigger_q       <= 1'b0;
      trigger_out_q   <= 1'b0;
      mem_idle_q      <= 1'b0;
      units_idle_q    <= 1'b0;
      units_idle_s2_q <= 1'b0;
    end else begin
      frame_start_q   <= frame_start;
      trigger_q       <= chirp_trigger;
      trigger_out_q   <= trigger_q && !abort_q;
      mem_idle_q      <= mem_idle;
      units_idle_q    <= units_idle;
      units_idle_s2_q <= units_idle_q;
    end
  end

  // Decide the fate of an accepted frame start
  assign ring_count = ring_producer - consumer_q;
  assign ring_empty = ring_count == '0;
  assign head = consumer_q[1:0];
  assign accept = frame_start_q && ctrl_enable && !abort_q;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_free
    assign buffer_free[buffer] = owner_q[buffer] == OwnerFree;
  end

  assign take_buffer = !buffer_free[0];
  assign take_ctx = ctx_open_q[0];
  assign resources = (|buffer_free) && !(&ctx_open_q);
  assign repeat_ok = last_valid_q && buffer_desc_q[last_buffer_q].repeat_last;

  assign load_ring = accept && resources && !ring_empty && entry_ok[head];
  assign refuse = accept && resources && !ring_empty && !entry_ok[head];
  assign load_repeat = accept && resources && ring_empty && repeat_ok;
  assign load = load_ring || load_repeat;
  assign skip = accept && (!resources || (ring_empty && !repeat_ok));

  assign new_desc = ring_empty ? buffer_desc_q[last_buffer_q] : entry_desc[head];
  assign new_number = restart_q ? expected_frame : frame_number_q + 1'b1;

  // Pick the oldest ingest buffer whose frame has passed the cube writer
  assign candidate = (owner_q[older_q] == OwnerIngest) ? older_q : !older_q;
  assign candidate_ctx_open = (ctx_open_q[0] && ctx_buffer_q[0] == candidate) ||
      (ctx_open_q[1] && ctx_buffer_q[1] == candidate);
  assign candidate_tag = candidate ? TagCubeB : TagCubeA;
  assign post_go = !abort_q && !post_valid_q && owner_q[candidate] == OwnerIngest &&
      !candidate_ctx_open && tag_readable[candidate_tag];

  always_comb begin
    for (int group = 0; group < GroupsMax; group++) begin
      candidate_groups[group] = group < int'(buffer_desc_q[candidate].kept_bins[KeptWidth-1:4]);
    end
  end

  // Release the post buffer once every group, read and the header are done
  // An abort does not hold the release back. The report writer can signal a header answered before
  // the abort as late as the abort's fourth cycle, and that frame is done.
  assign groups_ready = &(tag_readable[TagGroupBase+:GroupsMax] | ~group_mask_q);
  assign release_post = post_valid_q && doppler_done_q && report_done_q && groups_ready;

  // Finish the abort once the port, the post units and the ingest lanes have been idle in one cycle
  // Both idle flags arrive two cycles late, and the age keeps that cycle after the units took
  // the abort, so a request made just before the abort is seen in the port.
  assign abort_finish = abort_q && abort_age_q == 2'd3 && mem_idle_q && units_idle_s2_q;

  // Start an abort on request, unless one runs
  // Every unit registers abort_next at its own input, so each unit's copy is high in the same
  // cycles as abort_q and the broadcast to the units starts at a flop in each unit.
  assign abort_d = abort_finish ? 1'b0 : abort_q || abort_request;

  // Count triggers for the newest open context, saturating at its chirp count
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_chirps
    assign ctx_chirps[ctx] = ChirpsWidth'(buffer_desc_q[ctx_buffer_q[ctx]].tx_count) <<
        buffer_desc_q[ctx_buffer_q[ctx]].log2_doppler;
  end

  assign trigger_counted = trigger_q && !abort_q && !load && newest_valid_q &&
      ctx_open_q[newest_q] &&
      ChirpsWidth'(ctx_trigger_q[newest_q]) < ctx_chirps[newest_q];

  // Step buffer ownership and the contexts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q        <= {OwnerFree, OwnerFree};
      older_q        <= 1'b0;
      ctx_open_q     <= '0;
      ctx_buffer_q   <= '0;
      ctx_trigger_q  <= '0;
      newest_q       <= 1'b0;
      newest_valid_q <= 1'b0;
      post_valid_q   <= 1'b0;
      post_buffer_q  <= 1'b0;
      group_mask_q   <= '0;
      doppler_done_q <= 1'b0;
      report_done_q  <= 1'b0;
    end else if (abort_finish) begin
      owner_q        <= {OwnerFree, OwnerFree};
      ctx_open_q     <= '0;
      newest_valid_q <= 1'b0;
      post_valid_q   <= 1'b0;
      doppler_done_q <= 1'b0;
      report_done_q  <= 1'b0;
    end else begin
      if (trigger_counted) begin
        ctx_trigger_q[newest_q] <= ctx_trigger_q[newest_q] + 1'b1;
      end

      if (eof_valid && !abort_q) begin
        ctx_open_q[eof_ctx] <= 1'b0;
      end

      if (post_valid_q && doppler_done) begin
        doppler_done_q <= 1'b1;
      end
      if (post_valid_q && report_done) begin
        report_done_q <= 1'b1;
      end

      if (release_post) begin
        owner_q[post_buffer_q] <= OwnerFree;
        post_valid_q           <= 1'b0;
      end

      if (post_go) begin
        owner_q[candidate] <= OwnerPost;
        post_valid_q       <= 1'b1;
        post_buffer_q      <= candidate;
        group_mask_q       <= candidate_groups;
        doppler_done_q     <= 1'b0;
        report_done_q      <= 1'b0;
      end

      if (load) begin
        owner_q[take_buffer] <= OwnerIngest;
        older_q                 <= (owner_q[!take_buffer] == OwnerIngest &&
                                    !(post_go && candidate == !take_buffer)) ?
            !take_buffer : take_buffer;
        ctx_open_q[take_ctx] <= 1'b1;
        ctx_buffer_q[take_ctx] <= take_buffer;
        ctx_trigger_q[take_ctx] <= CountWidth'(trigger_q);
        newest_q <= take_ctx;
        newest_valid_q <= 1'b1;
      end
    end
  end

  // Store the frame of a taken buffer
  always_ff @(posedge clk) begin
    if (load) begin
      buffer_desc_q[take_buffer]  <= new_desc;
      buffer_frame_q[take_buffer] <= new_number;
      buffer_base_q[take_buffer]  <= take_buffer ? cube_b_base : cube_a_base;
    end
    if (post_go) begin
      spare_base_q <= spare_base;
    end
  end

  // Step the ring, the frame numbers and the abort
  // A request during an abort is dropped, because the running abort already covers it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_q     <= '0;
      last_valid_q   <= 1'b0;
      last_buffer_q  <= 1'b0;
      frame_number_q <= '0;
      restart_q      <= 1'b1;
      abort_q        <= 1'b0;
      abort_age_q    <= '0;
      abort_done_q   <= 1'b1;
    end else begin
      if (accept) begin
        frame_number_q <= new_number;
        restart_q      <= 1'b0;
        abort_done_q   <= 1'b0;
      end
      if (load_ring || refuse) begin
        consumer_q <= consumer_q + 1'b1;
      end
      if (load) begin
        last_valid_q  <= 1'b1;
        last_buffer_q <= take_buffer;
      end

      if (abort_q && abort_age_q != 2'd3) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
      abort_q <= abort_d;
      if (abort_finish) begin
        abort_age_q  <= '0;
        abort_done_q <= 1'b1;
        consumer_q   <= ring_producer;
        last_valid_q <= 1'b0;
        restart_q    <= 1'b1;
      end
    end
  end

  // Lock every bank named by a frame in flight or a descriptor in the ring
  always_comb begin
    logic [1:0] entry;
    locked_d = '0;
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (owner_q[buffer] != OwnerFree) begin
        locked_d[TableRangeWindow][buffer_desc_q[buffer].bank_range_window]     = 1'b1;
        locked_d[TableDopplerWindow][buffer_desc_q[buffer].bank_doppler_window] = 1'b1;
        locked_d[TableRxCal][buffer_desc_q[buffer].bank_rx_cal]                 = 1'b1;
        locked_d[TableVaCal][buffer_desc_q[buffer].bank_va_cal]                 = 1'b1;
        locked_d[TableAntenna][buffer_desc_q[buffer].bank_antenna]              = 1'b1;
      end
    end
    for (int step = 0; step < RingEntries; step++) begin
      entry = head + 2'(step);
      if (step < int'(ring_count)) begin
        locked_d[TableRangeWindow][entry_desc[entry].bank_range_window]     = 1'b1;
        locked_d[TableDopplerWindow][entry_desc[entry].bank_doppler_window] = 1'b1;
        locked_d[TableRxCal][entry_desc[entry].bank_rx_cal]                 = 1'b1;
        locked_d[TableVaCal][entry_desc[entry].bank_va_cal]                 = 1'b1;
        locked_d[TableAntenna][entry_desc[entry].bank_antenna]              = 1'b1;
      end
    end
  end

  // Register the event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_pulse_q   <= '0;
      tag_open_q         <= '0;
      post_start_q       <= 1'b0;
      frame_done_q       <= 1'b0;
      skipped_q          <= 1'b0;
      refused_q          <= 1'b0;
      abort_done_pulse_q <= 1'b0;
      locked_q           <= '0;
    end else begin
      ctx_open_pulse_q   <= '0;
      tag_open_q         <= '0;
      post_start_q       <= post_go;
      frame_done_q       <= release_post;
      skipped_q          <= skip;
      refused_q          <= refuse;
      abort_done_pulse_q <= abort_finish;
      locked_q           <= locked_d;
      if (load) begin
        ctx_open_pulse_q[take_ctx] <= 1'b1;
        tag_open_q[take_buffer?TagCubeB : TagCubeA] <= 1'b1;
        tag_open_q[take_buffer?TagRawB : TagRawA] <= 1'b1;
      end
      if (post_go) begin
        tag_open_q[TagReport] <= 1'b1;
        tag_open_q[TagGroupBase+:GroupsMax] <= candidate_groups;
      end
    end
  end

  // Drive the contexts
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx
    always_comb begin
      ctx_info[ctx].open          = ctx_open_q[ctx];
      ctx_info[ctx].frame_number  = buffer_frame_q[ctx_buffer_q[ctx]];
      ctx_info[ctx].trigger_count = ctx_trigger_q[ctx];
      ctx_info[ctx].cube_base     = buffer_base_q[ctx_buffer_q[ctx]];
      ctx_info[ctx].cube_tag      = ctx_buffer_q[ctx] ? TagCubeB : TagCubeA;
      ctx_info[ctx].desc          = buffer_desc_q[ctx_buffer_q[ctx]];
    end
  end

  assign ctx_open_pulse      = ctx_open_pulse_q;
  assign seq_chirp_trigger   = trigger_out_q;

  // Drive the post stage
  assign post_start          = post_start_q;
  assign post_busy           = post_valid_q;
  assign post_desc           = buffer_desc_q[post_buffer_q];
  assign post_cube_base      = buffer_base_q[post_buffer_q];
  assign post_cube_tag       = post_buffer_q ? TagCubeB : TagCubeA;
  assign post_spare_base     = spare_base_q;
  assign post_frame_number   = buffer_frame_q[post_buffer_q];
  assign post_desc_tag       = buffer_desc_q[post_buffer_q].tag;
  assign tag_open            = tag_open_q;

  // Drive the register view
  assign ring_consumer       = consumer_q;
  assign frame_number        = frame_number_q;
  assign abort_active        = abort_q;
  assign abort_next          = abort_d;
  assign abort_done          = abort_done_q;
  assign buffer_owner        = owner_q;
  assign locked_banks        = locked_q;
  assign frame_done_pulse    = frame_done_q;
  assign frame_skipped_pulse = skipped_q;
  assign desc_refused_pulse  = refused_q;
  assign abort_done_pulse    = abort_done_pulse_q;

endmodule
