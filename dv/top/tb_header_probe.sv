// Aligner header probe of the top-level testbench

module tb_header_probe
  import hr_pkg::*;
#(
    parameter int unsigned NUM_MMIC = hr_pkg::NumMmic
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic       [NUM_MMIC-1:0] frag_valid,
    input logic       [NUM_MMIC-1:0] frag_ready,
    input frag_beat_t [NUM_MMIC-1:0] frag_beat
);

  import "DPI-C" function void tb_header_cycle(
    input int chirp,
    input int ports
  );

  logic [  NUM_MMIC-1:0] header_fire;
  logic [  NUM_MMIC-1:0] shared;
  logic [ChirpWidth-1:0] shared_chirp;

  // Mark the headers of one chirp that the aligner takes in the same cycle with different stamps
  always_comb begin
    shared = '0;
    shared_chirp = '0;
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      header_fire[mmic] = frag_valid[mmic] && frag_ready[mmic] && frag_beat[mmic].kind == BeatHeader;
    end
    for (int first = 0; first < NUM_MMIC; first++) begin
      for (int second = first + 1; second < NUM_MMIC; second++) begin
        if (header_fire[first] && header_fire[second] &&
            frag_beat[first].ctx == frag_beat[second].ctx &&
            frag_beat[first].chirp == frag_beat[second].chirp &&
            frag_beat[first].stamp != frag_beat[second].stamp) begin
          shared[first]  = 1'b1;
          shared[second] = 1'b1;
          shared_chirp   = frag_beat[first].chirp;
        end
      end
    end
  end

  // Hand each such cycle to the testbench
  always_ff @(posedge clk) begin
    if (rst_n && shared != '0) begin
      tb_header_cycle(32'(shared_chirp), 32'(shared));
    end
  end

endmodule

bind hr_aligner tb_header_probe #(
    .NUM_MMIC(NUM_MMIC)
) u_tb_header_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .frag_valid(frag_valid),
    .frag_ready(frag_ready),
    .frag_beat (frag_beat)
);
