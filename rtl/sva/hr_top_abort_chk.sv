// Abort broadcast checker

module hr_top_abort_chk #(
    parameter int unsigned UNITS = 13
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pready,
    input logic             pwrite,
    input logic             abort_request,
    input logic             abort_active,
    input logic [UNITS-1:0] unit_abort
);

  // Keep every unit's abort flop in step with the sequencer's
  // The memory port sorts write responses by its own copy, so a response in the cycle of the
  // CTRL.ABORT write counts as before the abort only while all copies agree.
  a_units_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) unit_abort == {UNITS{abort_active}});

  // Request the abort in the cycle its write completes
  a_request_at_write :
  assert property (@(posedge clk) disable iff (!rst_n) abort_request |-> pready && pwrite);

  a_request_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_request && !abort_active |=> abort_active);

endmodule
