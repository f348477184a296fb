// Read arbiter and address channel

module hr_mem_port_rarb
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         abort_active,
    input  logic    [   WeightWidth-1:0] cfg_doppler_weight,
    input  logic    [   WeightWidth-1:0] cfg_angle_weight,
    input  logic    [    NumReaders-1:0] rd_cmd_valid,
    output logic    [    NumReaders-1:0] rd_cmd_ready,
    input  rd_cmd_t [    NumReaders-1:0] rd_cmd,
    input  logic                         r_bus_done,
    input  logic    [   ReaderWidth-1:0] r_bus_done_reader,
    input  logic                         r_done,
    output logic    [ReadCountWidth-1:0] reads_outstanding,
    output logic    [    NumReaders-1:0] reader_outstanding,
    output logic                         busy,
    output logic    [    AxiIdWidth-1:0] m_axi_arid,
    output logic    [  AxiAddrWidth-1:0] m_axi_araddr,
    output logic    [   AxiLenWidth-1:0] m_axi_arlen,
    output logic    [               2:0] m_axi_arsize,
    output logic    [               1:0] m_axi_arburst,
    output logic    [               3:0] m_axi_arcache,
    output logic    [               2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready
);

  localparam int unsigned CmdCountWidth = $clog2(CMD_DEPTH + 1);
  localparam logic [ReadCountWidth-1:0] ReadSlots = ReadCountWidth'(MaxReadsOutstanding);

  logic      [    NumReaders-1:0]                     cmd_valid;
  rd_cmd_t   [    NumReaders-1:0]                     cmd;
  logic      [    NumReaders-1:0]                     cmd_take;
  logic      [    NumReaders-1:0][ CmdCountWidth-1:0] cmd_fill;
  logic      [    NumReaders-1:0][BeatIndexWidth-1:0] beats;
  logic      [    NumReaders-1:0]                     grant;
  logic                                               arbiter_enable;
  logic                                               issue;
  logic      [   ReaderWidth-1:0]                     grant_reader;
  logic      [ReadCountWidth-1:0]                     reads_q;
  logic      [    NumReaders-1:0][ReadCountWidth-1:0] reader_reads_q;
  logic                                               ar_in_ready;
  addr_req_t                                          ar_in;
  addr_req_t                                          ar_out;

  // Queue commands per requester
  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader
    hr_fifo #(
        .WIDTH($bits(rd_cmd_t)),
        .DEPTH(CMD_DEPTH)
    ) u_cmd_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .push_valid(rd_cmd_valid[reader]),
        .push_ready(rd_cmd_ready[reader]),
        .push_data (rd_cmd[reader]),
        .pop_valid (cmd_valid[reader]),
        .pop_ready (cmd_take[reader]),
        .pop_data  (cmd[reader]),
        .fill_count(cmd_fill[reader])
    );

    assign beats[reader] = cmd[reader].beats_minus_one[BeatIndexWidth-1:0];
  end

  // Arbitrate between the Doppler engine and the angle engine
  // While an abort runs, commands are dropped rather than issued. Otherwise a command is granted
  // only with the address channel empty, because a second address queued behind one that ARREADY
  // holds would reach the bus after an abort began.
  assign arbiter_enable = abort_active || (ar_in_ready && !m_axi_arvalid && reads_q < ReadSlots);

  hr_mem_port_wrr u_wrr (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (arbiter_enable),
      .request        (cmd_valid),
      .beats_minus_one(beats),
      .weight         ({cfg_angle_weight, cfg_doppler_weight}),
      .grant          (grant)
  );

  assign cmd_take = grant;
  assign grant_reader = grant[ReaderAngle] ? ReaderAngle : ReaderDoppler;
  assign issue = (grant != '0) && !abort_active;

  // Count granted reads against the limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (issue != r_done) begin
      reads_q <= issue ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  // Count each reader's reads on the bus, for the response side
  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_count
    logic reader_accept;
    logic reader_done;

    assign reader_accept = m_axi_arvalid && m_axi_arready && ar_out.id == ReaderIds[reader];
    assign reader_done   = r_bus_done && r_bus_done_reader == ReaderWidth'(reader);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reader_reads_q[reader] <= '0;
      end else if (reader_accept != reader_done) begin
        reader_reads_q[reader] <= reader_accept ? reader_reads_q[reader] + 1'b1 :
            reader_reads_q[reader] - 1'b1;
      end
    end

    assign reader_outstanding[reader] = reader_reads_q[reader] != '0;
  end

  // Drive the address channel
  assign ar_in.id = ReaderIds[grant_reader];
  assign ar_in.address = cmd[grant_reader].address;
  assign ar_in.len = AxiLenWidth'(cmd[grant_reader].beats_minus_one[BeatIndexWidth-1:0]);

  hr_skid #(
      .WIDTH($bits(addr_req_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.address;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = AxiSizeFullBeat;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_arcache = AxiCacheModifiable;
  assign m_axi_arprot = AxiProtData;

  assign reads_outstanding = reads_q;
  assign busy = cmd_fill[0] != '0 || cmd_fill[1] != '0 || m_axi_arvalid;

endmodule
