// Raw capture testbench top

module tb_cube_writer (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [1:0][ 3:0] ctx_log2_samples,
    input logic [1:0][27:0] ctx_raw_address,
    input logic [1:0][ 9:0] ctx_raw_first,
    input logic [1:0][ 5:0] ctx_cube_tag,
    input logic [1:0][27:0] ctx_cube_base,
    input logic [1:0][ 9:0] ctx_kept_bins,

    input  logic [1:0]       range_valid,
    output logic [1:0]       range_ready,
    input  logic [1:0][ 1:0] range_kind,
    input  logic [1:0]       range_ctx,
    input  logic [1:0][ 3:0] range_rx,
    input  logic [1:0][ 9:0] range_bin,
    input  logic [1:0]       range_last,
    input  logic [1:0][23:0] range_re,
    input  logic [1:0][23:0] range_im,

    output logic         cube_cmd_valid,
    input  logic         cube_cmd_ready,
    output logic [ 39:0] cube_cmd_address,
    output logic         cube_beat_valid,
    input  logic         cube_beat_ready,
    output logic [255:0] cube_beat_data,
    output logic         cube_beat_last,
    output logic         cube_close_valid,

    input logic [1:0]       in_valid,
    input logic [1:0][ 1:0] in_kind,
    input logic [1:0]       in_ctx,
    input logic [1:0][ 9:0] in_chirp,
    input logic [1:0][ 3:0] in_rx,
    input logic [1:0][ 9:0] in_index,
    input logic [1:0]       in_first,
    input logic [1:0]       in_last,
    input logic [1:0]       in_capture,
    input logic [1:0][31:0] in_sample,

    output logic        raw_cmd_valid,
    input  logic        raw_cmd_ready,
    output logic [39:0] raw_cmd_address,
    output logic [ 7:0] raw_cmd_beats_minus_one,
    output logic [ 5:0] raw_cmd_tag,

    output logic         raw_beat_valid,
    input  logic         raw_beat_ready,
    output logic [255:0] raw_beat_data,
    output logic         raw_beat_last,

    output logic       raw_tag_close,
    output logic [5:0] raw_tag_close_tag,

    output logic [15:0] raw_incomplete,
    output logic        raw_incomplete_event,
    output logic [ 1:0] raw_buffer_incomplete,
    output logic        lanes_idle,
    output logic [ 2:0] cover_events
);

  import hr_pkg::*;

  ingest_ctx_t [NumContexts-1:0] ctx_info;
  lane_t       [   NumLanes-1:0] tap;
  range_out_t  [   NumLanes-1:0] range_in;
  wr_cmd_t                       cube_cmd;
  wr_beat_t                      cube_beat;
  wr_cmd_t                       raw_cmd;
  wr_beat_t                      raw_beat;

  // Fill the context fields the raw writer reads
  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                   = '0;
      ctx_info[ctx].open              = 1'b1;
      ctx_info[ctx].cube_tag          = ctx_cube_tag[ctx];
      ctx_info[ctx].desc.log2_samples = ctx_log2_samples[ctx];
      ctx_info[ctx].desc.kept_bins    = ctx_kept_bins[ctx];
      ctx_info[ctx].desc.tx_count     = TxWidth'(1);
      ctx_info[ctx].desc.log2_doppler = Log2LenWidth'(4);
      ctx_info[ctx].desc.raw_address  = ctx_raw_address[ctx];
      ctx_info[ctx].desc.raw_first    = ctx_raw_first[ctx];
      ctx_info[ctx].cube_base         = ctx_cube_base[ctx];
    end
  end

  // Pack the lane items
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      tap[lane]         = '0;
      tap[lane].kind    = lane_kind_e'(in_kind[lane]);
      tap[lane].ctx     = in_ctx[lane];
      tap[lane].chirp   = in_chirp[lane];
      tap[lane].rx      = in_rx[lane];
      tap[lane].index   = in_index[lane];
      tap[lane].first   = in_first[lane];
      tap[lane].last    = in_last[lane];
      tap[lane].capture = in_capture[lane];
      tap[lane].sample  = in_sample[lane];
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      range_in[lane]          = '0;
      range_in[lane].kind     = lane_kind_e'(range_kind[lane]);
      range_in[lane].ctx      = range_ctx[lane];
      range_in[lane].rx       = range_rx[lane];
      range_in[lane].bin      = range_bin[lane];
      range_in[lane].last     = range_last[lane];
      range_in[lane].value.re = range_re[lane];
      range_in[lane].value.im = range_im[lane];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hr_cube_writer #(
      .KEPT_BINS_MAX(512)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .ctx_info             (ctx_info),
      .range_in_valid       (range_valid),
      .range_in_ready       (range_ready),
      .range_in             (range_in),
      .wr_cmd_valid         (cube_cmd_valid),
      .wr_cmd_ready         (cube_cmd_ready),
      .wr_cmd               (cube_cmd),
      .wr_beat_valid        (cube_beat_valid),
      .wr_beat_ready        (cube_beat_ready),
      .wr_beat              (cube_beat),
      .tag_close_valid      (cube_close_valid),
      .tag_close_tag        (),
      .tag_close_ctx        (),
      .saturation           (),
      .saturation_ctx       (),
      .lanes_idle           (lanes_idle),
      .raw_tap_valid        (in_valid),
      .raw_tap              (tap),
      .raw_wr_cmd_valid     (raw_cmd_valid),
      .raw_wr_cmd_ready     (raw_cmd_ready),
      .raw_wr_cmd           (raw_cmd),
      .raw_wr_beat_valid    (raw_beat_valid),
      .raw_wr_beat_ready    (raw_beat_ready),
      .raw_wr_beat          (raw_beat),
      .raw_tag_close_valid  (raw_tag_close),
      .raw_tag_close_tag    (raw_tag_close_tag),
      .raw_incomplete       (raw_incomplete),
      .raw_incomplete_event (raw_incomplete_event),
      .raw_buffer_incomplete(raw_buffer_incomplete)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cube_cmd_address = cube_cmd.address;
  assign cube_beat_data = cube_beat.data;
  assign cube_beat_last = cube_beat.last;
  assign raw_cmd_address = raw_cmd.address;
  assign raw_cmd_beats_minus_one = raw_cmd.beats_minus_one;
  assign raw_cmd_tag = raw_cmd.tag;
  assign raw_beat_data = raw_beat.data;
  assign raw_beat_last = raw_beat.last;

  // Flag the cases the testbench must reach
  // A netlist keeps none of these internal signals, so a gate-level run ties them low.
`ifdef HR_GATE_LEVEL
  assign cover_events = '0;
`else
  assign cover_events[0] = u_dut.u_raw.g_lane[0].u_lane.zero_push &&
      u_dut.u_raw.g_lane[0].u_lane.eof_push;
  assign cover_events[1] = u_dut.u_raw.g_lane[1].u_lane.item_truncate;
  assign cover_events[2] = u_dut.u_raw.grant && u_dut.u_raw.data_ready == 2'b11;
`endif

endmodule
