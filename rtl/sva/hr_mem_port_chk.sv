// Memory port checker

module hr_mem_port_chk
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic     [     SlotsWidth-1:0]                    cfg_ingest_slots,
    input logic     [     NumWriters-1:0]                    wr_cmd_valid,
    input logic     [     NumWriters-1:0]                    wr_cmd_ready,
    input wr_cmd_t  [     NumWriters-1:0]                    wr_cmd,
    input logic     [     NumWriters-1:0]                    wr_beat_valid,
    input logic     [     NumWriters-1:0]                    wr_beat_ready,
    input wr_beat_t [     NumWriters-1:0]                    wr_beat,
    input logic     [     NumReaders-1:0]                    rd_cmd_valid,
    input rd_cmd_t  [     NumReaders-1:0]                    rd_cmd,
    input logic     [     NumWriters-1:0]                    tag_close_valid,
    input logic     [     NumWriters-1:0][     TagWidth-1:0] tag_close_tag,
    input logic     [        NumTags-1:0]                    tag_open,
    input logic     [        NumTags-1:0][TagCountWidth-1:0] tag_count,
    input logic                                              abort_active,
    input logic                                              tag_dec_valid,
    input logic     [       TagWidth-1:0]                    tag_dec_tag,
    input logic                                              tag_dec_aborted,
    input logic                                              tag_drop_valid,
    input logic     [       TagWidth-1:0]                    tag_drop_tag,
    input logic     [     NumWriters-1:0]                    burst_take,
    input wr_cmd_t  [     NumWriters-1:0]                    burst_cmd,
    input logic                                              write_issue,
    input logic                                              order_valid,
    input logic                                              order_ready,
    input logic                                              tag_push_valid,
    input logic     [    WriterWidth-1:0]                    tag_push_writer,
    input logic     [     NumWriters-1:0]                    tag_push_ready,
    input logic                                              b_unmatched,
    input logic                                              b_outstanding,
    input logic     [     NumWriters-1:0]                    eligible,
    input logic     [WriteCountWidth-1:0]                    writes_outstanding,
    input logic     [ ReadCountWidth-1:0]                    reads_outstanding,
    input logic     [     AxiIdWidth-1:0]                    m_axi_awid,
    input logic     [               11:0]                    m_axi_awaddr,
    input logic     [    AxiLenWidth-1:0]                    m_axi_awlen,
    input logic     [                2:0]                    m_axi_awsize,
    input logic     [                1:0]                    m_axi_awburst,
    input logic     [                3:0]                    m_axi_awcache,
    input logic     [                2:0]                    m_axi_awprot,
    input logic                                              m_axi_awvalid,
    input logic                                              m_axi_awready,
    input logic     [   AxiStrbWidth-1:0]                    m_axi_wstrb,
    input logic                                              m_axi_wlast,
    input logic                                              m_axi_wvalid,
    input logic                                              m_axi_wready,
    input logic     [     AxiIdWidth-1:0]                    m_axi_bid,
    input logic                                              m_axi_bvalid,
    input logic                                              m_axi_bready,
    input logic     [     AxiIdWidth-1:0]                    m_axi_arid,
    input logic     [               11:0]                    m_axi_araddr,
    input logic     [    AxiLenWidth-1:0]                    m_axi_arlen,
    input logic     [                2:0]                    m_axi_arsize,
    input logic     [                1:0]                    m_axi_arburst,
    input logic     [                3:0]                    m_axi_arcache,
    input logic     [                2:0]                    m_axi_arprot,
    input logic                                              m_axi_arvalid,
    input logic                                              m_axi_arready,
    input logic     [     AxiIdWidth-1:0]                    m_axi_rid,
    input logic                                              m_axi_rlast,
    input logic                                              m_axi_rvalid,
    input logic                                              m_axi_rready
);

  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned FramingDepth = 256;
  localparam int unsigned FramingPointerWidth = $clog2(FramingDepth);
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderPointerWidth = $clog2(OrderDepth);
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // Note the abort flag of the previous cycle
  logic abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
    end else begin
      abort_seen_q <= abort_active;
    end
  end

  // Say whether a burst stays inside one 4 KB page
  function automatic logic in_page(input logic [11:5] page_beat,
                                   input logic [AxiLenWidth-1:0] beats_minus_one);
    return 32'(page_beat) + 32'(beats_minus_one) < PageBeats;
  endfunction

  // Keep the fixed attributes
  property p_aw_attributes;
    @(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awsize == AxiSizeFullBeat &&
        m_axi_awburst == AxiBurstIncr && m_axi_awcache == AxiCacheModifiable &&
        m_axi_awprot == AxiProtData && m_axi_awaddr[4:0] == '0 &&
        m_axi_awlen < AxiLenWidth'(MaxBurstBeats) && in_page(
        m_axi_awaddr[11:5], m_axi_awlen
    );
  endproperty
  a_aw_attributes :
  assert property (p_aw_attributes);

  property p_ar_attributes;
    @(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arsize == AxiSizeFullBeat &&
        m_axi_arburst == AxiBurstIncr && m_axi_arcache == AxiCacheModifiable &&
        m_axi_arprot == AxiProtData && m_axi_araddr[4:0] == '0 &&
        m_axi_arlen < AxiLenWidth'(MaxBurstBeats) && in_page(
        m_axi_araddr[11:5], m_axi_arlen
    );
  endproperty
  a_ar_attributes :
  assert property (p_ar_attributes);

  property p_w_strobes;
    @(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1;
  endproperty
  a_w_strobes :
  assert property (p_w_strobes);

  // Requester streams

  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_writer_streams
    // Accept only aligned bursts of 1 to 64 beats inside one 4 KB page, with a known tag
    property p_cmd_legal;
      @(posedge clk) disable iff (!rst_n) wr_cmd_valid[writer] |-> wr_cmd[writer].address[4:0] ==
          '0 && wr_cmd[writer].beats_minus_one < AxiLenWidth'(MaxBurstBeats) &&
          wr_cmd[writer].tag < TagWidth'(NumTags) && in_page(
          wr_cmd[writer].address[11:5], wr_cmd[writer].beats_minus_one
      );
    endproperty
    a_cmd_legal :
    assert property (p_cmd_legal);

    property p_close_legal;
      @(posedge clk) disable iff (!rst_n) tag_close_valid[writer] |-> tag_close_tag[writer] <
          TagWidth'(NumTags);
    endproperty
    a_close_legal :
    assert property (p_close_legal);
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader_streams
    property p_cmd_legal;
      @(posedge clk) disable iff (!rst_n) rd_cmd_valid[reader] |-> rd_cmd[reader].address[4:0] ==
          '0 && rd_cmd[reader].beats_minus_one < AxiLenWidth'(MaxBurstBeats) && in_page(
          rd_cmd[reader].address[11:5], rd_cmd[reader].beats_minus_one
      );
    endproperty
    a_cmd_legal :
    assert property (p_cmd_legal);
  end

  // Burst framing of each write requester

  // Compare the length of every command with the length its beats show
  // Commands and beats may lead each other, so each side queues its burst lengths.
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_framing
    logic [         BeatsWidth-1:0] cmd_length_q    [FramingDepth];
    logic [         BeatsWidth-1:0] beat_length_q   [FramingDepth];
    logic [FramingPointerWidth-1:0] cmd_write_q;
    logic [FramingPointerWidth-1:0] beat_write_q;
    logic [FramingPointerWidth-1:0] read_q;
    logic [  FramingPointerWidth:0] cmd_held_q;
    logic [  FramingPointerWidth:0] beat_held_q;
    logic [         BeatsWidth-1:0] beat_count_q;
    logic                           cmd_fire;
    logic                           last_fire;
    logic                           compare;
    logic [         CountWidth-1:0] beats_in_q;
    logic [         CountWidth-1:0] beats_granted_q;
    logic [         BeatsWidth-1:0] take_beats;

    assign cmd_fire  = wr_cmd_valid[writer] && wr_cmd_ready[writer];
    assign last_fire = wr_beat_valid[writer] && wr_beat_ready[writer] && wr_beat[writer].last;
    assign compare   = cmd_held_q != '0 && beat_held_q != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_write_q  <= '0;
        beat_write_q <= '0;
        read_q       <= '0;
        cmd_held_q   <= '0;
        beat_held_q  <= '0;
        beat_count_q <= '0;
      end else begin
        if (cmd_fire) begin
          cmd_length_q[cmd_write_q] <= BeatsWidth'(wr_cmd[writer].beats_minus_one) + 1'b1;
          cmd_write_q <= cmd_write_q + 1'b1;
        end
        if (wr_beat_valid[writer] && wr_beat_ready[writer]) begin
          beat_count_q <= wr_beat[writer].last ? '0 : beat_count_q + 1'b1;
        end
        if (last_fire) begin
          beat_length_q[beat_write_q] <= beat_count_q + 1'b1;
          beat_write_q <= beat_write_q + 1'b1;
        end
        if (compare) begin
          read_q <= read_q + 1'b1;
        end
        cmd_held_q  <= cmd_held_q + (FramingPointerWidth + 1)'(cmd_fire) -
            (FramingPointerWidth + 1)'(compare);
        beat_held_q <= beat_held_q + (FramingPointerWidth + 1)'(last_fire) -
            (FramingPointerWidth + 1)'(compare);
      end
    end

    property p_framing;
      @(posedge clk) disable iff (!rst_n) compare |-> cmd_length_q[read_q] == beat_length_q[read_q];
    endproperty
    a_framing :
    assert property (p_framing);

    property p_framing_depth;
      @(posedge clk) disable iff (!rst_n) cmd_held_q < (FramingPointerWidth + 1)'(FramingDepth) &&
          beat_held_q < (FramingPointerWidth + 1)'(FramingDepth);
    endproperty
    a_framing_depth :
    assert property (p_framing_depth);

    // Grant a burst only when all of its beats are in the port
    assign take_beats = BeatsWidth'(burst_cmd[writer].beats_minus_one) + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_in_q      <= '0;
        beats_granted_q <= '0;
      end else begin
        if (wr_beat_valid[writer] && wr_beat_ready[writer]) begin
          beats_in_q <= beats_in_q + 1'b1;
        end
        if (burst_take[writer]) begin
          beats_granted_q <= beats_granted_q + CountWidth'(take_beats);
        end
      end
    end

    property p_whole_burst;
      @(posedge clk) disable iff (!rst_n) burst_take[writer] |-> beats_in_q - beats_granted_q >=
          CountWidth'(take_beats);
    endproperty
    a_whole_burst :
    assert property (p_whole_burst);

    // Count the beats that taken commands still owe, negative while beats lead
    logic signed [CountWidth-1:0] owed_q;
    wr_cmd_t                      cmd_q;
    wr_beat_t                     beat_q;
    logic                         cmd_begun;
    logic                         beat_begun;
    logic                         cmd_same;
    logic                         last_same;
    logic                         data_same;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + (cmd_fire ? CountWidth'(wr_cmd[writer].beats_minus_one) + 1 : 0) -
            CountWidth'(wr_beat_valid[writer] && wr_beat_ready[writer]);
      end
    end

    always_ff @(posedge clk) begin
      cmd_q  <= wr_cmd[writer];
      beat_q <= wr_beat[writer];
    end

    // Mark the offered command or beat as part of a burst the port holds some of
    assign cmd_begun  = owed_q < 0;
    assign beat_begun = owed_q > 0 || beat_count_q != '0;
    assign cmd_same   = wr_cmd[writer] == cmd_q;
    assign last_same  = wr_beat[writer].last == beat_q.last;
    assign data_same  = wr_beat[writer].data == beat_q.data;

    // Finish every burst the port holds part of, during an abort too
    // An abort may take back a stalled command or beat only when the port holds nothing of its
    // burst, and may turn the data of a begun burst to zeros, but never its last flag.
    property p_cmd_kept;
      @(posedge clk) disable iff (!rst_n) wr_cmd_valid[writer] && !wr_cmd_ready[writer] |=>
          (abort_active && !cmd_begun) || (wr_cmd_valid[writer] && cmd_same);
    endproperty
    a_cmd_kept :
    assert property (p_cmd_kept);

    property p_beat_kept;
      @(posedge clk) disable iff (!rst_n) wr_beat_valid[writer] && !wr_beat_ready[writer] |=>
          (abort_active && !beat_begun) ||
          (wr_beat_valid[writer] && last_same && (abort_active || data_same));
    endproperty
    a_beat_kept :
    assert property (p_beat_kept);

    // End an abort with no part of a burst left in the port
    property p_abort_ends_whole;
      @(posedge clk) disable iff (!rst_n) abort_seen_q && !abort_active |-> owed_q == '0 &&
          beat_count_q == '0;
    endproperty
    a_abort_ends_whole :
    assert property (p_abort_ends_whole);
  end

  // Write ordering

  logic        [       BeatsWidth-1:0] order_length_q[OrderDepth];
  logic        [OrderPointerWidth-1:0] order_write_q;
  logic        [OrderPointerWidth-1:0] order_read_q;
  logic        [  OrderPointerWidth:0] order_held_q;
  logic        [       BeatsWidth-1:0] w_count_q;
  logic signed [       CountWidth-1:0] w_owed_q;
  logic        [       BeatsWidth-1:0] issue_beats;

  // Grant one burst at a time, with room behind it
  property p_one_grant;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        burst_take
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_order_room;
    @(posedge clk) disable iff (!rst_n) order_valid |-> order_ready;
  endproperty
  a_order_room :
  assert property (p_order_room);

  // Serve cube rows ahead of raw capture
  property p_cube_first;
    @(posedge clk) disable iff (!rst_n) burst_take[WriterRaw] |-> !eligible[WriterCube];
  endproperty
  a_cube_first :
  assert property (p_cube_first);

  // Alternate the Doppler engine and the report writer when both wait, the Doppler engine first
  logic post_last_report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_last_report_q <= 1'b1;
    end else if (burst_take[WriterDoppler] || burst_take[WriterReport]) begin
      post_last_report_q <= burst_take[WriterReport];
    end
  end

  property p_post_alternate;
    @(posedge clk) disable iff (!rst_n) eligible[WriterDoppler] && eligible[WriterReport] &&
        (burst_take[WriterDoppler] || burst_take[WriterReport]) |->
        burst_take[WriterReport] != post_last_report_q;
  endproperty
  a_post_alternate :
  assert property (p_post_alternate);

  // Find the tag of every response whose ID has a write outstanding
  property p_b_matched;
    @(posedge clk) disable iff (!rst_n) b_outstanding |-> !b_unmatched;
  endproperty
  a_b_matched :
  assert property (p_b_matched);

  property p_tag_room;
    @(posedge clk) disable iff (!rst_n) tag_push_valid |-> tag_push_ready[tag_push_writer];
  endproperty
  a_tag_room :
  assert property (p_tag_room);

  // Queue issued burst lengths in address order
  always_comb begin
    issue_beats = '0;
    for (int writer = 0; writer < NumWriters; writer++) begin
      if (burst_take[writer]) begin
        issue_beats = BeatsWidth'(burst_cmd[writer].beats_minus_one) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_held_q  <= '0;
      w_count_q     <= '0;
      w_owed_q      <= '0;
    end else begin
      if (write_issue) begin
        order_length_q[order_write_q] <= issue_beats;
        order_write_q <= order_write_q + 1'b1;
      end
      if (w_fire) begin
        w_count_q <= m_axi_wlast ? '0 : w_count_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_held_q <= order_held_q + (OrderPointerWidth + 1)'(write_issue) -
          (OrderPointerWidth + 1)'(w_fire && m_axi_wlast);
      w_owed_q <= w_owed_q + (aw_fire ? CountWidth'(m_axi_awlen) + 1 : 0) - CountWidth'(w_fire);
    end
  end

  // Send data beats in address order, each burst closed on its own length
  property p_w_framing;
    @(posedge clk) disable iff (!rst_n) w_fire |-> order_held_q != '0 &&
        m_axi_wlast == (w_count_q + 1'b1 == order_length_q[order_read_q]);
  endproperty
  a_w_framing :
  assert property (p_w_framing);

  property p_order_depth;
    @(posedge clk) disable iff (!rst_n) order_held_q < (OrderPointerWidth + 1)'(OrderDepth);
  endproperty
  a_order_depth :
  assert property (p_order_depth);

  // Grant an address only with the address channel empty
  // Then the address a stalled AWREADY holds at an abort is the last one, and none reaches the bus
  // after the abort's first cycle.
  logic aw_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stalled_q <= 1'b0;
    end else begin
      aw_stalled_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  property p_aw_alone;
    @(posedge clk) disable iff (!rst_n) write_issue |-> !m_axi_awvalid;
  endproperty
  a_aw_alone :
  assert property (p_aw_alone);

  property p_no_aw_in_abort;
    @(posedge clk) disable iff (!rst_n) abort_active && abort_seen_q && m_axi_awvalid |->
        aw_stalled_q;
  endproperty
  a_no_aw_in_abort :
  assert property (p_no_aw_in_abort);

  // Present read addresses one at a time in the same way
  logic ar_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stalled_q <= 1'b0;
    end else begin
      ar_stalled_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  property p_ar_alone;
    @(posedge clk) disable iff (!rst_n) ar_fire |=> !m_axi_arvalid;
  endproperty
  a_ar_alone :
  assert property (p_ar_alone);

  property p_no_ar_in_abort;
    @(posedge clk) disable iff (!rst_n) abort_active && abort_seen_q && m_axi_arvalid |->
        ar_stalled_q;
  endproperty
  a_no_ar_in_abort :
  assert property (p_no_ar_in_abort);

  // Issue an address with at most one burst of data beats queued ahead of it
  property p_one_burst_ahead;
    @(posedge clk) disable iff (!rst_n) aw_fire |-> w_owed_q <= $signed(
        CountWidth'(MaxBurstBeats)
    );
  endproperty
  a_one_burst_ahead :
  assert property (p_one_burst_ahead);

  // Outstanding transactions

  logic [NumIds-1:0][WriteCountWidth-1:0] id_writes_q;
  logic [NumIds-1:0][ReadCountWidth-1:0] id_reads_q;
  logic [WriteCountWidth-1:0] axi_writes_q;
  logic [ReadCountWidth-1:0] axi_reads_q;
  logic [WriteCountWidth-1:0] post_writes_q;
  logic [WriteCountWidth-1:0] post_limit;
  logic b_counted;
  logic r_last_counted;

  // Count only responses to an outstanding ID
  // The port drops a response whose ID has nothing outstanding, so such a response is legal input
  // and leaves every count alone.
  assign b_counted = b_fire && id_writes_q[m_axi_bid] != '0;
  assign r_last_counted = r_fire && m_axi_rlast && id_reads_q[m_axi_rid] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_writes_q   <= '0;
      id_reads_q    <= '0;
      axi_writes_q  <= '0;
      axi_reads_q   <= '0;
      post_writes_q <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        id_writes_q[id] <= id_writes_q[id] +
            WriteCountWidth'(aw_fire && m_axi_awid == AxiIdWidth'(id)) -
            WriteCountWidth'(b_counted && m_axi_bid == AxiIdWidth'(id));
        id_reads_q[id] <= id_reads_q[id] +
            ReadCountWidth'(ar_fire && m_axi_arid == AxiIdWidth'(id)) -
            ReadCountWidth'(r_last_counted && m_axi_rid == AxiIdWidth'(id));
      end
      axi_writes_q <= axi_writes_q + WriteCountWidth'(aw_fire) - WriteCountWidth'(b_counted);
      axi_reads_q <= axi_reads_q + ReadCountWidth'(ar_fire) - ReadCountWidth'(r_last_counted);
      post_writes_q <= post_writes_q +
          WriteCountWidth'(aw_fire && (m_axi_awid == IdDoppler || m_axi_awid == IdReport)) -
          WriteCountWidth'(b_counted && (m_axi_bid == IdDoppler || m_axi_bid == IdReport));
    end
  end

  assign post_limit = WriteCountWidth'(MaxWritesOutstanding) -
      WriteCountWidth'(cfg_ingest_slots > SlotsWidth'(MaxWritesOutstanding - 1) ?
      SlotsWidth'(MaxWritesOutstanding - 1) : cfg_ingest_slots);

  // Stay within the slot limits
  property p_write_limit;
    @(posedge clk) disable iff (!rst_n) axi_writes_q <= WriteCountWidth'(MaxWritesOutstanding) &&
        writes_outstanding <= WriteCountWidth'(MaxWritesOutstanding);
  endproperty
  a_write_limit :
  assert property (p_write_limit);

  property p_read_limit;
    @(posedge clk) disable iff (!rst_n) axi_reads_q <= ReadCountWidth'(MaxReadsOutstanding) &&
        reads_outstanding <= ReadCountWidth'(MaxReadsOutstanding);
  endproperty
  a_read_limit :
  assert property (p_read_limit);

  property p_post_limit;
    @(posedge clk) disable iff (!rst_n) post_writes_q <= post_limit;
  endproperty
  a_post_limit :
  assert property (p_post_limit);

  // Write tags

  for (genvar tag = 0; tag < NumTags; tag++) begin : g_tags
    logic close_now;

    always_comb begin
      close_now = 1'b0;
      for (int writer = 0; writer < NumWriters; writer++) begin
        if (tag_close_valid[writer] && tag_close_tag[writer] == TagWidth'(tag)) begin
          close_now = 1'b1;
        end
      end
    end

    // Open a tag only with no write counted against it, and never while it is being closed
    property p_open_empty;
      @(posedge clk) disable iff (!rst_n) tag_open[tag] |-> tag_count[tag] == '0 && !close_now;
    endproperty
    a_open_empty :
    assert property (p_open_empty);

    property p_count_room;
      @(posedge clk) disable iff (!rst_n) tag_count[tag] != '1;
    endproperty
    a_count_room :
    assert property (p_count_room);
  end

  // Retire only writes that were counted
  property p_dec_counted;
    @(posedge clk) disable iff (!rst_n) tag_dec_valid |-> tag_count[tag_dec_tag] != '0;
  endproperty
  a_dec_counted :
  assert property (p_dec_counted);

  property p_drop_counted;
    @(posedge clk) disable iff (!rst_n) tag_drop_valid |-> tag_count[tag_drop_tag] != '0;
  endproperty
  a_drop_counted :
  assert property (p_drop_counted);

  property p_dec_drop_apart;
    @(posedge clk) disable iff (!rst_n) tag_dec_valid && tag_drop_valid && tag_dec_tag ==
        tag_drop_tag |-> tag_count[tag_dec_tag] > TagCountWidth'(1);
  endproperty
  a_dec_drop_apart :
  assert property (p_dec_drop_apart);

  // Sort each write response by the abort flag in the cycle it was taken on AXI
  // A response taken in the cycle of the CTRL.ABORT write counts as before the abort only because
  // the flag rises in the cycle after that write.
  a_response_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) tag_dec_valid |-> $past(
      m_axi_bvalid && m_axi_bready, 2
  ) && tag_dec_aborted == $past(
      abort_active, 2
  ));

endmodule
