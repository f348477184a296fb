// Frame sequencer formal harness

module hr_frame_seq_formal
  import hr_pkg::*;
(
    input logic clk,

    // Timing pulses and registers
    input logic                                           frame_start,
    input logic                                           chirp_trigger,
    input logic                                           ctrl_enable,
    input logic                                           abort_request,
    input logic [FrameNumberWidth-1:0]                    expected_frame,
    input logic [                 2:0]                    ring_producer,
    input logic [     RingEntries-1:0][15:0][ApbDataWidth-1:0] desc_words,

    // Ingest, memory port and post stage
    input logic                    eof_valid,
    input logic [ContextWidth-1:0] eof_ctx,
    input logic [     NumTags-1:0] tag_readable,
    input logic                    mem_idle,
    input logic                    units_idle,
    input logic                    doppler_done,
    input logic                    report_done
);

  localparam int unsigned Buffers = 2;

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // DUT ports
  logic                                        seq_chirp_trigger;
  logic        [                  2:0]         ring_consumer;
  logic        [ FrameNumberWidth-1:0]         frame_number;
  logic                                        abort_active;
  logic                                        abort_next;
  logic                                        abort_done;
  owner_e      [          Buffers-1:0]         buffer_owner;
  logic        [                  4:0][Buffers-1:0] locked_banks;
  logic                                        frame_done_pulse;
  logic                                        frame_skipped_pulse;
  logic                                        desc_refused_pulse;
  logic                                        abort_done_pulse;
  ingest_ctx_t [      NumContexts-1:0]         ctx_info;
  logic        [      NumContexts-1:0]         ctx_open_pulse;
  logic        [          NumTags-1:0]         tag_open;
  logic                                        post_start;
  logic                                        post_busy;
  desc_t                                       post_desc;
  logic        [    AxiAddrWidth-1:12]         post_cube_base;
  logic        [          TagWidth-1:0]        post_cube_tag;
  logic        [    AxiAddrWidth-1:12]         post_spare_base;
  logic        [ FrameNumberWidth-1:0]         post_frame_number;
  logic        [                 15:0]         post_desc_tag;

  // Keep the ring producer within four entries of the consumer
  always_comb begin
    assume (3'(ring_producer - ring_consumer) <= 3'd4);
  end

  hr_frame_seq u_frame_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_start        (frame_start),
      .chirp_trigger      (chirp_trigger),
      .seq_chirp_trigger  (seq_chirp_trigger),
      .ctrl_enable        (ctrl_enable),
      .abort_request      (abort_request),
      .expected_frame     (expected_frame),
      .ring_producer      (ring_producer),
      .desc_words         (desc_words),
      .cube_a_base        ('0),
      .cube_b_base        ('0),
      .spare_base         ('0),
      .ring_consumer      (ring_consumer),
      .frame_number       (frame_number),
      .abort_active       (abort_active),
      .abort_next         (abort_next),
      .abort_done         (abort_done),
      .buffer_owner       (buffer_owner),
      .locked_banks       (locked_banks),
      .frame_done_pulse   (frame_done_pulse),
      .frame_skipped_pulse(frame_skipped_pulse),
      .desc_refused_pulse (desc_refused_pulse),
      .abort_done_pulse   (abort_done_pulse),
      .ctx_info           (ctx_info),
      .ctx_open_pulse     (ctx_open_pulse),
      .eof_valid          (eof_valid),
      .eof_ctx            (eof_ctx),
      .tag_readable       (tag_readable),
      .mem_idle           (mem_idle),
      .units_idle         (units_idle),
      .tag_open           (tag_open),
      .post_start         (post_start),
      .post_busy          (post_busy),
      .post_desc          (post_desc),
      .post_cube_base     (post_cube_base),
      .post_cube_tag      (post_cube_tag),
      .post_spare_base    (post_spare_base),
      .post_frame_number  (post_frame_number),
      .post_desc_tag      (post_desc_tag),
      .doppler_done       (doppler_done),
      .report_done        (report_done)
  );

  // Buffer of a cube tag
  function automatic logic tag_buffer(input logic [TagWidth-1:0] tag);
    return tag == TagCubeB;
  endfunction

  // Previous-cycle view of the inputs and outputs the rules refer to
  owner_e [Buffers-1:0]  owner_prev_q;
  logic                  frame_start_q;
  logic                  frame_start_accept_q;
  logic                  abort_prev_q;
  logic                  abort_next_prev_q;
  logic                  post_busy_prev_q;
  logic                  post_buffer_prev_q;
  logic [NumTags-1:0]    tag_readable_prev_q;
  logic [Buffers-1:0]    ingest_ctx_prev_q;
  logic [KeptWidth-1:0]  kept_prev_q;
  logic                  mem_idle_q;
  logic                  mem_idle_prev_q;
  logic                   units_idle_q;
  logic                   units_idle_s2_q;
  logic                   units_idle_prev_q;

  // Completion seen since the frame in post started
  logic                  doppler_seen_q;
  logic                  report_seen_q;
  logic                  doppler_seen_prev_q;
  logic                  report_seen_prev_q;

  // Shadow owners, stepped by the sequencer's event pulses
  owner_e [Buffers-1:0]  shadow_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_prev_q         <= {OwnerFree, OwnerFree};
      frame_start_q        <= 1'b0;
      frame_start_accept_q <= 1'b0;
      abort_prev_q         <= 1'b0;
      abort_next_prev_q    <= 1'b0;
      post_busy_prev_q     <= 1'b0;
      post_buffer_prev_q   <= 1'b0;
      tag_readable_prev_q  <= '0;
      ingest_ctx_prev_q    <= '0;
      kept_prev_q          <= '0;
      mem_idle_q           <= 1'b0;
      mem_idle_prev_q      <= 1'b0;
      units_idle_q         <= 1'b0;
      units_idle_s2_q      <= 1'b0;
      units_idle_prev_q    <= 1'b0;
      doppler_seen_q       <= 1'b0;
      report_seen_q        <= 1'b0;
      doppler_seen_prev_q  <= 1'b0;
      report_seen_prev_q   <= 1'b0;
      shadow_owner_q       <= {OwnerFree, OwnerFree};
    end else begin
      owner_prev_q         <= buffer_owner;
      frame_start_q        <= frame_start;
      frame_start_accept_q <= frame_start_q && ctrl_enable && !abort_active;
      abort_prev_q         <= abort_active;
      abort_next_prev_q    <= abort_next;
      post_busy_prev_q     <= post_busy;
      post_buffer_prev_q   <= tag_buffer(post_cube_tag);
      tag_readable_prev_q  <= tag_readable;
      kept_prev_q          <= post_desc.kept_bins;
      mem_idle_q           <= mem_idle;
      mem_idle_prev_q      <= mem_idle_q;
      units_idle_q         <= units_idle;
      units_idle_s2_q      <= units_idle_q;
      units_idle_prev_q    <= units_idle_s2_q;
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        ingest_ctx_prev_q[buffer] <= 1'b0;
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (ctx_info[ctx].open && tag_buffer(ctx_info[ctx].cube_tag) == 1'(buffer)) begin
            ingest_ctx_prev_q[buffer] <= 1'b1;
          end
        end
      end

      if (post_start) begin
        doppler_seen_q <= post_busy && doppler_done;
        report_seen_q  <= post_busy && report_done;
      end else begin
        if (post_busy && doppler_done) begin
          doppler_seen_q <= 1'b1;
        end
        if (post_busy && report_done) begin
          report_seen_q <= 1'b1;
        end
      end
      doppler_seen_prev_q <= doppler_seen_q || (post_busy && doppler_done);
      report_seen_prev_q  <= report_seen_q || (post_busy && report_done);

      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (abort_done_pulse) begin
          shadow_owner_q[buffer] <= OwnerFree;
        end else if (frame_done_pulse && tag_buffer(post_cube_tag) == 1'(buffer)) begin
          shadow_owner_q[buffer] <= OwnerFree;
        end else if (post_start && tag_buffer(post_cube_tag) == 1'(buffer)) begin
          shadow_owner_q[buffer] <= OwnerPost;
        end
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (ctx_open_pulse[ctx] && tag_buffer(ctx_info[ctx].cube_tag) == 1'(buffer)) begin
            shadow_owner_q[buffer] <= OwnerIngest;
          end
        end
      end
    end
  end

  // Give every buffer exactly one owner, the one its events name
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        assert (buffer_owner[buffer] == OwnerFree || buffer_owner[buffer] == OwnerIngest ||
                buffer_owner[buffer] == OwnerPost);
        assert (owner_prev_q[buffer] == shadow_owner_q[buffer]);
      end
    end
  end

  // Give the units' abort copies the sequencer's abort one cycle after abort_next
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (abort_active == abort_next_prev_q);
    end
  end

  // Keep ingest and post on different buffers
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_info[ctx].open) begin
          assert (buffer_owner[tag_buffer(ctx_info[ctx].cube_tag)] == OwnerIngest);
          assert (!post_busy || tag_buffer(ctx_info[ctx].cube_tag) != tag_buffer(post_cube_tag));
        end
      end
      if (ctx_info[0].open && ctx_info[1].open) begin
        assert (ctx_info[0].cube_tag != ctx_info[1].cube_tag);
      end
      assert (post_busy == (buffer_owner[0] == OwnerPost || buffer_owner[1] == OwnerPost));
      if (post_busy) begin
        assert (buffer_owner[tag_buffer(post_cube_tag)] == OwnerPost);
      end
    end
  end

  // Step each buffer only under the rules of its owner
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (owner_prev_q[buffer] == OwnerFree && buffer_owner[buffer] == OwnerIngest) begin
          assert (frame_start_accept_q);
        end
        if (owner_prev_q[buffer] == OwnerIngest && buffer_owner[buffer] == OwnerPost) begin
          assert (tag_readable_prev_q[buffer ? TagCubeB : TagCubeA] && !post_busy_prev_q &&
                  !ingest_ctx_prev_q[buffer] && !abort_prev_q);
        end
        // Release a frame in post by its completion, also during an abort, or by the abort's end
        if (owner_prev_q[buffer] == OwnerPost && buffer_owner[buffer] == OwnerFree) begin
          assert ((abort_prev_q && mem_idle_prev_q && units_idle_prev_q) ||
                  (doppler_seen_prev_q && report_seen_prev_q));
          if (!(abort_prev_q && mem_idle_prev_q && units_idle_prev_q)) begin
            for (int group = 0; group < int'(GroupsMax); group++) begin
              if (group < int'(kept_prev_q[KeptWidth-1:4])) begin
                assert (tag_readable_prev_q[int'(TagGroupBase)+group]);
              end
            end
          end
        end
        if (owner_prev_q[buffer] == OwnerIngest && buffer_owner[buffer] == OwnerFree) begin
          assert (abort_prev_q && mem_idle_prev_q && units_idle_prev_q);
        end
        assert (!(owner_prev_q[buffer] == OwnerFree && buffer_owner[buffer] == OwnerPost));
        assert (!(owner_prev_q[buffer] == OwnerPost && buffer_owner[buffer] == OwnerIngest));
      end
    end
  end

  // Reach a frame done and an abort
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (frame_done_pulse);
      cover (abort_done_pulse && buffer_owner == {OwnerFree, OwnerFree});
      cover (buffer_owner[0] == OwnerPost && buffer_owner[1] == OwnerIngest);
    end
  end

endmodule

// Abort bound of the sequencer checker, which keeps only that property for the prover
bind hr_frame_seq hr_frame_seq_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .owner         (owner_q),
    .ctx_open      (ctx_open_q),
    .ctx_buffer    (ctx_buffer_q),
    .ctx_open_pulse(ctx_open_pulse),
    .ctx_info      (ctx_info),
    .post_valid    (post_valid_q),
    .post_buffer   (post_buffer_q),
    .post_release    (release_post),
    .post_report_done(post_valid_q && report_done),
    .post_start    (post_start),
    .frame_done    (frame_done_pulse),
    .abort_active  (abort_q),
    .abort_finish  (abort_finish),
    .abort_done    (abort_done_q),
    .mem_idle      (mem_idle),
    .units_idle    (units_idle),
    .load          (load),
    .skip          (skip),
    .refuse        (refuse),
    .ring_producer (ring_producer),
    .ring_consumer (consumer_q),
    .tag_open      (tag_open)
);
