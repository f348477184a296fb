// FIFO with RAM storage and prefetch

module hr_fifo_ram #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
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
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] stored_q;
  logic push_ready_q;
  logic push_fire;
  logic pop_fire;
  logic read_issue;
  logic read_pending_q;
  logic [WIDTH-1:0] ram_read_data;
  // Only the bound checker reads this, since the room check keeps it high whenever a word lands
  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PrefetchCountWidth-1:0] prefetch_count;

  assign push_fire = push_valid && push_ready_q;
  assign pop_fire = pop_valid && pop_ready;

  // Issue a read when the prefetch buffer has room for it
  // The room check uses registered counts only, so pop_ready never reaches the RAM read port.
  // Four prefetch entries cover the read in flight and keep one pop per cycle.
  assign read_issue = stored_q != '0 &&
      PrefetchCountWidth'(prefetch_count + PrefetchCountWidth'(read_pending_q)) <
      PrefetchCountWidth'(PrefetchDepth);

  // Count every entry, stored, in flight or prefetched
  always_comb begin
    count_d = count_q;
    if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  // Move pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      stored_q        <= '0;
      push_ready_q    <= 1'b0;
      read_pending_q  <= 1'b0;
    end else if (clear) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      stored_q        <= '0;
      push_ready_q    <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      if (push_fire) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (push_fire && !read_issue) begin
        stored_q <= stored_q + 1'b1;
      end else if (read_issue && !push_fire) begin
        stored_q <= stored_q - 1'b1;
      end
      count_q        <= count_d;
      push_ready_q   <= count_d != CountWidth'(DEPTH);
      read_pending_q <= read_issue;
    end
  end

  // Store words
  // A read never addresses the word being written, because a word is read only once it is
  // counted as stored, one cycle after its write.
  hr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (push_fire),
      .write_address(write_pointer_q),
      .write_data   (push_data),
      .read_enable  (read_issue),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data)
  );

  // Prefetch the head words
  hr_fifo_flops #(
      .WIDTH(WIDTH),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(read_pending_q),
      .push_ready(prefetch_ready),
      .push_data (ram_read_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(prefetch_count)
  );

  assign push_ready = push_ready_q;
  assign fill_count = count_q;

endmodule
