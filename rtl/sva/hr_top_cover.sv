// Top-level cover points

module hr_top_cover
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX   = 1024,
    parameter int unsigned KEPT_BINS_MAX   = 512,
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned TX_MAX          = 12,
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    parameter int unsigned TABLE_COUNT     = 5
) (
    input logic clk,
    input logic rst_n,

    // Descriptor loads and the post stage
    input logic                    load,
    input logic [Log2LenWidth-1:0] load_log2_samples,
    input logic [   KeptWidth-1:0] load_kept_bins,
    input logic [Log2LenWidth-1:0] load_log2_doppler,
    input logic [     TxWidth-1:0] load_tx_count,
    input logic [Log2LenWidth-1:0] load_log2_azimuth,
    input logic                    post_sizes_differ,
    input logic                    doppler_busy,
    input logic                    post_busy,
    input logic [ NumContexts-1:0] ctx_open,
    input logic                    abort_request,
    input logic                    abort_active,
    input logic                    frame_done,
    input logic                    frame_memory_error,

    // Errors and events
    input logic [ NumMmic-1:0] crc_error,
    input logic [ NumMmic-1:0] sequence_gap,
    input logic [ NumMmic-1:0] late_duplicate,
    input logic [ NumMmic-1:0] late_fragment,
    input logic                chirp_missing,
    input logic [NumLanes-1:0] adc_event,
    input logic [NumLanes-1:0] interference_event,
    input logic [        31:0] records_dropped,
    input logic                raw_incomplete,
    input logic                write_error,

    // Ingress ports
    input logic [NumMmic-1:0] stream_tvalid,
    input logic [NumMmic-1:0] stream_tready,

    // AXI and APB handshakes
    input logic       awvalid,
    input logic       awready,
    input logic       wvalid,
    input logic       wready,
    input logic       bvalid,
    input logic       bready,
    input logic [1:0] bresp,
    input logic       arvalid,
    input logic       arready,
    input logic       rvalid,
    input logic       rready,
    input logic [1:0] rresp,
    input logic       psel,
    input logic       penable,
    input logic       pready,

    // Internal streams
    input logic [    NumMmic-1:0] ingress_valid,
    input logic [    NumMmic-1:0] ingress_ready,
    input logic [   NumLanes-1:0] aligner_valid,
    input logic [   NumLanes-1:0] aligner_ready,
    input logic [   NumLanes-1:0] conditioner_valid,
    input logic [   NumLanes-1:0] conditioner_ready,
    input logic [   NumLanes-1:0] fft_valid,
    input logic [   NumLanes-1:0] fft_ready,
    input logic [ NumWriters-1:0] wr_cmd_valid,
    input logic [ NumWriters-1:0] wr_cmd_ready,
    input logic [ NumWriters-1:0] wr_beat_valid,
    input logic [ NumWriters-1:0] wr_beat_ready,
    input logic [ NumReaders-1:0] rd_cmd_valid,
    input logic [ NumReaders-1:0] rd_cmd_ready,
    input logic [ NumReaders-1:0] rd_beat_valid,
    input logic [ NumReaders-1:0] rd_beat_ready,
    input logic                   cfar_valid,
    input logic                   cfar_ready,
    input logic                   angle_valid,
    input logic                   angle_ready,
    input logic [TABLE_COUNT-1:0] table_valid,
    input logic [TABLE_COUNT-1:0] table_ready
);

  localparam int unsigned Log2RangeMax = $clog2(RANGE_LEN_MAX);
  localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX);
  localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX);
  localparam int unsigned ChannelsMax = 16 * TX_MAX;

  int unsigned        log2_samples;
  int unsigned        kept_bins;
  int unsigned        log2_doppler;
  int unsigned        tx_count;
  int unsigned        log2_azimuth;
  int unsigned        channels;
  logic               abort_start;
  logic               write_error_frame_q;
  logic               chirp_missing_q;
  logic        [31:0] records_dropped_q;

  // Decode the loaded sizes
  assign log2_samples = 32'(load_log2_samples);
  assign kept_bins = 32'(load_kept_bins);
  assign log2_doppler = 32'(load_log2_doppler);
  assign tx_count = 32'(load_tx_count);
  assign log2_azimuth = 32'(load_log2_azimuth);
  assign channels = 16 * tx_count;
  assign abort_start = abort_request && !abort_active;

  // Remember a frame finished with a memory error and a chirp closed by timeout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error_frame_q <= 1'b0;
      chirp_missing_q     <= 1'b0;
      records_dropped_q   <= '0;
    end else begin
      if (frame_done && frame_memory_error) begin
        write_error_frame_q <= 1'b1;
      end
      if (chirp_missing) begin
        chirp_missing_q <= 1'b1;
      end
      records_dropped_q <= records_dropped;
    end
  end

  // Samples per chirp
  c_samples_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_samples == 4);
  c_samples_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  load && log2_samples > 4 && log2_samples < Log2RangeMax);
  c_samples_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_samples == Log2RangeMax);

  // Kept bins
  c_kept_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && kept_bins == 16);
  c_kept_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  load && kept_bins > 16 && kept_bins < KEPT_BINS_MAX);
  c_kept_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && kept_bins == KEPT_BINS_MAX);

  // Doppler length
  c_doppler_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_doppler == 4);
  c_doppler_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  load && log2_doppler > 4 && log2_doppler < Log2DopplerMax);
  c_doppler_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_doppler == Log2DopplerMax);

  // TX count
  c_tx_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && tx_count == 1);
  c_tx_mid :
  cover property (@(posedge clk) disable iff (!rst_n) load && tx_count > 1 && tx_count < TX_MAX);
  c_tx_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && tx_count == TX_MAX);

  // Azimuth length
  c_azimuth_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_azimuth == 4);
  c_azimuth_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  load && log2_azimuth > 4 && log2_azimuth < Log2AzimuthMax);
  c_azimuth_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && log2_azimuth == Log2AzimuthMax);

  // Antenna-table rows in use
  c_antenna_rows_min :
  cover property (@(posedge clk) disable iff (!rst_n) load && channels == 16);
  c_antenna_rows_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  load && channels > 16 && channels < ChannelsMax);
  c_antenna_rows_max :
  cover property (@(posedge clk) disable iff (!rst_n) load && channels == ChannelsMax);

  // Corner cases
  c_gap_one_mmic :
  cover property (@(posedge clk) disable iff (!rst_n) $onehot(sequence_gap));
  c_stalled_mmic_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_fragment != '0 && chirp_missing_q);
  c_desc_change_in_doppler :
  cover property (@(posedge clk) disable iff (!rst_n) load && doppler_busy && post_sizes_differ);
  c_adc_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) adc_event != '0);
  c_interference_burst :
  cover property (@(posedge clk) disable iff (!rst_n) interference_event != '0);
  c_clean_after_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  frame_done && !frame_memory_error && write_error_frame_q);

  // Error classes
  c_error_crc :
  cover property (@(posedge clk) disable iff (!rst_n) crc_error != '0);
  c_error_gap :
  cover property (@(posedge clk) disable iff (!rst_n) sequence_gap != '0);
  c_error_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_fragment != '0);
  c_error_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) late_duplicate != '0);
  c_error_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) chirp_missing);
  c_error_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_error);
  c_error_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == 2'b10);
  c_error_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == 2'b11);
  c_error_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'b10);
  c_error_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'b11);
  c_error_list_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) records_dropped != records_dropped_q);
  c_error_raw_truncation :
  cover property (@(posedge clk) disable iff (!rst_n) raw_incomplete);
  c_abort_ingest_only :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && ctx_open != '0 && !post_busy);
  c_abort_post_only :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && ctx_open == '0 && post_busy);
  c_abort_ingest_and_post :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && ctx_open != '0 && post_busy);

  // Ingress back-pressure
  c_stall_s0_axis :
  cover property (@(posedge clk) disable iff (!rst_n) stream_tvalid[0] && !stream_tready[0]);
  c_stall_s1_axis :
  cover property (@(posedge clk) disable iff (!rst_n) stream_tvalid[1] && !stream_tready[1]);
  c_stall_s2_axis :
  cover property (@(posedge clk) disable iff (!rst_n) stream_tvalid[2] && !stream_tready[2]);
  c_stall_s3_axis :
  cover property (@(posedge clk) disable iff (!rst_n) stream_tvalid[3] && !stream_tready[3]);

  // Bus back-pressure
  c_stall_axi_aw :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);
  c_stall_axi_w :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);
  c_stall_axi_ar :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);
  c_stall_axi_b :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);
  c_stall_axi_r :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);
  c_stall_apb :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  // Internal back-pressure
  c_stall_ingress_aligner :
  cover property (@(posedge clk) disable iff (!rst_n) (ingress_valid & ~ingress_ready) != '0);
  c_stall_aligner_conditioner :
  cover property (@(posedge clk) disable iff (!rst_n) (aligner_valid & ~aligner_ready) != '0);
  c_stall_conditioner_fft :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (conditioner_valid & ~conditioner_ready) != '0);
  c_stall_fft_writer :
  cover property (@(posedge clk) disable iff (!rst_n) (fft_valid & ~fft_ready) != '0);
  c_stall_write_command :
  cover property (@(posedge clk) disable iff (!rst_n) (wr_cmd_valid & ~wr_cmd_ready) != '0);
  c_stall_write_beat :
  cover property (@(posedge clk) disable iff (!rst_n) (wr_beat_valid & ~wr_beat_ready) != '0);
  c_stall_read_command :
  cover property (@(posedge clk) disable iff (!rst_n) (rd_cmd_valid & ~rd_cmd_ready) != '0);
  c_stall_read_beat :
  cover property (@(posedge clk) disable iff (!rst_n) (rd_beat_valid & ~rd_beat_ready) != '0);
  c_stall_cfar_angle :
  cover property (@(posedge clk) disable iff (!rst_n) cfar_valid && !cfar_ready);
  c_stall_angle_report :
  cover property (@(posedge clk) disable iff (!rst_n) angle_valid && !angle_ready);
  c_stall_table_request :
  cover property (@(posedge clk) disable iff (!rst_n) (table_valid & ~table_ready) != '0);

endmodule
