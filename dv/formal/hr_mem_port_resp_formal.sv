// Read response formal harness

module hr_mem_port_resp_formal
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input logic clk,

    // Write side
    input logic                   abort_active,
    input logic                   tag_push_valid,
    input logic [WriterWidth-1:0] tag_push_writer,
    input logic [   TagWidth-1:0] tag_push_tag,
    input logic [ NumWriters-1:0] writer_outstanding,
    input logic [ AxiIdWidth-1:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,

    // Read side
    input logic [  NumReaders-1:0] reader_outstanding,
    input logic [  NumReaders-1:0] rd_beat_ready,
    input logic [  AxiIdWidth-1:0] m_axi_rid,
    input logic [AxiDataWidth-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    m_axi_rvalid
);

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // DUT ports
  logic                       b_done;
  logic     [WriterWidth-1:0] b_done_writer;
  logic                       b_post;
  logic                       dec_valid;
  logic     [   TagWidth-1:0] dec_tag;
  logic                       write_error_valid;
  logic     [ AxiIdWidth-1:0] write_error_id;
  logic     [   TagWidth-1:0] write_error_tag;
  logic                       r_bus_done;
  logic     [ReaderWidth-1:0] r_bus_done_reader;
  logic                       r_done;
  logic                       read_error_valid;
  logic     [ AxiIdWidth-1:0] read_error_id;
  logic     [ NumReaders-1:0] rd_beat_valid;
  rd_beat_t [ NumReaders-1:0] rd_beat;
  logic                       busy;
  logic                       m_axi_bready;
  logic                       m_axi_rready;

  hr_mem_port_resp u_resp (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort_active      (abort_active),
      .tag_push_valid    (tag_push_valid),
      .tag_push_writer   (tag_push_writer),
      .tag_push_tag      (tag_push_tag),
      .writer_outstanding(writer_outstanding),
      .b_done            (b_done),
      .b_done_writer     (b_done_writer),
      .b_post            (b_post),
      .dec_valid         (dec_valid),
      .dec_tag           (dec_tag),
      .write_error_valid (write_error_valid),
      .write_error_id    (write_error_id),
      .write_error_tag   (write_error_tag),
      .reader_outstanding(reader_outstanding),
      .r_bus_done        (r_bus_done),
      .r_bus_done_reader (r_bus_done_reader),
      .r_done            (r_done),
      .read_error_valid  (read_error_valid),
      .read_error_id     (read_error_id),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat_ready     (rd_beat_ready),
      .rd_beat           (rd_beat),
      .busy              (busy),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

  // Count the cycles out of reset
  logic [1:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != 2'd3) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Let each requester take every beat the port offers
  // The angle gather does by its own proof, and the Doppler reader refuses a beat only in the cycle
  // after an abort, when the port holds none.
  always_comb begin
    for (int reader = 0; reader < NumReaders; reader++) begin
      assume (!rd_beat_valid[reader] || rd_beat_ready[reader]);
    end
  end

  // Take R in every cycle after the first one out of reset
  always_comb begin
    if (rst_n && age_q != '0) begin
      assert (m_axi_rready);
    end
  end

`ifdef HR_FORMAL_COVER
  // Reach a beat delivered to each requester and a beat dropped during an abort
  always_comb begin
    for (int reader = 0; reader < NumReaders; reader++) begin
      cover (rst_n && rd_beat_valid[reader]);
    end
    cover (rst_n && abort_active && m_axi_rvalid && m_axi_rready);
  end
`endif

endmodule
