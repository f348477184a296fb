// Range FFT testbench top

module tb_range_fft (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [1:0][3:0] ctx_log2_samples,
    input logic [1:0][9:0] ctx_range_scale,

    input  logic [1:0]       in_valid,
    output logic [1:0]       in_ready,
    input  logic [1:0][ 1:0] in_kind,
    input  logic [1:0]       in_ctx,
    input  logic [1:0][ 9:0] in_chirp,
    input  logic [1:0][ 3:0] in_slot_pos,
    input  logic [1:0][ 7:0] in_doppler_index,
    input  logic [1:0][ 3:0] in_rx,
    input  logic [1:0][ 9:0] in_index,
    input  logic [1:0]       in_first,
    input  logic [1:0]       in_last,
    input  logic [1:0][31:0] in_dc_mean,
    input  logic [1:0][31:0] in_sample,

    output logic [1:0]       out_valid,
    input  logic [1:0]       out_ready,
    output logic [1:0][ 1:0] out_kind,
    output logic [1:0]       out_ctx,
    output logic [1:0][ 9:0] out_chirp,
    output logic [1:0][ 3:0] out_slot_pos,
    output logic [1:0][ 7:0] out_doppler_index,
    output logic [1:0][ 3:0] out_rx,
    output logic [1:0][ 9:0] out_bin,
    output logic [1:0]       out_first,
    output logic [1:0]       out_last,
    output logic [1:0][23:0] out_re,
    output logic [1:0][23:0] out_im,

    output logic [1:0][1:0][3:0] sat_event_count,
    output logic                 idle,

    output logic [2:0] cover_events
);

  import hr_pkg::*;

  ingest_ctx_t [NumContexts-1:0] ctx_info;
  lane_t       [   NumLanes-1:0] lane_in;
  range_out_t  [   NumLanes-1:0] range_out;

  // Fill the context fields the range FFT reads
  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                   = '0;
      ctx_info[ctx].desc.log2_samples = ctx_log2_samples[ctx];
      ctx_info[ctx].desc.range_scale  = ctx_range_scale[ctx];
    end
  end

  // Pack and unpack the lane streams
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_in[lane].kind          = lane_kind_e'(in_kind[lane]);
      lane_in[lane].ctx           = in_ctx[lane];
      lane_in[lane].chirp         = in_chirp[lane];
      lane_in[lane].slot_pos      = in_slot_pos[lane];
      lane_in[lane].doppler_index = in_doppler_index[lane];
      lane_in[lane].rx            = in_rx[lane];
      lane_in[lane].index         = in_index[lane];
      lane_in[lane].first         = in_first[lane];
      lane_in[lane].last          = in_last[lane];
      lane_in[lane].capture       = 1'b0;
      lane_in[lane].dc_mean       = in_dc_mean[lane];
      lane_in[lane].sample        = in_sample[lane];
      out_kind[lane]              = range_out[lane].kind;
      out_ctx[lane]               = range_out[lane].ctx;
      out_chirp[lane]             = range_out[lane].chirp;
      out_slot_pos[lane]          = range_out[lane].slot_pos;
      out_doppler_index[lane]     = range_out[lane].doppler_index;
      out_rx[lane]                = range_out[lane].rx;
      out_bin[lane]               = range_out[lane].bin;
      out_first[lane]             = range_out[lane].first;
      out_last[lane]              = range_out[lane].last;
      out_re[lane]                = range_out[lane].value.re;
      out_im[lane]                = range_out[lane].value.im;
    end
  end

  hr_range_fft #(
      .LOG2_MAX(10)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .ctx_info       (ctx_info),
      .lane_in_valid  (in_valid),
      .lane_in_ready  (in_ready),
      .lane_in        (lane_in),
      .range_out_valid(out_valid),
      .range_out_ready(out_ready),
      .range_out      (range_out),
      .sat_event_count(sat_event_count),
      .idle           (idle)
  );

  // Flag the cases the testbench must reach
  // A netlist keeps none of these internal signals, so a gate-level run ties them low.
`ifdef HR_GATE_LEVEL
  assign cover_events = '0;
`else
  assign cover_events[0] = |{
      u_dut.g_path[1].u_path.lane_in_valid && !u_dut.g_path[1].u_path.in_is_sample &&
          !u_dut.g_path[1].u_path.marker_push_ready,
      u_dut.g_path[0].u_path.lane_in_valid && !u_dut.g_path[0].u_path.in_is_sample &&
          !u_dut.g_path[0].u_path.marker_push_ready};
  assign cover_events[1] = |{
      u_dut.g_path[1].u_path.marker_due && u_dut.g_path[1].u_path.core_out_valid,
      u_dut.g_path[0].u_path.marker_due && u_dut.g_path[0].u_path.core_out_valid};
  assign cover_events[2] = |{
      u_dut.g_path[1].u_path.lane_in_valid && u_dut.g_path[1].u_path.in_is_sample &&
          !u_dut.g_path[1].u_path.core_in_ready,
      u_dut.g_path[0].u_path.lane_in_valid && u_dut.g_path[0].u_path.in_is_sample &&
          !u_dut.g_path[0].u_path.core_in_ready};
`endif

endmodule
