// Write arbiter and address channel

module hr_mem_port_warb
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          abort_active,
    input  logic    [    WeightWidth-1:0] cfg_ingest_weight,
    input  logic    [    WeightWidth-1:0] cfg_post_weight,
    input  logic    [     SlotsWidth-1:0] cfg_ingest_slots,
    input  logic    [     NumWriters-1:0] burst_valid,
    input  wr_cmd_t [     NumWriters-1:0] burst_cmd,
    output logic    [     NumWriters-1:0] burst_take,
    output logic                          order_valid,
    input  logic                          order_ready,
    output order_t                        order,
    output logic                          tag_push_valid,
    output logic    [    WriterWidth-1:0] tag_push_writer,
    output logic    [       TagWidth-1:0] tag_push_tag,
    output logic                          drop_valid,
    output logic    [       TagWidth-1:0] drop_tag,
    input  logic                          w_burst_done,
    input  logic                          b_done,
    input  logic    [    WriterWidth-1:0] b_done_writer,
    input  logic                          b_post,
    output logic    [WriteCountWidth-1:0] writes_outstanding,
    output logic    [     NumWriters-1:0] writer_outstanding,
    output logic    [WriteCountWidth-1:0] post_writes_outstanding,
    output logic                          aw_pending,
    output logic    [     AxiIdWidth-1:0] m_axi_awid,
    output logic    [   AxiAddrWidth-1:0] m_axi_awaddr,
    output logic    [    AxiLenWidth-1:0] m_axi_awlen,
    output logic    [                2:0] m_axi_awsize,
    output logic    [                1:0] m_axi_awburst,
    output logic    [                3:0] m_axi_awcache,
    output logic    [                2:0] m_axi_awprot,
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready
);

  localparam int unsigned PendingWidth = 2;
  localparam logic [WriteCountWidth-1:0] WriteSlots = WriteCountWidth'(MaxWritesOutstanding);
  localparam logic [SlotsWidth-1:0] MaxIngestSlots = SlotsWidth'(MaxWritesOutstanding - 1);

  logic      [WriteCountWidth-1:0]                     writes_q;
  logic      [WriteCountWidth-1:0]                     post_writes_q;
  logic      [WriteCountWidth-1:0]                     post_limit_q;
  logic      [   PendingWidth-1:0]                     pending_q;
  logic                                                post_turn_q;
  logic      [     NumWriters-1:0]                     eligible;
  logic                                                total_room;
  logic                                                post_room;
  logic      [    WriterWidth-1:0]                     ingest_writer;
  logic      [    WriterWidth-1:0]                     post_writer;
  logic      [                1:0]                     class_request;
  logic      [                1:0][BeatIndexWidth-1:0] class_beats;
  logic      [                1:0]                     class_grant;
  logic                                                arbiter_enable;
  logic                                                grant;
  logic                                                issue;
  logic      [    WriterWidth-1:0]                     grant_writer;
  wr_cmd_t                                             grant_cmd;
  logic                                                post_issue;
  logic                                                aw_in_ready;
  addr_req_t                                           aw_in;
  addr_req_t                                           aw_out;
  logic                                                drop_valid_q;
  logic                                                tag_push_valid_q;
  logic      [    WriterWidth-1:0]                     tag_push_writer_q;
  logic      [       TagWidth-1:0]                     tag_push_tag_q;
  logic                                                total_room_q;
  logic                                                post_room_q;
  logic                                                post_done;
  logic      [WriteCountWidth-1:0]                     writes_if_issue;
  logic      [WriteCountWidth-1:0]                     writes_if_idle;
  logic      [WriteCountWidth-1:0]                     post_if_issue;
  logic      [WriteCountWidth-1:0]                     post_if_idle;
  logic      [       TagWidth-1:0]                     drop_tag_q;

  // Hold the post-class limit
  // INGEST_SLOTS above 31 counts as 31, so the post class always keeps one slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_limit_q <= '0;
    end else begin
      post_limit_q <= WriteSlots - WriteCountWidth'(cfg_ingest_slots > MaxIngestSlots ?
          MaxIngestSlots : cfg_ingest_slots);
    end
  end

  // Check write slots
  // While an abort runs, bursts are dropped rather than issued, so no limit applies.
  assign total_room = total_room_q;
  assign post_room  = post_room_q;

  always_comb begin
    for (int writer = 0; writer < NumWriters; writer++) begin
      if (writer == int'(WriterCube) || writer == int'(WriterRaw)) begin
        eligible[writer] = burst_valid[writer] && (abort_active || total_room);
      end else begin
        eligible[writer] = burst_valid[writer] && (abort_active || (total_room && post_room));
      end
    end
  end

  // Choose within each class
  // Cube rows go ahead of raw capture, and the two post requesters alternate.
  assign ingest_writer = eligible[WriterCube] ? WriterCube : WriterRaw;
  always_comb begin
    if (eligible[WriterDoppler] && eligible[WriterReport]) begin
      post_writer = post_turn_q ? WriterReport : WriterDoppler;
    end else begin
      post_writer = eligible[WriterReport] ? WriterReport : WriterDoppler;
    end
  end

  assign class_request[0] = eligible[WriterCube] || eligible[WriterRaw];
  assign class_request[1] = eligible[WriterDoppler] || eligible[WriterReport];
  assign class_beats[0] = burst_cmd[ingest_writer].beats_minus_one[BeatIndexWidth-1:0];
  assign class_beats[1] = burst_cmd[post_writer].beats_minus_one[BeatIndexWidth-1:0];

  // Arbitrate between classes
  // An address is granted only with the address channel empty and at most one burst still owing
  // data beats. A second address queued behind one that AWREADY holds would reach the bus after an
  // abort began, so the grant waits until the channel is free.
  assign arbiter_enable = order_ready && (abort_active ||
      (aw_in_ready && !m_axi_awvalid && pending_q <= PendingWidth'(1)));

  hr_mem_port_wrr u_wrr (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (arbiter_enable),
      .request        (class_request),
      .beats_minus_one(class_beats),
      .weight         ({cfg_post_weight, cfg_ingest_weight}),
      .grant          (class_grant)
  );

  assign grant = class_grant[0] || class_grant[1];
  assign grant_writer = class_grant[0] ? ingest_writer : post_writer;
  assign grant_cmd = burst_cmd[grant_writer];
  assign issue = grant && !abort_active;
  assign post_issue = issue && class_grant[1];

  always_comb begin
    burst_take = '0;
    burst_take[grant_writer] = grant;
  end

  // Queue the data order
  assign order_valid = grant;
  assign order.drop = abort_active;
  assign order.writer = grant_writer;
  assign order.beats_minus_one = grant_cmd.beats_minus_one[BeatIndexWidth-1:0];

  // Send tags to the response side
  // The tag is registered on its way, which is safe because no response can arrive within
  // three cycles of the grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_push_valid_q <= 1'b0;
    end else begin
      tag_push_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_push_writer_q <= grant_writer;
      tag_push_tag_q    <= grant_cmd.tag;
    end
  end

  assign tag_push_valid  = tag_push_valid_q;
  assign tag_push_writer = tag_push_writer_q;
  assign tag_push_tag    = tag_push_tag_q;

  // Register dropped tags, which only delays their release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= grant && abort_active;
    end
  end

  always_ff @(posedge clk) begin
    if (grant && abort_active) begin
      drop_tag_q <= grant_cmd.tag;
    end
  end

  assign drop_valid = drop_valid_q;
  assign drop_tag = drop_tag_q;

  // Count outstanding writes and bursts owing data
  // Both outcomes of the grant are prepared from flops, so the grant only selects one of them
  // and the room flags for the next cycle come straight from the count.
  assign post_done = b_done && b_post;
  assign writes_if_issue = b_done ? writes_q : writes_q + 1'b1;
  assign writes_if_idle = b_done ? writes_q - 1'b1 : writes_q;
  assign post_if_issue = post_done ? post_writes_q : post_writes_q + 1'b1;
  assign post_if_idle = post_done ? post_writes_q - 1'b1 : post_writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q      <= '0;
      post_writes_q <= '0;
      total_room_q  <= 1'b0;
      post_room_q   <= 1'b0;
      pending_q     <= '0;
      post_turn_q   <= 1'b0;
    end else begin
      writes_q      <= issue ? writes_if_issue : writes_if_idle;
      post_writes_q <= post_issue ? post_if_issue : post_if_idle;
      total_room_q  <= issue ? writes_if_issue < WriteSlots : writes_if_idle < WriteSlots;
      post_room_q   <= post_issue ? post_if_issue < post_limit_q : post_if_idle < post_limit_q;
      if (issue != w_burst_done) begin
        pending_q <= issue ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (grant && class_grant[1]) begin
        post_turn_q <= grant_writer == WriterDoppler;
      end
    end
  end

  // Count each writer's writes on the bus, for the response side
  // A write counts from the cycle after its AW handshake, in step with the registered B channel, so
  // a stray response taken in the handshake cycle is still ignored.
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_count
    logic writer_accept_q;
    logic writer_done;
    logic [WriteCountWidth-1:0] writer_writes_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writer_accept_q <= 1'b0;
      end else begin
        writer_accept_q <= m_axi_awvalid && m_axi_awready && aw_out.id == WriterIds[writer];
      end
    end

    assign writer_done = b_done && b_done_writer == WriterWidth'(writer);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writer_writes_q <= '0;
      end else if (writer_accept_q != writer_done) begin
        writer_writes_q <= writer_accept_q ? writer_writes_q + 1'b1 : writer_writes_q - 1'b1;
      end
    end

    assign writer_outstanding[writer] = writer_writes_q != '0;
  end

  // Drive the address channel
  assign aw_in.id = WriterIds[grant_writer];
  assign aw_in.address = grant_cmd.address;
  assign aw_in.len = AxiLenWidth'(grant_cmd.beats_minus_one[BeatIndexWidth-1:0]);

  hr_skid #(
      .WIDTH($bits(addr_req_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.address;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = AxiSizeFullBeat;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awcache = AxiCacheModifiable;
  assign m_axi_awprot = AxiProtData;

  assign writes_outstanding = writes_q;
  assign post_writes_outstanding = post_writes_q;
  assign aw_pending = pending_q != '0 || m_axi_awvalid;

endmodule
