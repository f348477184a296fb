// FIFO with flop storage

module hr_fifo_flops #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] fill_count
);

  localparam int unsigned PointerWidth = $clog2(DEPTH);
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic [       WIDTH-1:0] storage_q       [DEPTH];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic [  CountWidth-1:0] count_d;
  logic                    push_ready_q;
  logic                    pop_valid_q;
  logic                    push_fire;
  logic                    pop_fire;

  assign push_fire = push_valid && push_ready_q;
  assign pop_fire  = pop_valid_q && pop_ready;

  // Count entries
  always_comb begin
    count_d = count_q;
    if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  // Move pointers and flags
  // Ready is a flop that resets low, so no push is taken while the FIFO is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      push_ready_q    <= 1'b0;
      pop_valid_q     <= 1'b0;
    end else if (clear) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      push_ready_q    <= 1'b0;
      pop_valid_q     <= 1'b0;
    end else begin
      if (push_fire) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_fire) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q      <= count_d;
      push_ready_q <= count_d != CountWidth'(DEPTH);
      pop_valid_q  <= count_d != '0;
    end
  end

  // Store pushed words
  always_ff @(posedge clk) begin
    if (push_fire) begin
      storage_q[write_pointer_q] <= push_data;
    end
  end

  assign push_ready = push_ready_q;
  assign pop_valid  = pop_valid_q;
  assign pop_data   = storage_q[read_pointer_q];
  assign fill_count = count_q;

endmodule
