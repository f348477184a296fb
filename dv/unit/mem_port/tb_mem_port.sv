// Memory port testbench wrapper

module tb_mem_port
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [    WeightWidth-1:0]                   cfg_ingest_weight,
    input  logic [    WeightWidth-1:0]                   cfg_post_weight,
    input  logic [    WeightWidth-1:0]                   cfg_doppler_weight,
    input  logic [    WeightWidth-1:0]                   cfg_angle_weight,
    input  logic [     SlotsWidth-1:0]                   cfg_ingest_slots,
    input  logic                                         wrr_enable,
    input  logic [                1:0]                   wrr_request,
    input  logic [                1:0][BeatIndexWidth-1:0] wrr_beats_minus_one,
    input  logic [                1:0][   WeightWidth-1:0] wrr_weight,
    output logic [                1:0]                   wrr_grant,
    input  logic                                         abort_active,
    input  logic [     NumWriters-1:0]                   wr_cmd_valid,
    output logic [     NumWriters-1:0]                   wr_cmd_ready,
    input  logic [     NumWriters-1:0][AxiAddrWidth-1:0] wr_cmd_address,
    input  logic [     NumWriters-1:0][ AxiLenWidth-1:0] wr_cmd_beats_minus_one,
    input  logic [     NumWriters-1:0][    TagWidth-1:0] wr_cmd_tag,
    input  logic [     NumWriters-1:0]                   wr_beat_valid,
    output logic [     NumWriters-1:0]                   wr_beat_ready,
    input  logic [     NumWriters-1:0][AxiDataWidth-1:0] wr_beat_data,
    input  logic [     NumWriters-1:0]                   wr_beat_last,
    input  logic [     NumReaders-1:0]                   rd_cmd_valid,
    output logic [     NumReaders-1:0]                   rd_cmd_ready,
    input  logic [     NumReaders-1:0][AxiAddrWidth-1:0] rd_cmd_address,
    input  logic [     NumReaders-1:0][ AxiLenWidth-1:0] rd_cmd_beats_minus_one,
    output logic [     NumReaders-1:0]                   rd_beat_valid,
    input  logic [     NumReaders-1:0]                   rd_beat_ready,
    output logic [     NumReaders-1:0][AxiDataWidth-1:0] rd_beat_data,
    output logic [     NumReaders-1:0]                   rd_beat_last,
    output logic [     NumReaders-1:0]                   rd_beat_error,
    input  logic [     NumWriters-1:0]                   tag_close_valid,
    input  logic [     NumWriters-1:0][    TagWidth-1:0] tag_close_tag,
    input  logic [        NumTags-1:0]                   tag_open,
    output logic [        NumTags-1:0]                   tag_readable,
    output logic                                         report_answered,
    output logic                                         write_error_valid,
    output logic [     AxiIdWidth-1:0]                   write_error_id,
    output logic [       TagWidth-1:0]                   write_error_tag,
    output logic                                         read_error_valid,
    output logic [     AxiIdWidth-1:0]                   read_error_id,
    output logic [WriteCountWidth-1:0]                   writes_outstanding,
    output logic [WriteCountWidth-1:0]                   post_writes_outstanding,
    output logic [ ReadCountWidth-1:0]                   reads_outstanding,
    output logic                                         idle,
    output logic [     AxiIdWidth-1:0]                   m_axi_awid,
    output logic [   AxiAddrWidth-1:0]                   m_axi_awaddr,
    output logic [    AxiLenWidth-1:0]                   m_axi_awlen,
    output logic [                2:0]                   m_axi_awsize,
    output logic [                1:0]                   m_axi_awburst,
    output logic [                3:0]                   m_axi_awcache,
    output logic [                2:0]                   m_axi_awprot,
    output logic                                         m_axi_awvalid,
    input  logic                                         m_axi_awready,
    output logic [   AxiDataWidth-1:0]                   m_axi_wdata,
    output logic [   AxiStrbWidth-1:0]                   m_axi_wstrb,
    output logic                                         m_axi_wlast,
    output logic                                         m_axi_wvalid,
    input  logic                                         m_axi_wready,
    input  logic [     AxiIdWidth-1:0]                   m_axi_bid,
    input  logic [                1:0]                   m_axi_bresp,
    input  logic                                         m_axi_bvalid,
    output logic                                         m_axi_bready,
    output logic [     AxiIdWidth-1:0]                   m_axi_arid,
    output logic [   AxiAddrWidth-1:0]                   m_axi_araddr,
    output logic [    AxiLenWidth-1:0]                   m_axi_arlen,
    output logic [                2:0]                   m_axi_arsize,
    output logic [                1:0]                   m_axi_arburst,
    output logic [                3:0]                   m_axi_arcache,
    output logic [                2:0]                   m_axi_arprot,
    output logic                                         m_axi_arvalid,
    input  logic                                         m_axi_arready,
    input  logic [     AxiIdWidth-1:0]                   m_axi_rid,
    input  logic [   AxiDataWidth-1:0]                   m_axi_rdata,
    input  logic [                1:0]                   m_axi_rresp,
    input  logic                                         m_axi_rlast,
    input  logic                                         m_axi_rvalid,
    output logic                                         m_axi_rready
);

  wr_cmd_t  [NumWriters-1:0] wr_cmd;
  wr_beat_t [NumWriters-1:0] wr_beat;
  rd_cmd_t  [NumReaders-1:0] rd_cmd;
  rd_beat_t [NumReaders-1:0] rd_beat;

  // Pack the requester streams
  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_writer
    assign wr_cmd[writer].address = wr_cmd_address[writer];
    assign wr_cmd[writer].beats_minus_one = wr_cmd_beats_minus_one[writer];
    assign wr_cmd[writer].tag = wr_cmd_tag[writer];
    assign wr_beat[writer].data = wr_beat_data[writer];
    assign wr_beat[writer].last = wr_beat_last[writer];
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader
    assign rd_cmd[reader].address = rd_cmd_address[reader];
    assign rd_cmd[reader].beats_minus_one = rd_cmd_beats_minus_one[reader];
    assign rd_beat_data[reader] = rd_beat[reader].data;
    assign rd_beat_last[reader] = rd_beat[reader].last;
    assign rd_beat_error[reader] = rd_beat[reader].error;
  end

  // Arbiter on its own, checked cycle by cycle
  hr_mem_port_wrr u_wrr (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (wrr_enable),
      .request        (wrr_request),
      .beats_minus_one(wrr_beats_minus_one),
      .weight         (wrr_weight),
      .grant          (wrr_grant)
  );

  hr_mem_port u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_ingest_weight      (cfg_ingest_weight),
      .cfg_post_weight        (cfg_post_weight),
      .cfg_doppler_weight     (cfg_doppler_weight),
      .cfg_angle_weight       (cfg_angle_weight),
      .cfg_ingest_slots       (cfg_ingest_slots),
      .abort_active           (abort_active),
      .wr_cmd_valid           (wr_cmd_valid),
      .wr_cmd_ready           (wr_cmd_ready),
      .wr_cmd                 (wr_cmd),
      .wr_beat_valid          (wr_beat_valid),
      .wr_beat_ready          (wr_beat_ready),
      .wr_beat                (wr_beat),
      .rd_cmd_valid           (rd_cmd_valid),
      .rd_cmd_ready           (rd_cmd_ready),
      .rd_cmd                 (rd_cmd),
      .rd_beat_valid          (rd_beat_valid),
      .rd_beat_ready          (rd_beat_ready),
      .rd_beat                (rd_beat),
      .tag_close_valid        (tag_close_valid),
      .tag_close_tag          (tag_close_tag),
      .tag_open               (tag_open),
      .tag_readable           (tag_readable),
      .report_answered        (report_answered),
      .write_error_valid      (write_error_valid),
      .write_error_id         (write_error_id),
      .write_error_tag        (write_error_tag),
      .read_error_valid       (read_error_valid),
      .read_error_id          (read_error_id),
      .writes_outstanding     (writes_outstanding),
      .post_writes_outstanding(post_writes_outstanding),
      .reads_outstanding      (reads_outstanding),
      .idle                   (idle),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready)
  );

endmodule
