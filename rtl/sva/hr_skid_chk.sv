// Skid buffer checker

module hr_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Hold the output until it is taken
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  // Stay closed from the second cycle of a reset or a clear, which takes effect at a clock edge
  property p_reset_closed;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !in_ready && !out_valid;
  endproperty
  a_reset_closed :
  assert property (p_reset_closed);

endmodule
