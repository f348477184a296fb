// Write burst fence

module hr_write_fence
  import hr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    abort_active,
    input  logic                    in_cmd_valid,
    output logic                    in_cmd_ready,
    input  wr_cmd_t                 in_cmd,
    input  logic                    in_beat_valid,
    output logic                    in_beat_ready,
    input  wr_beat_t                in_beat,
    input  logic                    in_close_valid,
    input  logic     [TagWidth-1:0] in_close_tag,
    output logic                    wr_cmd_valid,
    input  logic                    wr_cmd_ready,
    output wr_cmd_t                 wr_cmd,
    output logic                    wr_beat_valid,
    input  logic                    wr_beat_ready,
    output wr_beat_t                wr_beat,
    output logic                    tag_close_valid,
    output logic     [TagWidth-1:0] tag_close_tag,
    output logic                    busy
);

  localparam int unsigned CountWidth = AxiLenWidth + 1;

  logic                     burst_valid_q;
  logic                     burst_taken_q;
  wr_cmd_t                  burst_cmd_q;
  logic    [CountWidth-1:0] sent_q;
  logic    [CountWidth-1:0] burst_beats;
  logic                     beats_left;
  logic                     begun;
  logic                     cmd_fire;
  logic                     beat_fire;
  logic                     burst_end;
  logic                     load;
  logic                     close_pending_q;
  logic    [  TagWidth-1:0] close_tag_q;
  logic                     close_due;

  // Hold the command of the burst in progress
  // Beats flow once the fence holds their command, taken by the port or not, so an abort can
  // always finish a burst the port has seen any part of. A burst of which the port has seen
  // nothing is dropped by the abort.
  assign burst_beats = CountWidth'(burst_cmd_q.beats_minus_one) + 1'b1;
  assign beats_left = sent_q != burst_beats;
  assign begun = burst_taken_q || sent_q != '0;
  assign cmd_fire = wr_cmd_valid && wr_cmd_ready;
  assign beat_fire = wr_beat_valid && wr_beat_ready;
  assign burst_end = burst_valid_q && (burst_taken_q || cmd_fire) &&
      (sent_q + CountWidth'(beat_fire)) == burst_beats;
  assign load = in_cmd_valid && !abort_active && (!burst_valid_q || burst_end);

  // Pass the command, and during an abort only one whose beats have begun
  assign wr_cmd_valid = burst_valid_q && !burst_taken_q && (!abort_active || sent_q != '0);
  assign wr_cmd = burst_cmd_q;
  assign in_cmd_ready = load || abort_active;

  // Pass the beats of the held burst, and zero beats in their place once an abort starts
  assign wr_beat_valid = burst_valid_q && beats_left && (abort_active ? begun : in_beat_valid);
  assign wr_beat.data = abort_active ? '0 : in_beat.data;
  assign wr_beat.last = abort_active ? sent_q == burst_beats - 1'b1 : in_beat.last;
  assign in_beat_ready = abort_active || (burst_valid_q && beats_left && wr_beat_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      burst_taken_q <= 1'b0;
      sent_q        <= '0;
    end else if (load) begin
      burst_valid_q <= 1'b1;
      burst_taken_q <= 1'b0;
      sent_q        <= '0;
    end else if (burst_end || (abort_active && burst_valid_q && !begun)) begin
      burst_valid_q <= 1'b0;
      burst_taken_q <= 1'b0;
      sent_q        <= '0;
    end else begin
      if (cmd_fire) begin
        burst_taken_q <= 1'b1;
      end
      if (beat_fire) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      burst_cmd_q <= in_cmd;
    end
  end

  // Pass a tag close on once the port has taken the command of the burst it follows
  // A requester closes a tag after its last command leaves it, which here is before the port takes
  // that command from the fence. An abort drops the close with the burst.
  assign close_due = (in_close_valid || close_pending_q) && !abort_active;
  assign tag_close_valid = close_due && (burst_taken_q || cmd_fire || !burst_valid_q);
  assign tag_close_tag = close_pending_q ? close_tag_q : in_close_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pending_q <= 1'b0;
    end else begin
      close_pending_q <= close_due && !tag_close_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_close_valid) begin
      close_tag_q <= in_close_tag;
    end
  end

  assign busy = burst_valid_q || close_pending_q;

endmodule
