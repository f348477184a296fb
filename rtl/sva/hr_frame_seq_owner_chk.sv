// Cube buffer ownership checker

module hr_frame_seq_owner_chk
  import hr_pkg::*;
#(
    localparam int unsigned Buffers = 2
) (
    input logic clk,
    input logic rst_n,

    // Inputs of the sequencer
    input logic               frame_start,
    input logic               ctrl_enable,
    input logic [NumTags-1:0] tag_readable,
    input logic               mem_idle,
    input logic               units_idle,
    input logic               doppler_done,
    input logic               report_done,

    // Owners and events
    input owner_e      [    Buffers-1:0] owner,
    input logic                          abort_active,
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [NumContexts-1:0] ctx_open_pulse,
    input logic                          post_busy,
    input logic        [   TagWidth-1:0] post_cube_tag,
    input logic        [  KeptWidth-5:0] post_groups,
    input logic                          post_start,
    input logic                          frame_done_pulse,
    input logic                          abort_done_pulse
);

  // Buffer of a cube tag
  function automatic logic tag_buffer(input logic [TagWidth-1:0] tag);
    return tag == TagCubeB;
  endfunction

  // Previous-cycle view of the conditions of each step
  owner_e [  Buffers-1:0] owner_prev_q;
  owner_e [  Buffers-1:0] shadow_owner_q;
  logic                   frame_start_q;
  logic                   frame_start_accept_q;
  logic                   abort_prev_q;
  logic                   post_busy_prev_q;
  logic   [  NumTags-1:0] tag_readable_prev_q;
  logic   [  Buffers-1:0] ingest_ctx_prev_q;
  logic   [KeptWidth-5:0] groups_prev_q;
  logic                   mem_idle_q;
  logic                   mem_idle_prev_q;
  logic                   units_idle_q;
  logic                   units_idle_s2_q;
  logic                   units_idle_prev_q;
  logic                   doppler_seen_q;
  logic                   report_seen_q;
  logic                   doppler_seen_prev_q;
  logic                   report_seen_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_prev_q         <= {OwnerFree, OwnerFree};
      shadow_owner_q       <= {OwnerFree, OwnerFree};
      frame_start_q        <= 1'b0;
      frame_start_accept_q <= 1'b0;
      abort_prev_q         <= 1'b0;
      post_busy_prev_q     <= 1'b0;
      tag_readable_prev_q  <= '0;
      ingest_ctx_prev_q    <= '0;
      groups_prev_q        <= '0;
      mem_idle_q           <= 1'b0;
      mem_idle_prev_q      <= 1'b0;
      units_idle_q         <= 1'b0;
      units_idle_s2_q      <= 1'b0;
      units_idle_prev_q    <= 1'b0;
      doppler_seen_q       <= 1'b0;
      report_seen_q        <= 1'b0;
      doppler_seen_prev_q  <= 1'b0;
      report_seen_prev_q   <= 1'b0;
    end else begin
      owner_prev_q         <= owner;
      frame_start_q        <= frame_start;
      frame_start_accept_q <= frame_start_q && ctrl_enable && !abort_active;
      abort_prev_q         <= abort_active;
      post_busy_prev_q     <= post_busy;
      tag_readable_prev_q  <= tag_readable;
      groups_prev_q        <= post_groups;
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

      // Collect completions of the frame in post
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

      // Step the shadow owners on the event pulses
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

  // Groups of the frame in post whose tags are closed
  logic groups_ready_prev;

  always_comb begin
    groups_ready_prev = 1'b1;
    for (int group = 0; group < int'(GroupsMax); group++) begin
      if (group < int'(groups_prev_q) && !tag_readable_prev_q[int'(TagGroupBase)+group]) begin
        groups_ready_prev = 1'b0;
      end
    end
  end

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    // Give the buffer exactly one owner, the one its events name
    a_owner_one :
    assert property (@(posedge clk) disable iff (!rst_n)
                     owner[buffer] == OwnerFree || owner[buffer] == OwnerIngest ||
                     owner[buffer] == OwnerPost);

    a_owner_events :
    assert property (@(posedge clk) disable iff (!rst_n)
                     owner_prev_q[buffer] == shadow_owner_q[buffer]);

    // Take a free buffer only at an accepted frame start
    a_take_ingest :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(owner_prev_q[buffer] == OwnerFree && owner[buffer] == OwnerIngest) ||
                     (frame_start_accept_q));

    // Pass to post only a complete buffer, and only when post is free
    a_pass_post :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(owner_prev_q[buffer] == OwnerIngest && owner[buffer] == OwnerPost) ||
                     (tag_readable_prev_q[buffer ? TagCubeB : TagCubeA] && !post_busy_prev_q &&
                     !ingest_ctx_prev_q[buffer] && !abort_prev_q));

    // Release from post after every group, read and the header, also during an abort, or at the end
    // of an abort
    a_release_post :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(owner_prev_q[buffer] == OwnerPost && owner[buffer] == OwnerFree) ||
                     ((abort_prev_q && mem_idle_prev_q && units_idle_prev_q) ||
                     (doppler_seen_prev_q && report_seen_prev_q && groups_ready_prev)));

    a_release_ingest :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(owner_prev_q[buffer] == OwnerIngest && owner[buffer] == OwnerFree) ||
                     (abort_prev_q && mem_idle_prev_q && units_idle_prev_q));

    a_no_skip :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(owner_prev_q[buffer] == OwnerFree && owner[buffer] == OwnerPost) &&
                     !(owner_prev_q[buffer] == OwnerPost && owner[buffer] == OwnerIngest));
  end

  // Keep ingest and post on different buffers
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx
    a_ctx_ingest :
    assert property (@(posedge clk) disable iff (!rst_n) !(ctx_info[ctx].open) || (owner[tag_buffer(
        ctx_info[ctx].cube_tag
    )] == OwnerIngest && !(post_busy && tag_buffer(
        ctx_info[ctx].cube_tag
    ) == tag_buffer(
        post_cube_tag
    ))));
  end

  a_ctx_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(ctx_info[0].open && ctx_info[1].open) ||
                   (ctx_info[0].cube_tag != ctx_info[1].cube_tag));

  a_post_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_busy == (owner[0] == OwnerPost || owner[1] == OwnerPost) &&
                   (!post_busy || owner[tag_buffer(
      post_cube_tag
  )] == OwnerPost));

endmodule
