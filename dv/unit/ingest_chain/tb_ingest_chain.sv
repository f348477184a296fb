// Ingest chain testbench top

module tb_ingest_chain (
    input logic clk,
    input logic rst_n,

    input logic [1:0][ 3:0] ctx_log2_samples,
    input logic [1:0][ 9:0] ctx_kept_bins,
    input logic [1:0][ 3:0] ctx_tx_count,
    input logic [1:0][ 3:0] ctx_log2_doppler,
    input logic [1:0][ 9:0] ctx_range_scale,
    input logic [1:0][ 3:0] ctx_range_shift,
    input logic [1:0]       ctx_window_bank,
    input logic [1:0]       ctx_cal_bank,
    input logic [1:0][27:0] ctx_cube_base,
    input logic [1:0][ 5:0] ctx_cube_tag,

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

    input  logic        table_req_valid,
    output logic        table_req_ready,
    input  logic [ 2:0] table_req_id,
    input  logic        table_req_bank,
    input  logic        table_req_write,
    input  logic [ 9:0] table_req_index,
    input  logic [31:0] table_req_data,
    output logic        table_rsp_valid,
    output logic [31:0] table_rsp_data,

    output logic        wr_cmd_valid,
    input  logic        wr_cmd_ready,
    output logic [39:0] wr_cmd_address,
    output logic [ 7:0] wr_cmd_beats_minus_one,
    output logic [ 5:0] wr_cmd_tag,

    output logic         wr_beat_valid,
    input  logic         wr_beat_ready,
    output logic [255:0] wr_beat_data,
    output logic         wr_beat_last,

    output logic       tag_close_valid,
    output logic [5:0] tag_close_tag,
    output logic       tag_close_ctx,

    output logic [1:0]           cal_saturation,
    output logic [1:0]           cal_saturation_ctx,
    output logic [1:0][1:0][3:0] fft_saturation,
    output logic [1:0]           cube_saturation,
    output logic [1:0]           cube_saturation_ctx,
    output logic [1:0]           fft_enable,
    output logic [3:0]           cover_events
);

  import hr_pkg::*;

  ingest_ctx_t [NumContexts-1:0] ctx_info;
  lane_t       [   NumLanes-1:0] lane_in;
  table_req_t                    table_req;

  logic        [   NumLanes-1:0] conditioned_valid;
  logic        [   NumLanes-1:0] conditioned_ready;
  lane_t       [   NumLanes-1:0] conditioned;
  logic        [   NumLanes-1:0] spectrum_valid;
  logic        [   NumLanes-1:0] spectrum_ready;
  range_out_t  [   NumLanes-1:0] spectrum;
  wr_cmd_t                       wr_cmd;
  wr_beat_t                      wr_beat;

  // Fill the context fields the ingest chain reads
  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                        = '0;
      ctx_info[ctx].open                   = 1'b1;
      ctx_info[ctx].cube_base              = ctx_cube_base[ctx];
      ctx_info[ctx].cube_tag               = ctx_cube_tag[ctx];
      ctx_info[ctx].desc.log2_samples      = ctx_log2_samples[ctx];
      ctx_info[ctx].desc.kept_bins         = ctx_kept_bins[ctx];
      ctx_info[ctx].desc.tx_count          = ctx_tx_count[ctx];
      ctx_info[ctx].desc.log2_doppler      = ctx_log2_doppler[ctx];
      ctx_info[ctx].desc.range_scale       = ctx_range_scale[ctx];
      ctx_info[ctx].desc.range_shift       = ctx_range_shift[ctx];
      ctx_info[ctx].desc.bank_range_window = ctx_window_bank[ctx];
      ctx_info[ctx].desc.bank_rx_cal       = ctx_cal_bank[ctx];
    end
  end

  // Pack the lane inputs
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
    end
  end

  assign table_req.table_id = table_e'(table_req_id);
  assign table_req.bank     = table_req_bank;
  assign table_req.write    = table_req_write;
  assign table_req.index    = table_req_index;
  assign table_req.data     = table_req_data;

  // The detector stays off here and has its own test
  /* verilator lint_off PINCONNECTEMPTY */
  hr_conditioner #(
      .RANGE_LEN_MAX(1024)
  ) u_conditioner (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (1'b0),
      .ctx_info       (ctx_info),
      .lane_in_valid  (in_valid),
      .lane_in_ready  (in_ready),
      .lane_in        (lane_in),
      .lane_out_valid (conditioned_valid),
      .lane_out_ready (conditioned_ready),
      .lane_out       (conditioned),
      .cal_saturation (cal_saturation),
      .event_ctx      (cal_saturation_ctx),
      .flag_event     (),
      .flag_adc_event (),
      .table_req_valid(table_req_valid),
      .table_req_ready(table_req_ready),
      .table_req      (table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_data (table_rsp_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  hr_range_fft #(
      .LOG2_MAX(10)
  ) u_range_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (1'b0),
      .idle           (),
      .ctx_info       (ctx_info),
      .lane_in_valid  (conditioned_valid),
      .lane_in_ready  (conditioned_ready),
      .lane_in        (conditioned),
      .range_out_valid(spectrum_valid),
      .range_out_ready(spectrum_ready),
      .range_out      (spectrum),
      .sat_event_count(fft_saturation)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Raw capture has its own test, so its tap stays idle here
  /* verilator lint_off PINCONNECTEMPTY */
  hr_cube_writer #(
      .KEPT_BINS_MAX(512)
  ) u_cube_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (1'b0),
      .ctx_info             (ctx_info),
      .range_in_valid       (spectrum_valid),
      .range_in_ready       (spectrum_ready),
      .range_in             (spectrum),
      .wr_cmd_valid         (wr_cmd_valid),
      .wr_cmd_ready         (wr_cmd_ready),
      .wr_cmd               (wr_cmd),
      .wr_beat_valid        (wr_beat_valid),
      .wr_beat_ready        (wr_beat_ready),
      .wr_beat              (wr_beat),
      .tag_close_valid      (tag_close_valid),
      .tag_close_tag        (tag_close_tag),
      .tag_close_ctx        (tag_close_ctx),
      .saturation           (cube_saturation),
      .saturation_ctx       (cube_saturation_ctx),
      .lanes_idle           (),
      .raw_tap_valid        ('0),
      .raw_tap              (lane_in),
      .raw_wr_cmd_valid     (),
      .raw_wr_cmd_ready     (1'b1),
      .raw_wr_cmd           (),
      .raw_wr_beat_valid    (),
      .raw_wr_beat_ready    (1'b1),
      .raw_wr_beat          (),
      .raw_tag_close_valid  (),
      .raw_tag_close_tag    (),
      .raw_incomplete       (),
      .raw_incomplete_event (),
      .raw_buffer_incomplete()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wr_cmd_address = wr_cmd.address;
  assign wr_cmd_beats_minus_one = wr_cmd.beats_minus_one;
  assign wr_cmd_tag = wr_cmd.tag;
  assign wr_beat_data = wr_beat.data;
  assign wr_beat_last = wr_beat.last;

  // Expose the core enables for the throughput measurement
  assign fft_enable[0] = u_range_fft.g_path[0].u_path.enable;
  assign fft_enable[1] = u_range_fft.g_path[1].u_path.enable;

  // Flag the cases the testbench must reach
  assign cover_events[0] = |(spectrum_valid & ~spectrum_ready);
  assign cover_events[1] = u_cube_writer.end_frame_seen_q[0] != u_cube_writer.end_frame_seen_q[1];
  assign cover_events[2] = !u_cube_writer.issue_in_ready && (u_cube_writer.row_request != '0);
  assign cover_events[3] = u_cube_writer.close_push && (u_cube_writer.row_request != '0);

endmodule
