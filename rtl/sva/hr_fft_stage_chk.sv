// FFT butterfly stage checker

module hr_fft_stage_chk #(
    parameter int unsigned DELAY = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cfg_active,
    input logic                         butterfly_phase,
    input logic                         butterfly_accept,
    input logic                         delay_head_valid,
    input logic [$clog2(2 * DELAY)-1:0] count_q,
    input logic [$clog2(DELAY + 1)-1:0] pending_q
);

  // Find the delayed sample waiting when its partner arrives
  property p_head_ready;
    @(posedge clk) disable iff (!rst_n) butterfly_accept |-> delay_head_valid;
  endproperty
  a_head_ready :
  assert property (p_head_ready);

  // Pop a difference for every sample of the filling half, so none is left
  // when the butterfly half starts
  property p_drain_keeps_pace;
    @(posedge clk) disable iff (!rst_n) !butterfly_phase |-> 32'(pending_q) + 32'(count_q) <= DELAY;
  endproperty
  a_drain_keeps_pace :
  assert property (p_drain_keeps_pace);

  property p_butterfly_pending;
    @(posedge clk) disable iff (!rst_n) butterfly_phase |-> 32'(pending_q) == 32'(count_q) - DELAY;
  endproperty
  a_butterfly_pending :
  assert property (p_butterfly_pending);

  property p_pending_bound;
    @(posedge clk) disable iff (!rst_n) 32'(pending_q) <= DELAY;
  endproperty
  a_pending_bound :
  assert property (p_pending_bound);

  // Keep an unused stage empty
  property p_idle_when_unused;
    @(posedge clk) disable iff (!rst_n)
        !cfg_active |-> count_q == '0 && pending_q == '0 && !delay_head_valid;
  endproperty
  a_idle_when_unused :
  assert property (p_idle_when_unused);

endmodule
