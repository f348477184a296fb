// Output buffer assumption for the M30 proof

module hr_doppler_quiet (
    input logic       clk,
    input logic       rst_n,
    input logic       run_start,
    input logic [1:0] corner_writer_full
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

  // Hold both halves empty until then, as the output corner turn does
  always_comb begin
    if (rst_n && !started_q) begin
      assume (corner_writer_full == '0);
    end
  end

endmodule

bind hr_doppler hr_doppler_quiet u_quiet (
    .clk               (clk),
    .rst_n             (rst_n),
    .run_start         (run_start),
    .corner_writer_full(corner_writer_full)
);
