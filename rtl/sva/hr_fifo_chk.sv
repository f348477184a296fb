// FIFO checker

module hr_fifo_chk #(
    parameter int unsigned DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [$clog2(DEPTH+1)-1:0] fill_count
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Refuse pushes when full
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push_ready |-> fill_count < CountWidth'(DEPTH);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  // Offer nothing when empty
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) pop_valid |-> fill_count != '0;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);

  // Count every transfer
  property p_count_step;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> fill_count == $past(
        fill_count
    ) + CountWidth'($past(
        push_fire
    )) - CountWidth'($past(
        pop_fire
    ));
  endproperty
  a_count_step :
  assert property (p_count_step);

  // Stay closed from the second cycle of a reset or a clear, which takes effect at a clock edge
  property p_reset_closed;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !push_ready && fill_count == '0;
  endproperty
  a_reset_closed :
  assert property (p_reset_closed);

endmodule
