// Range FFT

module hr_range_fft #(
    parameter int unsigned LOG2_MAX = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input hr_pkg::ingest_ctx_t [hr_pkg::NumContexts-1:0] ctx_info,

    input  logic          [hr_pkg::NumLanes-1:0] lane_in_valid,
    output logic          [hr_pkg::NumLanes-1:0] lane_in_ready,
    input  hr_pkg::lane_t [hr_pkg::NumLanes-1:0] lane_in,

    output logic               [hr_pkg::NumLanes-1:0] range_out_valid,
    input  logic               [hr_pkg::NumLanes-1:0] range_out_ready,
    output hr_pkg::range_out_t [hr_pkg::NumLanes-1:0] range_out,

    output logic [hr_pkg::NumLanes-1:0][hr_pkg::NumContexts-1:0][3:0] sat_event_count,
    output logic                                                      idle
);

  import hr_pkg::*;

  logic [NumContexts-1:0][Log2LenWidth-1:0] ctx_log2_samples;
  logic [NumContexts-1:0][    LOG2_MAX-1:0] ctx_range_scale;
  logic [   NumLanes-1:0]                   path_idle;

  // Register the flush
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                     flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Pick the length and schedule of each context
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_config
    assign ctx_log2_samples[ctx] = ctx_info[ctx].desc.log2_samples;
    assign ctx_range_scale[ctx]  = ctx_info[ctx].desc.range_scale[LOG2_MAX-1:0];
  end

  // Run one core per lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_path
    hr_range_fft_path #(
        .LOG2_MAX(LOG2_MAX)
    ) u_path (
        .clk             (clk),
        .rst_n           (rst_n),
        .flush           (flush_q),
        .ctx_log2_samples(ctx_log2_samples),
        .ctx_range_scale (ctx_range_scale),
        .lane_in_valid   (lane_in_valid[lane]),
        .lane_in_ready   (lane_in_ready[lane]),
        .lane_in         (lane_in[lane]),
        .range_out_valid (range_out_valid[lane]),
        .range_out_ready (range_out_ready[lane]),
        .range_out       (range_out[lane]),
        .sat_event_count (sat_event_count[lane]),
        .idle            (path_idle[lane])
    );
  end

  assign idle = &path_idle;

endmodule
