// Chirp aligner testbench top

module hr_aligner_tb
  import hr_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX = hr_pkg::RangeLenMax
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Context fields used by the aligner
    input logic [NumContexts-1:0][     TxWidth-1:0] ctx_tx_count,
    input logic [NumContexts-1:0][Log2LenWidth-1:0] ctx_log2_doppler,
    input logic [NumContexts-1:0][Log2LenWidth-1:0] ctx_log2_samples,
    input logic [NumContexts-1:0][            19:0] ctx_chirp_timeout,
    input logic [NumContexts-1:0][            23:0] ctx_frame_timeout,
    input logic [NumContexts-1:0][  ChirpWidth-1:0] ctx_raw_first,
    input logic [NumContexts-1:0][             4:0] ctx_raw_count,
    input logic [NumContexts-1:0]                   ctx_buffer_b,
    input logic [NumContexts-1:0]                   ctx_open,
    input logic [NumContexts-1:0][    ChirpWidth:0] ctx_trigger_count,
    input logic [NumContexts-1:0]                   ctx_open_pulse,
    input logic                                     chirp_trigger,

    // Fragment beats
    input  logic [NumMmic-1:0]                   frag_valid,
    output logic [NumMmic-1:0]                   frag_ready,
    input  logic [NumMmic-1:0][             1:0] frag_kind,
    input  logic [NumMmic-1:0][ContextWidth-1:0] frag_ctx,
    input  logic [NumMmic-1:0][  ChirpWidth-1:0] frag_chirp,
    input  logic [NumMmic-1:0]                   frag_good,
    input  logic [NumMmic-1:0][ StreamWidth-1:0] frag_data,
    input  logic [NumMmic-1:0][  StampWidth-1:0] frag_stamp,
    input  logic [NumMmic-1:0][  StampWidth-1:0] frag_oldest_stamp,

    // Lanes
    output logic [NumLanes-1:0]                       lane_valid,
    input  logic [NumLanes-1:0]                       lane_ready,
    output logic [NumLanes-1:0][                 1:0] lane_kind,
    output logic [NumLanes-1:0][    ContextWidth-1:0] lane_ctx,
    output logic [NumLanes-1:0][      ChirpWidth-1:0] lane_chirp,
    output logic [NumLanes-1:0][    SlotPosWidth-1:0] lane_slot_pos,
    output logic [NumLanes-1:0][    DopplerWidth-1:0] lane_doppler_index,
    output logic [NumLanes-1:0][         RxWidth-1:0] lane_rx,
    output logic [NumLanes-1:0][SampleIndexWidth-1:0] lane_index,
    output logic [NumLanes-1:0]                       lane_first,
    output logic [NumLanes-1:0]                       lane_last,
    output logic [NumLanes-1:0]                       lane_capture,
    output logic [NumLanes-1:0][                31:0] lane_dc_mean,
    output logic [NumLanes-1:0][                31:0] lane_sample,

    // Fragment map writes and read ports
    output logic                  map_write_valid,
    output logic                  map_write_buffer,
    output logic [ChirpWidth-1:0] map_write_chirp,
    output logic [   NumMmic-1:0] map_write_bits,
    input  logic                  doppler_read_enable,
    input  logic                  doppler_read_buffer,
    input  logic [ChirpWidth-1:0] doppler_read_chirp,
    output logic [   NumMmic-1:0] doppler_read_bits,
    input  logic                  report_read_enable,
    input  logic                  report_read_buffer,
    input  logic [           6:0] report_read_word,
    output logic [          31:0] report_read_data,

    // Counter pulses
    output logic                                      chirp_closed,
    output logic                                      chirp_missing,
    output logic                                      chirp_empty,
    output logic [     MmicWidth:0]                   missing_count,
    output logic [ContextWidth-1:0]                   chirp_ctx,
    output logic [     NumMmic-1:0]                   late_fragment,
    output logic [     NumMmic-1:0][ContextWidth-1:0] late_ctx,
    output logic                                      ctx_end,
    output logic [ContextWidth-1:0]                   ctx_end_ctx,

    // Arrival-time logs and skew histograms
    input  logic [             4:0]       skew_shift,
    input  logic [             3:0]       read_index,
    output logic [     NumMmic-1:0][31:0] arrival_data,
    output logic [     NumMmic-1:0][31:0] histogram_data,
    output logic [     NumMmic-1:0][ 4:0] arrival_pointer,
    output logic                          offset_valid,
    output logic [ContextWidth-1:0]       offset_ctx,
    output logic [     NumMmic-1:0]       offset_joined,

    // Closes held back by a full readout queue, for the timing allowance of the model
    output logic close_blocked
);

  // Offsets themselves are checked through the logs
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    NumMmic-1:0][StampWidth-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */

  ingest_ctx_t [NumContexts-1:0]                 ctx_info;
  frag_beat_t  [    NumMmic-1:0]                 frag_beat;
  lane_t       [   NumLanes-1:0]                 lane_data;
  logic                                          map_limit_valid;
  logic                                          map_limit_buffer;
  logic        [   ChirpWidth:0]                 map_limit_chirps;

  // Build the context records
  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                    = '0;
      ctx_info[ctx].open               = ctx_open[ctx];
      ctx_info[ctx].cube_tag           = ctx_buffer_b[ctx] ? TagCubeB : TagCubeA;
      ctx_info[ctx].trigger_count      = ctx_trigger_count[ctx];
      ctx_info[ctx].desc.tx_count      = ctx_tx_count[ctx];
      ctx_info[ctx].desc.log2_doppler  = ctx_log2_doppler[ctx];
      ctx_info[ctx].desc.log2_samples  = ctx_log2_samples[ctx];
      ctx_info[ctx].desc.chirp_timeout = ctx_chirp_timeout[ctx];
      ctx_info[ctx].desc.frame_timeout = ctx_frame_timeout[ctx];
      ctx_info[ctx].desc.raw_first     = ctx_raw_first[ctx];
      ctx_info[ctx].desc.raw_count     = ctx_raw_count[ctx];
    end
  end

  // Pack the fragment beats
  always_comb begin
    for (int port = 0; port < NumMmic; port++) begin
      frag_beat[port].kind  = beat_kind_e'(frag_kind[port]);
      frag_beat[port].ctx   = frag_ctx[port];
      frag_beat[port].chirp = frag_chirp[port];
      frag_beat[port].good  = frag_good[port];
      frag_beat[port].data  = frag_data[port];
      frag_beat[port].stamp = frag_stamp[port];
    end
  end

  hr_aligner #(
      .NUM_MMIC     (NumMmic),
      .RANGE_LEN_MAX(RANGE_LEN_MAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .discard          (discard),
      .ctx_info         (ctx_info),
      .ctx_open_pulse   (ctx_open_pulse),
      .chirp_trigger    (chirp_trigger),
      .frag_valid       (frag_valid),
      .frag_ready       (frag_ready),
      .frag_beat        (frag_beat),
      .frag_oldest_stamp(frag_oldest_stamp),
      .lane_valid       (lane_valid),
      .lane_ready       (lane_ready),
      .lane_data        (lane_data),
      .map_write_valid  (map_write_valid),
      .map_write_buffer (map_write_buffer),
      .map_write_chirp  (map_write_chirp),
      .map_write_bits   (map_write_bits),
      .map_limit_valid  (map_limit_valid),
      .map_limit_buffer (map_limit_buffer),
      .map_limit_chirps (map_limit_chirps),
      .chirp_closed     (chirp_closed),
      .chirp_missing    (chirp_missing),
      .chirp_empty      (chirp_empty),
      .missing_count    (missing_count),
      .chirp_ctx        (chirp_ctx),
      .late_fragment    (late_fragment),
      .late_ctx         (late_ctx),
      .ctx_end          (ctx_end),
      .ctx_end_ctx      (ctx_end_ctx),
      .skew_shift       (skew_shift),
      .offset_valid     (offset_valid),
      .offset_ctx       (offset_ctx),
      .offset_joined    (offset_joined),
      .offset           (offset),
      .read_index       (read_index),
      .arrival_data     (arrival_data),
      .histogram_data   (histogram_data),
      .arrival_pointer  (arrival_pointer)
  );

  hr_frag_map u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .map_write_valid    (map_write_valid),
      .map_write_buffer   (map_write_buffer),
      .map_write_chirp    (map_write_chirp),
      .map_write_bits     (map_write_bits),
      .map_limit_valid    (map_limit_valid),
      .map_limit_buffer   (map_limit_buffer),
      .map_limit_chirps   (map_limit_chirps),
      .doppler_read_enable(doppler_read_enable),
      .doppler_read_buffer(doppler_read_buffer),
      .doppler_read_chirp (doppler_read_chirp),
      .doppler_read_bits  (doppler_read_bits),
      .report_read_enable (report_read_enable),
      .report_read_buffer (report_read_buffer),
      .report_read_word   (report_read_word),
      .report_read_data   (report_read_data)
  );

  // Unpack the lanes
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_kind[lane]          = lane_data[lane].kind;
      lane_ctx[lane]           = lane_data[lane].ctx;
      lane_chirp[lane]         = lane_data[lane].chirp;
      lane_slot_pos[lane]      = lane_data[lane].slot_pos;
      lane_doppler_index[lane] = lane_data[lane].doppler_index;
      lane_rx[lane]            = lane_data[lane].rx;
      lane_index[lane]         = lane_data[lane].index;
      lane_first[lane]         = lane_data[lane].first;
      lane_last[lane]          = lane_data[lane].last;
      lane_capture[lane]       = lane_data[lane].capture;
      lane_dc_mean[lane]       = lane_data[lane].dc_mean;
      lane_sample[lane]        = lane_data[lane].sample;
    end
  end

  assign close_blocked = u_dut.u_builder.close_want && !u_dut.u_builder.close_fire;

endmodule
