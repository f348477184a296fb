// Doppler FFT paths

module hr_doppler_transform
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned LOG2_MAX = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           enable,
    input  logic           [          3:0] cfg_log2_doppler,
    input  logic           [ LOG2_MAX-1:0] cfg_scale,
    input  logic                           feed_valid,
    output logic                           feed_ready,
    input  feed_t                          feed_data,
    output logic                           fft_valid,
    output logic                           fft_first,
    output logic                           fft_last,
    output logic           [ LOG2_MAX-1:0] fft_bin,
    output cplx24_t        [PathCount-1:0] fft_data,
    output transform_tag_t                 fft_tag,
    output logic           [          4:0] fft_sat_count
);

  localparam int unsigned TransformTagWidth = $bits(transform_tag_t);

  logic                            skid_valid;
  logic                            skid_ready;
  feed_t                           skid_data;
  logic    [                  3:0] path_sat_count [PathCount];
  cplx24_t [        PathCount-1:0] bank_in_data;
  logic                            bank_ready;
  logic                            bank_valid;
  logic                            bank_first;
  logic                            bank_last;
  logic    [         LOG2_MAX-1:0] bank_bin;
  logic    [TransformTagWidth-1:0] bank_tag;
  logic    [      4*PathCount-1:0] bank_sat_count;
  // The paths share the control outputs of one core, shown per path to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [        PathCount-1:0] path_ready;
  logic    [        PathCount-1:0] path_valid;
  logic    [        PathCount-1:0] path_first;
  logic    [        PathCount-1:0] path_last;
  logic    [         LOG2_MAX-1:0] path_bin       [PathCount];
  logic    [TransformTagWidth-1:0] path_tag       [PathCount];
  /* verilator lint_on UNUSEDSIGNAL */

  // Decouple the feeder from the FFT input handshake
  hr_skid #(
      .WIDTH($bits(feed_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (feed_valid),
      .in_ready (feed_ready),
      .in_data  (feed_data),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  // Run both paths in lockstep in one core, with one control and one twiddle generator
  assign skid_ready = bank_ready && enable;

  for (genvar path = 0; path < PathCount; path++) begin : g_path
    assign bank_in_data[path].re = FftDataWidth'(skid_data.sample[path].i);
    assign bank_in_data[path].im = FftDataWidth'(skid_data.sample[path].q);
    assign path_ready[path] = bank_ready;
    assign path_valid[path] = bank_valid;
    assign path_first[path] = bank_first;
    assign path_last[path] = bank_last;
    assign path_bin[path] = bank_bin;
    assign path_tag[path] = bank_tag;
    assign path_sat_count[path] = bank_sat_count[4*path+:4];
  end

  hr_fft_sdf #(
      .LOG2_MAX (LOG2_MAX),
      .TAG_WIDTH(TransformTagWidth),
      .LANES    (PathCount)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .enable         (enable),
      .cfg_log2_len   (cfg_log2_doppler),
      .cfg_scale      (cfg_scale),
      .in_valid       (skid_valid),
      .in_ready       (bank_ready),
      .in_first       (skid_data.first),
      .in_data        (bank_in_data),
      .in_tag         (skid_data.tag),
      .in_context     (1'b0),
      .out_valid      (bank_valid),
      .out_first      (bank_first),
      .out_last       (bank_last),
      .out_bin        (bank_bin),
      .out_data       (fft_data),
      .out_tag        (bank_tag),
      .sat_event_count(bank_sat_count)
  );

  // Take control from path 0
  assign fft_valid = path_valid[0];
  assign fft_first = path_first[0];
  assign fft_last = path_last[0];
  assign fft_bin = path_bin[0];
  assign fft_tag = path_tag[0];
  assign fft_sat_count = 5'(path_sat_count[0]) + 5'(path_sat_count[1]);

endmodule
