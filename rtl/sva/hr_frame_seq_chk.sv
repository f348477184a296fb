// Frame sequencer checker

module hr_frame_seq_chk
  import hr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input owner_e      [            1:0] owner,
    input logic        [NumContexts-1:0] ctx_open,
    input logic        [NumContexts-1:0] ctx_buffer,
    input logic        [NumContexts-1:0] ctx_open_pulse,
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic                          post_valid,
    input logic                          post_buffer,
    input logic                          post_release,
    input logic                          post_report_done,
    input logic                          post_start,
    input logic                          frame_done,
    input logic                          abort_active,
    input logic                          abort_finish,
    input logic                          abort_done,
    input logic                          mem_idle,
    input logic                          units_idle,
    input logic                          load,
    input logic                          skip,
    input logic                          refuse,
    input logic        [            2:0] ring_producer,
    input logic        [            2:0] ring_consumer,
    input logic        [    NumTags-1:0] tag_open
);

  // Cycles from the port and the units going idle to the end of the abort
  localparam int unsigned AbortFinishCycles = 3;

  logic [2:0] ring_count;
  logic [2:0] abort_wait_q;

  assign ring_count = ring_producer - ring_consumer;

  // Finish every abort within its bound once the memory port and the units are idle
  // The counter turns the bound into a one-expression property that the open prover reads as it
  // is, so this property alone is kept when HR_FORMAL is defined.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_wait_q <= '0;
    end else if (abort_active && !abort_finish && mem_idle && units_idle) begin
      abort_wait_q <= abort_wait_q + 1'b1;
    end else begin
      abort_wait_q <= '0;
    end
  end

  a_abort_bound :
  assert property (@(posedge clk) !rst_n || abort_wait_q <= 3'(AbortFinishCycles));

`ifdef HR_FORMAL
  // Start the proof in reset, which a simulation gets from its testbench
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk) begin
    formal_started_q <= 1'b1;
  end

  always_comb begin
    if (!formal_started_q) begin
      assume (!rst_n);
    end
  end
`else

  // Keep the ring within its four entries
  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= 3'd4);

  // Give each buffer one legal owner and step it only along the cycle
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    a_owner_legal :
    assert property (@(posedge clk) disable iff (!rst_n) owner[buffer] != owner_e'(2'd3));

    a_owner_step :
    assert property (@(posedge clk) disable iff (!rst_n) owner[buffer] != $past(
        owner[buffer]
    ) |-> (owner[buffer] == OwnerIngest && $past(
        owner[buffer]
    ) == OwnerFree) || (owner[buffer] == OwnerPost && $past(
        owner[buffer]
    ) == OwnerIngest) || owner[buffer] == OwnerFree);
  end

  // Hold at most one frame in post, the one that post points at
  a_one_post :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(owner[0] == OwnerPost && owner[1] == OwnerPost));

  a_post_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_valid == (owner[0] == OwnerPost || owner[1] == OwnerPost) &&
                   (!post_valid || owner[post_buffer] == OwnerPost));

  // Tie each open context to its own ingest buffer
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx
    a_ctx_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_open[ctx] |-> owner[ctx_buffer[ctx]] == OwnerIngest);

    a_ctx_open_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_open_pulse[ctx] |-> ctx_info[ctx].open && !$past(
        ctx_open[ctx]
    ));

    a_ctx_triggers :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_open[ctx] |-> 32'(ctx_info[ctx].trigger_count) <=
                     (32'(ctx_info[ctx].desc.tx_count) << ctx_info[ctx].desc.log2_doppler));

    a_ctx_tag_open :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_open_pulse[ctx] |-> tag_open[ctx_info[ctx].cube_tag]);
  end

  a_ctx_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &ctx_open |-> ctx_buffer[0] != ctx_buffer[1]);

  a_open_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_open_pulse));

  // Decide each frame start exactly one way
  a_decision_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load, skip, refuse}));

  // Open nothing while an abort runs
  // A frame done can still follow, for a header answered before the abort.
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active && $past(
      abort_active
  ) |-> ctx_open_pulse == '0 && !post_start);

  // Finish the abort within the same bound, as a sequence property for simulation
  a_abort_within :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (abort_active && mem_idle && units_idle) [* AbortFinishCycles + 1] |-> abort_finish);

  a_abort_done :
  assert property (@(posedge clk) disable iff (!rst_n) abort_finish |=> abort_done && !abort_active);

  // End no abort in the cycle of a report done or of a release
  // The report writer stays busy until it has signalled a frame answered before the abort, and the
  // idle flags reach the sequencer two cycles late, so that frame is always released first.
  a_abort_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_finish |-> !post_release && !post_report_done);

  a_abort_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_finish |=> owner[0] == OwnerFree && owner[1] == OwnerFree &&
                   ctx_open == '0 && !post_valid && ring_consumer == $past(
      ring_producer
  ));

  // Pair each post start and frame done with an ownership step
  a_post_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_start |-> post_valid && owner[post_buffer] == OwnerPost);

  a_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> $past(
      post_valid
  ) && !post_valid);

`endif

endmodule
