// Response routing

module hr_mem_port_resp
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned READ_DEPTH = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        abort_active,
    input  logic                        tag_push_valid,
    input  logic     [ WriterWidth-1:0] tag_push_writer,
    input  logic     [    TagWidth-1:0] tag_push_tag,
    input  logic     [  NumWriters-1:0] writer_outstanding,
    output logic                        b_done,
    output logic     [ WriterWidth-1:0] b_done_writer,
    output logic                        b_post,
    output logic                        dec_valid,
    output logic     [    TagWidth-1:0] dec_tag,
    output logic                        dec_aborted,
    output logic                        write_error_valid,
    output logic     [  AxiIdWidth-1:0] write_error_id,
    output logic     [    TagWidth-1:0] write_error_tag,
    input  logic     [  NumReaders-1:0] reader_outstanding,
    output logic                        r_bus_done,
    output logic     [ ReaderWidth-1:0] r_bus_done_reader,
    output logic                        r_done,
    output logic                        read_error_valid,
    output logic     [  AxiIdWidth-1:0] read_error_id,
    output logic     [  NumReaders-1:0] rd_beat_valid,
    input  logic     [  NumReaders-1:0] rd_beat_ready,
    output rd_beat_t [  NumReaders-1:0] rd_beat,
    output logic                        busy,
    input  logic     [  AxiIdWidth-1:0] m_axi_bid,
    // Bit 0 only separates DECERR from SLVERR, and both errors are handled alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [             1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    input  logic     [  AxiIdWidth-1:0] m_axi_rid,
    input  logic     [AxiDataWidth-1:0] m_axi_rdata,
    input  logic     [             1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready
);

  localparam int unsigned TagFifoDepth = MaxWritesOutstanding;
  localparam int unsigned TagFillWidth = $clog2(TagFifoDepth + 1);
  localparam int unsigned BeatFillWidth = $clog2(READ_DEPTH + 1);

  // Write responses

  logic                                     bready_q;
  logic                                     b_valid_s1_q;
  logic [ AxiIdWidth-1:0]                   b_id_s1_q;
  logic                                     b_error_s1_q;
  logic                                     b_aborted_s1_q;
  logic [WriterWidth-1:0]                   b_writer;
  logic                                     b_known;
  logic [ NumWriters-1:0]                   tag_valid;
  logic [ NumWriters-1:0][    TagWidth-1:0] tag_head;
  logic [ NumWriters-1:0]                   tag_pop;
  // Only the bound checker reads these, because the write limit keeps every tag FIFO from filling
  // and the write arbiter already counts what they hold
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ NumWriters-1:0]                   tag_push_ready;
  logic [ NumWriters-1:0][TagFillWidth-1:0] tag_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     b_matched;
  logic                                     dec_valid_q;
  logic [   TagWidth-1:0]                   dec_tag_q;
  logic                                     dec_aborted_q;
  logic                                     write_error_valid_q;
  logic [ AxiIdWidth-1:0]                   write_error_id_q;

  // Take every response once out of reset
  // The tag counters can always absorb a response, so the ready is a flop that is high after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q     <= 1'b0;
      b_valid_s1_q <= 1'b0;
    end else begin
      bready_q     <= 1'b1;
      b_valid_s1_q <= m_axi_bvalid && bready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && bready_q) begin
      b_id_s1_q      <= m_axi_bid;
      b_error_s1_q   <= m_axi_bresp[1];
      b_aborted_s1_q <= abort_active;
    end
  end

  assign m_axi_bready = bready_q;

  // Map the ID to its requester
  always_comb begin
    b_writer = '0;
    b_known  = 1'b0;
    for (int writer = 0; writer < NumWriters; writer++) begin
      if (b_id_s1_q == WriterIds[writer]) begin
        b_writer = WriterWidth'(writer);
        b_known  = 1'b1;
      end
    end
  end

  // Keep the tags of issued writes in order per ID
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_tags
    hr_fifo #(
        .WIDTH(TagWidth),
        .DEPTH(TagFifoDepth)
    ) u_tag_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .push_valid(tag_push_valid && tag_push_writer == WriterWidth'(writer)),
        .push_ready(tag_push_ready[writer]),
        .push_data (tag_push_tag),
        .pop_valid (tag_valid[writer]),
        .pop_ready (tag_pop[writer]),
        .pop_data  (tag_head[writer]),
        .fill_count(tag_fill[writer])
    );

    assign tag_pop[writer] = b_matched && b_writer == WriterWidth'(writer);
  end

  // Retire the response
  // A response whose ID has no write outstanding is ignored. The tag of a write is queued from its
  // grant, so a queued tag alone does not make the write outstanding.
  assign b_matched = b_valid_s1_q && b_known && writer_outstanding[b_writer] && tag_valid[b_writer];
  assign b_done = b_matched;
  assign b_done_writer = b_writer;
  assign b_post = b_writer == WriterDoppler || b_writer == WriterReport;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q         <= 1'b0;
      write_error_valid_q <= 1'b0;
    end else begin
      dec_valid_q         <= b_matched;
      write_error_valid_q <= b_matched && b_error_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_matched) begin
      dec_tag_q        <= tag_head[b_writer];
      dec_aborted_q    <= b_aborted_s1_q;
      write_error_id_q <= b_id_s1_q;
    end
  end

  assign dec_valid = dec_valid_q;
  assign dec_tag = dec_tag_q;
  assign dec_aborted = dec_aborted_q;
  assign write_error_valid = write_error_valid_q;
  assign write_error_id = write_error_id_q;
  assign write_error_tag = dec_tag_q;

  // Read data

  logic                                          r_valid;
  logic                                          r_ready;
  r_beat_t                                       r_in;
  r_beat_t                                       r_beat;
  logic     [ReaderWidth-1:0]                    r_bus_reader;
  logic                                          r_bus_known;
  logic     [ReaderWidth-1:0]                    r_reader;
  logic                                          r_expected;
  logic                                          r_deliver;
  logic                                          r_fire;
  logic     [ NumReaders-1:0]                    push_ready;
  logic     [ NumReaders-1:0]                    fifo_valid;
  logic     [ NumReaders-1:0][BeatFillWidth-1:0] fifo_fill;
  rd_beat_t                                      fifo_in;
  logic     [ NumReaders-1:0]                    burst_error_q;
  logic                                          read_error_valid_q;
  logic     [ AxiIdWidth-1:0]                    read_error_id_q;

  // Mark the beats that a read on the bus expects
  // A read counts from its AR handshake to its last beat taken here, so each beat is judged in the
  // cycle it is taken, and a beat that waits in the skid is not claimed by a later address.
  always_comb begin
    r_bus_reader = '0;
    r_bus_known  = 1'b0;
    for (int reader = 0; reader < NumReaders; reader++) begin
      if (m_axi_rid == ReaderIds[reader]) begin
        r_bus_reader = ReaderWidth'(reader);
        r_bus_known  = 1'b1;
      end
    end
  end

  // Register the channel
  assign r_in.id = m_axi_rid;
  assign r_in.data = m_axi_rdata;
  assign r_in.resp = m_axi_rresp;
  assign r_in.last = m_axi_rlast;
  assign r_in.expected = r_bus_known && reader_outstanding[r_bus_reader];

  hr_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (r_in),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_beat)
  );

  // End a read at its last beat on the bus
  assign r_bus_done = m_axi_rvalid && m_axi_rready && r_in.expected && m_axi_rlast;
  assign r_bus_done_reader = r_bus_reader;

  // Route by ID
  // A beat whose ID had no read outstanding is dropped, and so is every beat while an abort runs.
  always_comb begin
    r_reader = '0;
    for (int reader = 0; reader < NumReaders; reader++) begin
      if (r_beat.id == ReaderIds[reader]) begin
        r_reader = ReaderWidth'(reader);
      end
    end
  end

  assign r_expected = r_beat.expected;
  assign r_deliver = r_expected && !abort_active;
  assign r_ready = r_deliver ? push_ready[r_reader] : 1'b1;
  assign r_fire = r_valid && r_ready;

  assign r_done = r_fire && r_expected && r_beat.last;

  assign fifo_in.data = r_beat.data;
  assign fifo_in.last = r_beat.last;
  assign fifo_in.error = r_beat.resp[1];

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_readers
    rd_beat_t fifo_out;

    // Flush beats toward the requester while an abort runs
    hr_fifo #(
        .WIDTH($bits(rd_beat_t)),
        .DEPTH(READ_DEPTH)
    ) u_beat_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .push_valid(r_valid && r_deliver && r_reader == ReaderWidth'(reader)),
        .push_ready(push_ready[reader]),
        .push_data (fifo_in),
        .pop_valid (fifo_valid[reader]),
        .pop_ready (rd_beat_ready[reader] || abort_active),
        .pop_data  (fifo_out),
        .fill_count(fifo_fill[reader])
    );

    assign rd_beat_valid[reader] = fifo_valid[reader] && !abort_active;
    assign rd_beat[reader] = fifo_out;
  end

  // Report a read error once per burst, with its last beat
  // Bursts of one ID never interleave, so one flag per reader holds the error of its open burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error_q      <= '0;
      read_error_valid_q <= 1'b0;
    end else begin
      read_error_valid_q <= r_fire && r_expected && r_beat.last &&
          (burst_error_q[r_reader] || r_beat.resp[1]);
      if (r_fire && r_expected) begin
        burst_error_q[r_reader] <= !r_beat.last && (burst_error_q[r_reader] || r_beat.resp[1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire && r_expected) begin
      read_error_id_q <= r_beat.id;
    end
  end

  assign read_error_valid = read_error_valid_q;
  assign read_error_id = read_error_id_q;

  assign busy = b_valid_s1_q || dec_valid_q || r_valid || fifo_fill[0] != '0 || fifo_fill[1] != '0;

endmodule
