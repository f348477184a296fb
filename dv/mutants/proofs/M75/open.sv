// Builder open check for the M75 proof

module hr_aligner_builder_open #(
    parameter int unsigned NUM_MMIC = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cur_valid_q,
    input logic [NUM_MMIC-1:0] wants_open
);

  // Want no open while no frame is current
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (cur_valid_q || wants_open == '0);
    end
  end

endmodule

bind hr_aligner_builder hr_aligner_builder_open #(
    .NUM_MMIC(NUM_MMIC)
) u_open (
    .*
);
