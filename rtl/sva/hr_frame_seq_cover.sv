// Frame sequencer cover points

module hr_frame_seq_cover
  import hr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumContexts-1:0] ctx_open
);

  // Both ingest contexts open at once
  c_both_contexts_open :
  cover property (@(posedge clk) disable iff (!rst_n) &ctx_open);

endmodule
