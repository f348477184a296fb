// Output buffer rule of the whole Doppler engine, for the M30 proof

module hr_doppler_quiet_engine (
    input logic       clk,
    input logic       rst_n,
    input logic       abort_active_q,
    input logic       run_start,
    input logic       rd_cmd_valid,
    input logic       rd_cmd_ready,
    input logic       rd_beat_valid,
    input logic [1:0] corner_writer_full
);

  logic init_q = 1'b1;
  logic started_q;
  logic asked_q;

  // Start in reset, then let reset come at any time
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Mark the first run and the first read command since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      asked_q   <= 1'b0;
    end else begin
      if (run_start) begin
        started_q <= 1'b1;
      end
      if (rd_cmd_valid && rd_cmd_ready) begin
        asked_q <= 1'b1;
      end
    end
  end

  // Take no read beat before the first read command, as the memory port does
  always_comb begin
    if (rst_n && !abort_active_q && !asked_q) begin
      assume (!rd_beat_valid);
    end
  end

  // Hold both halves empty until the first run
  always_ff @(posedge clk) begin
    if (rst_n && !started_q) begin
      assert (corner_writer_full == '0);
    end
  end

endmodule

bind hr_doppler hr_doppler_quiet_engine u_quiet_engine (
    .clk               (clk),
    .rst_n             (rst_n),
    .abort_active_q    (abort_active_q),
    .run_start         (run_start),
    .rd_cmd_valid      (rd_cmd_valid),
    .rd_cmd_ready      (rd_cmd_ready),
    .rd_beat_valid     (rd_beat_valid),
    .corner_writer_full(corner_writer_full)
);
