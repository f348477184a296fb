// Memory port

module hr_mem_port
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned WRITE_CMD_DEPTH  = 8,
    parameter int unsigned WRITE_BEAT_DEPTH = 128,
    parameter int unsigned READ_CMD_DEPTH   = 4,
    parameter int unsigned READ_BEAT_DEPTH  = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic     [    WeightWidth-1:0]               cfg_ingest_weight,
    input  logic     [    WeightWidth-1:0]               cfg_post_weight,
    input  logic     [    WeightWidth-1:0]               cfg_doppler_weight,
    input  logic     [    WeightWidth-1:0]               cfg_angle_weight,
    input  logic     [     SlotsWidth-1:0]               cfg_ingest_slots,
    input  logic                                         abort_active,
    input  logic     [     NumWriters-1:0]               wr_cmd_valid,
    output logic     [     NumWriters-1:0]               wr_cmd_ready,
    input  wr_cmd_t  [     NumWriters-1:0]               wr_cmd,
    input  logic     [     NumWriters-1:0]               wr_beat_valid,
    output logic     [     NumWriters-1:0]               wr_beat_ready,
    input  wr_beat_t [     NumWriters-1:0]               wr_beat,
    input  logic     [     NumReaders-1:0]               rd_cmd_valid,
    output logic     [     NumReaders-1:0]               rd_cmd_ready,
    input  rd_cmd_t  [     NumReaders-1:0]               rd_cmd,
    output logic     [     NumReaders-1:0]               rd_beat_valid,
    input  logic     [     NumReaders-1:0]               rd_beat_ready,
    output rd_beat_t [     NumReaders-1:0]               rd_beat,
    input  logic     [     NumWriters-1:0]               tag_close_valid,
    input  logic     [     NumWriters-1:0][TagWidth-1:0] tag_close_tag,
    input  logic     [        NumTags-1:0]               tag_open,
    output logic     [        NumTags-1:0]               tag_readable,
    output logic                                         report_answered,
    output logic                                         write_error_valid,
    output logic     [     AxiIdWidth-1:0]               write_error_id,
    output logic     [       TagWidth-1:0]               write_error_tag,
    output logic                                         read_error_valid,
    output logic     [     AxiIdWidth-1:0]               read_error_id,
    output logic     [WriteCountWidth-1:0]               writes_outstanding,
    output logic     [WriteCountWidth-1:0]               post_writes_outstanding,
    output logic     [ ReadCountWidth-1:0]               reads_outstanding,
    output logic                                         idle,
    output logic     [     AxiIdWidth-1:0]               m_axi_awid,
    output logic     [   AxiAddrWidth-1:0]               m_axi_awaddr,
    output logic     [    AxiLenWidth-1:0]               m_axi_awlen,
    output logic     [                2:0]               m_axi_awsize,
    output logic     [                1:0]               m_axi_awburst,
    output logic     [                3:0]               m_axi_awcache,
    output logic     [                2:0]               m_axi_awprot,
    output logic                                         m_axi_awvalid,
    input  logic                                         m_axi_awready,
    output logic     [   AxiDataWidth-1:0]               m_axi_wdata,
    output logic     [   AxiStrbWidth-1:0]               m_axi_wstrb,
    output logic                                         m_axi_wlast,
    output logic                                         m_axi_wvalid,
    input  logic                                         m_axi_wready,
    input  logic     [     AxiIdWidth-1:0]               m_axi_bid,
    input  logic     [                1:0]               m_axi_bresp,
    input  logic                                         m_axi_bvalid,
    output logic                                         m_axi_bready,
    output logic     [     AxiIdWidth-1:0]               m_axi_arid,
    output logic     [   AxiAddrWidth-1:0]               m_axi_araddr,
    output logic     [    AxiLenWidth-1:0]               m_axi_arlen,
    output logic     [                2:0]               m_axi_arsize,
    output logic     [                1:0]               m_axi_arburst,
    output logic     [                3:0]               m_axi_arcache,
    output logic     [                2:0]               m_axi_arprot,
    output logic                                         m_axi_arvalid,
    input  logic                                         m_axi_arready,
    input  logic     [     AxiIdWidth-1:0]               m_axi_rid,
    input  logic     [   AxiDataWidth-1:0]               m_axi_rdata,
    input  logic     [                1:0]               m_axi_rresp,
    input  logic                                         m_axi_rlast,
    input  logic                                         m_axi_rvalid,
    output logic                                         m_axi_rready
);

  logic    [ NumWriters-1:0]                   wbuf_warb_valid;
  wr_cmd_t [ NumWriters-1:0]                   wbuf_warb_cmd;
  logic    [ NumWriters-1:0]                   warb_wbuf_take;
  logic    [ NumWriters-1:0]                   wbuf_wdata_valid;
  logic    [ NumWriters-1:0][AxiDataWidth-1:0] wbuf_wdata_data;
  logic    [ NumWriters-1:0]                   wdata_wbuf_take;
  logic    [ NumWriters-1:0]                   wbuf_empty;
  logic                                        warb_wdata_order_valid;
  logic                                        wdata_warb_order_ready;
  order_t                                      warb_wdata_order;
  logic                                        wdata_warb_burst_done;
  logic                                        wdata_busy;
  logic                                        warb_resp_tag_valid;
  logic    [WriterWidth-1:0]                   warb_resp_tag_writer;
  logic    [   TagWidth-1:0]                   warb_resp_tag;
  logic                                        warb_tags_drop_valid;
  logic    [   TagWidth-1:0]                   warb_tags_drop_tag;
  logic                                        warb_aw_pending;
  logic                                        resp_warb_b_done;
  logic    [WriterWidth-1:0]                   resp_warb_b_writer;
  logic                                        resp_warb_b_post;
  logic    [ NumWriters-1:0]                   warb_resp_outstanding;
  logic                                        resp_tags_dec_valid;
  logic    [   TagWidth-1:0]                   resp_tags_dec_tag;
  logic                                        resp_tags_dec_aborted;
  logic    [ NumReaders-1:0]                   rarb_resp_outstanding;
  logic                                        resp_rarb_r_bus_done;
  logic    [ReaderWidth-1:0]                   resp_rarb_r_bus_reader;
  logic                                        resp_rarb_r_done;
  logic                                        rarb_busy;
  logic                                        resp_busy;
  logic                                        idle_q;
  logic    [ NumWriters-1:0][    TagWidth-1:0] wr_cmd_tag;

  // Register the abort
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                        abort_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_active_q <= 1'b0;
    end else begin
      abort_active_q <= abort_active;
    end
  end

  // Buffer each write requester
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_writer
    hr_mem_port_wbuf #(
        .CMD_DEPTH (WRITE_CMD_DEPTH),
        .BEAT_DEPTH(WRITE_BEAT_DEPTH)
    ) u_wbuf (
        .clk          (clk),
        .rst_n        (rst_n),
        .wr_cmd_valid (wr_cmd_valid[writer]),
        .wr_cmd_ready (wr_cmd_ready[writer]),
        .wr_cmd       (wr_cmd[writer]),
        .wr_beat_valid(wr_beat_valid[writer]),
        .wr_beat_ready(wr_beat_ready[writer]),
        .wr_beat      (wr_beat[writer]),
        .burst_valid  (wbuf_warb_valid[writer]),
        .burst_take   (warb_wbuf_take[writer]),
        .burst_cmd    (wbuf_warb_cmd[writer]),
        .beat_valid   (wbuf_wdata_valid[writer]),
        .beat_take    (wdata_wbuf_take[writer]),
        .beat_data    (wbuf_wdata_data[writer]),
        .empty        (wbuf_empty[writer])
    );
  end

  // Arbitrate writes
  hr_mem_port_warb u_warb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .abort_active           (abort_active_q),
      .cfg_ingest_weight      (cfg_ingest_weight),
      .cfg_post_weight        (cfg_post_weight),
      .cfg_ingest_slots       (cfg_ingest_slots),
      .burst_valid            (wbuf_warb_valid),
      .burst_cmd              (wbuf_warb_cmd),
      .burst_take             (warb_wbuf_take),
      .order_valid            (warb_wdata_order_valid),
      .order_ready            (wdata_warb_order_ready),
      .order                  (warb_wdata_order),
      .tag_push_valid         (warb_resp_tag_valid),
      .tag_push_writer        (warb_resp_tag_writer),
      .tag_push_tag           (warb_resp_tag),
      .drop_valid             (warb_tags_drop_valid),
      .drop_tag               (warb_tags_drop_tag),
      .w_burst_done           (wdata_warb_burst_done),
      .b_done                 (resp_warb_b_done),
      .b_done_writer          (resp_warb_b_writer),
      .b_post                 (resp_warb_b_post),
      .writes_outstanding     (writes_outstanding),
      .writer_outstanding     (warb_resp_outstanding),
      .post_writes_outstanding(post_writes_outstanding),
      .aw_pending             (warb_aw_pending),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready)
  );

  // Send write data in address order
  hr_mem_port_wdata u_wdata (
      .clk         (clk),
      .rst_n       (rst_n),
      .order_valid (warb_wdata_order_valid),
      .order_ready (wdata_warb_order_ready),
      .order       (warb_wdata_order),
      .beat_valid  (wbuf_wdata_valid),
      .beat_data   (wbuf_wdata_data),
      .beat_take   (wdata_wbuf_take),
      .w_burst_done(wdata_warb_burst_done),
      .busy        (wdata_busy),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready)
  );

  // Arbitrate reads
  hr_mem_port_rarb #(
      .CMD_DEPTH(READ_CMD_DEPTH)
  ) u_rarb (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort_active      (abort_active_q),
      .cfg_doppler_weight(cfg_doppler_weight),
      .cfg_angle_weight  (cfg_angle_weight),
      .rd_cmd_valid      (rd_cmd_valid),
      .rd_cmd_ready      (rd_cmd_ready),
      .rd_cmd            (rd_cmd),
      .r_bus_done        (resp_rarb_r_bus_done),
      .r_bus_done_reader (resp_rarb_r_bus_reader),
      .r_done            (resp_rarb_r_done),
      .reads_outstanding (reads_outstanding),
      .reader_outstanding(rarb_resp_outstanding),
      .busy              (rarb_busy),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready)
  );

  // Route responses
  hr_mem_port_resp #(
      .READ_DEPTH(READ_BEAT_DEPTH)
  ) u_resp (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort_active      (abort_active_q),
      .tag_push_valid    (warb_resp_tag_valid),
      .tag_push_writer   (warb_resp_tag_writer),
      .tag_push_tag      (warb_resp_tag),
      .writer_outstanding(warb_resp_outstanding),
      .b_done            (resp_warb_b_done),
      .b_done_writer     (resp_warb_b_writer),
      .b_post            (resp_warb_b_post),
      .dec_valid         (resp_tags_dec_valid),
      .dec_tag           (resp_tags_dec_tag),
      .dec_aborted       (resp_tags_dec_aborted),
      .write_error_valid (write_error_valid),
      .write_error_id    (write_error_id),
      .write_error_tag   (write_error_tag),
      .reader_outstanding(rarb_resp_outstanding),
      .r_bus_done        (resp_rarb_r_bus_done),
      .r_bus_done_reader (resp_rarb_r_bus_reader),
      .r_done            (resp_rarb_r_done),
      .read_error_valid  (read_error_valid),
      .read_error_id     (read_error_id),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat_ready     (rd_beat_ready),
      .rd_beat           (rd_beat),
      .busy              (resp_busy),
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

  // Collect command tags
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_cmd_tag
    assign wr_cmd_tag[writer] = wr_cmd[writer].tag;
  end

  // Track write tags
  // A write counts against its tag from the cycle its command is accepted, because a tag can be
  // closed while its last burst still waits in the port.
  hr_mem_port_tags u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .inc_valid       (wr_cmd_valid & wr_cmd_ready),
      .inc_tag         (wr_cmd_tag),
      .close_valid     (tag_close_valid),
      .close_tag       (tag_close_tag),
      .open            (tag_open),
      .response_valid  (resp_tags_dec_valid),
      .response_tag    (resp_tags_dec_tag),
      .response_aborted(resp_tags_dec_aborted),
      .drop_valid      (warb_tags_drop_valid),
      .drop_tag        (warb_tags_drop_tag),
      .tag_readable    (tag_readable),
      .report_answered (report_answered)
  );

  // Report an empty port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= wbuf_empty == '1 && !wdata_busy && !warb_aw_pending && writes_outstanding == '0 &&
          !rarb_busy && reads_outstanding == '0 && !resp_busy;
    end
  end

  assign idle = idle_q;

endmodule
