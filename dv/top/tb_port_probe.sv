// Memory port probe of the top-level testbench

module tb_port_probe
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort_active,
    input logic     [NumWriters-1:0] wr_cmd_valid,
    input logic     [NumWriters-1:0] wr_cmd_ready,
    input wr_cmd_t  [NumWriters-1:0] wr_cmd,
    input logic     [NumWriters-1:0] wr_beat_valid,
    input logic     [NumWriters-1:0] wr_beat_ready,
    input wr_beat_t [NumWriters-1:0] wr_beat,
    input logic     [NumReaders-1:0] rd_cmd_valid,
    input logic     [NumReaders-1:0] rd_cmd_ready
);

  import "DPI-C" function void tb_port_cycle(
    input int abort_active,
    input int cmd_valid,
    input int cmd_ready,
    input int beat_valid,
    input int beat_ready,
    input int beat_last,
    input int lengths
  );

  import "DPI-C" function void tb_port_read_cycle(
    input int abort_active,
    input int cmd_valid,
    input int cmd_ready
  );

  logic [NumWriters-1:0] beat_last;
  logic [          31:0] lengths;

  // Pack the last flags and the command lengths, eight bits a writer
  always_comb begin
    lengths = '0;
    for (int writer = 0; writer < NumWriters; writer++) begin
      beat_last[writer] = wr_beat[writer].last;
      lengths[8*writer+:8] = 8'(wr_cmd[writer].beats_minus_one);
    end
  end

  // Hand every cycle's requester handshakes to the testbench
  always_ff @(posedge clk) begin
    if (rst_n) begin
      tb_port_cycle(32'(abort_active), 32'(wr_cmd_valid), 32'(wr_cmd_ready), 32'(wr_beat_valid),
                    32'(wr_beat_ready), 32'(beat_last), lengths);
      tb_port_read_cycle(32'(abort_active), 32'(rd_cmd_valid), 32'(rd_cmd_ready));
    end
  end

endmodule

bind hr_mem_port tb_port_probe u_tb_port_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort_active (abort_active_q),
    .wr_cmd_valid (wr_cmd_valid),
    .wr_cmd_ready (wr_cmd_ready),
    .wr_cmd       (wr_cmd),
    .wr_beat_valid(wr_beat_valid),
    .wr_beat_ready(wr_beat_ready),
    .wr_beat      (wr_beat),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_ready (rd_cmd_ready)
);
