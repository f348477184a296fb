// Doppler output buffer start checker

module hr_doppler_quiet_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       run_start,
    input logic [1:0] corner_full
);

  logic started_q;

  // Mark the first run since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (run_start) begin
      started_q <= 1'b1;
    end
  end

  // Fill no output half before the first run
  // The equivalence proof of mutant M30 assumes this, because the writer reads the spare base
  // only for a full half.
  a_empty_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> corner_full == '0);

endmodule
