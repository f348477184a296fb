// Weighted round-robin checker

module hr_mem_port_wrr_chk
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned BALANCE_WIDTH = WeightWidth + BeatsWidth
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  WeightWidth-1:0] first_weight,
    input logic [  WeightWidth-1:0] second_weight,
    input logic                     weight_change,
    input logic [BALANCE_WIDTH-1:0] balance
);

  localparam int unsigned BoundWidth = BALANCE_WIDTH + 1;

  logic [BoundWidth-1:0] bound;

  // Bound the balance by one burst of the longest length at both weights
  // A balance carried over a weight change is cleared in the next cycle, so it is not checked then.
  assign bound = (BoundWidth'(first_weight) + BoundWidth'(second_weight)) *
      BoundWidth'(MaxBurstBeats);

  a_balance_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !weight_change |-> BoundWidth'(balance) < bound);

endmodule
