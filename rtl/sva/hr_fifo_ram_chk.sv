// RAM FIFO prefetch checker

module hr_fifo_ram_chk (
    input logic clk,
    input logic rst_n,
    input logic read_pending_q,
    input logic prefetch_ready
);

  // Land every read word in the prefetch buffer
  property p_prefetch_room;
    @(posedge clk) disable iff (!rst_n) read_pending_q |-> prefetch_ready;
  endproperty
  a_prefetch_room :
  assert property (p_prefetch_room);

endmodule
