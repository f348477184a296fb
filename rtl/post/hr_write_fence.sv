// Write burst fence

module hr_write_fence
  import hr_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     abort_active,
    input  logic     in_cmd_valid,
    output logic     in_cmd_ready,
    input  wr_cmd_t  in_cmd,
    input  logic     in_beat_valid,
    output logic     in_beat_ready,
    input  wr_beat_t in_beat,
    output logic     wr_cmd_valid,
    input  logic     wr_cmd_ready,
    output wr_cmd_t  wr_cmd,
    output logic     wr_beat_valid,
    input  logic     wr_beat_ready,
    output wr_beat_t wr_beat,
    output logic     busy
);

  localparam int unsigned OwedWidth = AxiLenWidth + 1;

  logic [OwedWidth-1:0] owed_q;
  logic                 cmd_open;
  logic                 cmd_fire;
  logic                 beat_fire;

  // Pass a command once the beats of the one before have gone or are going
  // Beats never run ahead of their command, so the port holds whole bursts or a command still
  // owed beats, and an abort can always finish the burst it caught.
  assign beat_fire = wr_beat_valid && wr_beat_ready;
  assign cmd_open = owed_q == '0 || (owed_q == OwedWidth'(1) && beat_fire);
  assign wr_cmd_valid = in_cmd_valid && cmd_open && !abort_active;
  assign wr_cmd = in_cmd;
  assign cmd_fire = wr_cmd_valid && wr_cmd_ready;
  assign in_cmd_ready = abort_active || (wr_cmd_ready && cmd_open);

  // Send the beats of an accepted command, and zero beats in their place once an abort starts
  assign wr_beat_valid = owed_q != '0 && (abort_active || in_beat_valid);
  assign wr_beat.data = abort_active ? '0 : in_beat.data;
  assign wr_beat.last = abort_active ? owed_q == OwedWidth'(1) : in_beat.last;
  assign in_beat_ready = abort_active || (owed_q != '0 && wr_beat_ready);

  // Count the beats still owed to the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (cmd_fire) begin
      owed_q <= OwedWidth'(in_cmd.beats_minus_one) + 1'b1;
    end else if (beat_fire) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  assign busy = owed_q != '0;

endmodule
