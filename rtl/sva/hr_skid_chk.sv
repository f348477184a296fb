// Skid buffer checker

module hr_skid_chk (
    input logic clk,
    input logic rst_n,
    input logic in_ready
);

  // Stay closed from the second cycle of a reset or a clear, which takes effect at a clock edge
  property p_reset_closed;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !in_ready;
  endproperty
  a_reset_closed :
  assert property (p_reset_closed);

endmodule
