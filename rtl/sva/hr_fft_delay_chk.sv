// FFT delay line checker

module hr_fft_delay_chk #(
    parameter int unsigned DEPTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic push,
    input logic pop,
    input logic head_valid
);

  localparam int unsigned FillWidth = $clog2(DEPTH + 2) + 1;

  logic [FillWidth-1:0] fill_q;

  // Count words held, wherever they sit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (enable) begin
      fill_q <= fill_q + FillWidth'(push) - FillWidth'(pop);
    end
  end

  // Pop only a word that is there
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) enable && pop |-> head_valid;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);

  // Never hold more than one line of words
  property p_fill_bound;
    @(posedge clk) disable iff (!rst_n) 32'(fill_q) <= DEPTH;
  endproperty
  a_fill_bound :
  assert property (p_fill_bound);

  // Show a head whenever words are held
  property p_head_when_filled;
    @(posedge clk) disable iff (!rst_n) fill_q != '0 |-> ##[0:4] head_valid || !enable;
  endproperty
  a_head_when_filled :
  assert property (p_head_when_filled);

endmodule
