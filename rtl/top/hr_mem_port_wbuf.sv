// Write burst buffer of one requester

module hr_mem_port_wbuf
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned CMD_DEPTH  = 8,
    parameter int unsigned BEAT_DEPTH = 128
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        wr_cmd_valid,
    output logic                        wr_cmd_ready,
    input  wr_cmd_t                     wr_cmd,
    input  logic                        wr_beat_valid,
    output logic                        wr_beat_ready,
    input  wr_beat_t                    wr_beat,
    output logic                        burst_valid,
    input  logic                        burst_take,
    output wr_cmd_t                     burst_cmd,
    output logic                        beat_valid,
    input  logic                        beat_take,
    output logic     [AxiDataWidth-1:0] beat_data,
    output logic                        empty
);

  localparam int unsigned CmdCountWidth = $clog2(CMD_DEPTH + 1);
  localparam int unsigned BeatCountWidth = $clog2(BEAT_DEPTH + 1);

  logic                      cmd_valid;
  logic [ CmdCountWidth-1:0] cmd_fill;
  logic [BeatCountWidth-1:0] beat_fill;
  logic                      beat_push_ready;
  logic                      last_push;
  logic [BeatCountWidth-1:0] complete_q;

  // Queue commands
  hr_fifo #(
      .WIDTH($bits(wr_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(wr_cmd_valid),
      .push_ready(wr_cmd_ready),
      .push_data (wr_cmd),
      .pop_valid (cmd_valid),
      .pop_ready (burst_take),
      .pop_data  (burst_cmd),
      .fill_count(cmd_fill)
  );

  // Queue data beats
  hr_fifo #(
      .WIDTH(AxiDataWidth),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(wr_beat_valid),
      .push_ready(beat_push_ready),
      .push_data (wr_beat.data),
      .pop_valid (beat_valid),
      .pop_ready (beat_take),
      .pop_data  (beat_data),
      .fill_count(beat_fill)
  );

  assign wr_beat_ready = beat_push_ready;

  // Count bursts held whole and not yet granted
  assign last_push = wr_beat_valid && beat_push_ready && wr_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else if (last_push != burst_take) begin
      complete_q <= last_push ? complete_q + 1'b1 : complete_q - 1'b1;
    end
  end

  assign burst_valid = cmd_valid && complete_q != '0;
  assign empty = cmd_fill == '0 && beat_fill == '0;

endmodule
