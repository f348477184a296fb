// Hatchel-RSP top level

module hr_top
  import hr_pkg::*;
  import hr_mem_port_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX    = 1024,
    parameter int unsigned KEPT_BINS_MAX    = 512,
    parameter int unsigned DOPPLER_LEN_MAX  = 256,
    parameter int unsigned TX_MAX           = 12,
    parameter int unsigned AZIMUTH_LEN_MAX  = 128,
    parameter int unsigned MAP_CELLS_MAX    = 65536,
    parameter int unsigned LIST_RECORDS_MAX = 4096
) (
    input logic clk,
    input logic rst_n,

    // Ingress ports
    input  logic [StreamWidth-1:0] s0_axis_tdata,
    input  logic                   s0_axis_tvalid,
    output logic                   s0_axis_tready,
    input  logic                   s0_axis_tlast,
    input  logic [StreamWidth-1:0] s1_axis_tdata,
    input  logic                   s1_axis_tvalid,
    output logic                   s1_axis_tready,
    input  logic                   s1_axis_tlast,
    input  logic [StreamWidth-1:0] s2_axis_tdata,
    input  logic                   s2_axis_tvalid,
    output logic                   s2_axis_tready,
    input  logic                   s2_axis_tlast,
    input  logic [StreamWidth-1:0] s3_axis_tdata,
    input  logic                   s3_axis_tvalid,
    output logic                   s3_axis_tready,
    input  logic                   s3_axis_tlast,

    // APB4 target
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Radar timing
    input logic frame_start,
    input logic chirp_trigger,

    // AXI4 manager
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [ AxiLenWidth-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [ AxiLenWidth-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    // Interrupts
    output logic irq_frame_done,
    output logic irq_error
);

  localparam int unsigned RangeLog2Max = $clog2(RANGE_LEN_MAX);
  localparam int unsigned FrameChirpsMax = 2 ** $clog2(TX_MAX * DOPPLER_LEN_MAX);
  localparam int unsigned FragChirpsMax = FrameChirpsMax > ChirpsMax ? ChirpsMax : FrameChirpsMax;
  localparam int unsigned FragChirpWidth = $clog2(FragChirpsMax);
  localparam int unsigned FragWordWidth = $clog2(FragChirpsMax / 8);
  localparam int unsigned CornerHalfBytes = 16 * GroupBins * 4 * DOPPLER_LEN_MAX;
  localparam int unsigned TableCount = 5;
  localparam int unsigned NumCounters = 29;
  localparam int unsigned CounterStepWidth = 8;
  localparam int unsigned IrqBits = 10;
  localparam int unsigned RingIndexWidth = 3;
  localparam int unsigned Buffers = 2;
  localparam int unsigned IrqRawIncomplete = 7;

  if (RANGE_LEN_MAX > RangeLenMax || KEPT_BINS_MAX > KeptBinsMax ||
      DOPPLER_LEN_MAX > DopplerLenMax || TX_MAX > TxMax || AZIMUTH_LEN_MAX > AzimuthLenMax ||
      MAP_CELLS_MAX > MapCellsMax || LIST_RECORDS_MAX > ListRecordsMax) begin : g_size_check
    $error("hr_top: build maxima above the package limits");
  end

  // Synchronized reset
  logic rst_sync_n;

  hr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // Registers to the sequencer and the memory port
  logic regs_ctrl_enable;
  logic regs_abort_request;
  logic [FrameNumberWidth-1:0] regs_expected_frame;
  logic [7:0] regs_status_mask;
  logic [AxiAddrWidth-1:12] regs_cube_a_base;
  logic [AxiAddrWidth-1:12] regs_cube_b_base;
  logic [AxiAddrWidth-1:12] regs_spare_base;
  logic [15:0] regs_write_weights;
  logic [15:0] regs_read_weights;
  logic [5:0] regs_ingest_slots;
  logic [4:0] regs_skew_shift;
  logic [RingIndexWidth-1:0] regs_ring_producer;
  logic [RingEntries-1:0][15:0][ApbDataWidth-1:0] regs_desc_words;
  logic [TableCount-1:0] regs_table_req_valid;
  logic [TableCount-1:0] regs_table_req_ready;
  table_req_t regs_table_req;
  logic [TableCount-1:0] regs_table_rsp_valid;
  logic [TableCount-1:0][ApbDataWidth-1:0] regs_table_rsp_data;

  // Sequencer state and pulses
  logic seq_chirp_trigger;
  logic [RingIndexWidth-1:0] seq_ring_consumer;
  logic [FrameNumberWidth-1:0] seq_frame_number;
  logic seq_abort_active;
  logic seq_abort_next;
  logic seq_abort_done;
  owner_e [Buffers-1:0] seq_buffer_owner;
  logic [TableCount-1:0][Buffers-1:0] seq_locked_banks;
  logic seq_frame_done;
  logic seq_frame_skipped;
  logic seq_desc_refused;
  logic seq_abort_done_pulse;
  ingest_ctx_t [NumContexts-1:0] seq_ctx_info;
  logic [NumContexts-1:0] seq_ctx_open_pulse;
  logic [NumContexts-1:0] seq_ctx_open;
  logic [NumContexts-1:0] seq_ctx_buffer;
  logic [NumTags-1:0] seq_tag_open;
  logic seq_post_start;
  desc_t seq_post_desc;
  logic [AxiAddrWidth-1:12] seq_post_cube_base;
  logic [TagWidth-1:0] seq_post_cube_tag;
  logic [AxiAddrWidth-1:12] seq_post_spare_base;
  logic [FrameNumberWidth-1:0] seq_post_frame_number;
  logic [15:0] seq_post_desc_tag;
  logic seq_post_buffer;

  // Interrupt and counter events
  logic [IrqBits-1:0] events_irq_set;
  logic [IrqBits-1:0] regs_irq_set;
  logic [3:0] report_frame_status;
  logic [NumCounters-1:0][CounterStepWidth-1:0] events_counter_step;
  logic [3:0] events_frame_status;
  logic [31:0] events_missing_fragments;
  logic [31:0] events_ingest_saturation;
  logic [31:0] events_post_saturation;
  logic [StampWidth-1:0] events_cycle_stamp;
  logic [StatsBits-1:0] events_stats_block;

  // Logs, histograms and high-water marks to the registers
  logic [3:0] regs_log_read_index;
  logic [NumMmic-1:0][ApbDataWidth-1:0] ingress_crc_log_read_data;
  logic [NumMmic-1:0][3:0] ingress_crc_log_pointer;
  logic [NumMmic-1:0][6:0] ingress_skid_high_water;
  logic [NumMmic-1:0][ApbDataWidth-1:0] aligner_arrival_data;
  logic [NumMmic-1:0][4:0] aligner_arrival_pointer;
  logic [NumMmic-1:0][ApbDataWidth-1:0] aligner_histogram_data;

  // Ingress checkers to the aligner
  logic [NumMmic-1:0][StreamWidth-1:0] stream_tdata;
  logic [NumMmic-1:0] stream_tvalid;
  logic [NumMmic-1:0] stream_tready;
  logic [NumMmic-1:0] stream_tlast;
  logic [NumMmic-1:0] ingress_aligner_valid;
  logic [NumMmic-1:0] aligner_ingress_ready;
  frag_beat_t [NumMmic-1:0] ingress_aligner_beat;
  logic [NumMmic-1:0][StampWidth-1:0] ingress_aligner_oldest_stamp;
  logic [NumMmic-1:0] ingress_bad_header;
  logic [NumMmic-1:0] ingress_late_duplicate;
  logic [NumMmic-1:0] ingress_sequence_gap;
  logic [NumMmic-1:0] ingress_length_error;
  logic [NumMmic-1:0] ingress_crc_error;
  logic [NumMmic-1:0] ingress_event_charged;
  logic [NumMmic-1:0][ContextWidth-1:0] ingress_event_ctx;

  // Aligner to the conditioner and the fragment map
  logic [NumLanes-1:0] aligner_conditioner_valid;
  logic [NumLanes-1:0] conditioner_aligner_ready;
  lane_t [NumLanes-1:0] aligner_conditioner_lane;
  logic aligner_map_write_valid;
  logic aligner_map_write_buffer;
  logic aligner_map_limit_valid;
  logic aligner_map_limit_buffer;
  logic aligner_chirp_closed;
  logic [MmicWidth:0] aligner_missing_count;
  logic [NumMmic-1:0] aligner_late_fragment;
  logic [NumMmic-1:0] aligner_map_write_bits;
  // Drop the upper chirp index bits, because no frame of the build reaches them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ChirpWidth-1:0] aligner_map_write_chirp;
  logic [ChirpWidth:0] aligner_map_limit_chirps;
  logic [ChirpWidth-1:0] doppler_frag_chirp;
  logic [6:0] report_frag_address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aligner_chirp_missing;
  logic aligner_chirp_empty;
  logic [ContextWidth-1:0] aligner_chirp_ctx;
  logic [NumMmic-1:0][ContextWidth-1:0] aligner_late_ctx;
  logic aligner_offset_valid;
  logic [ContextWidth-1:0] aligner_offset_ctx;
  logic [NumMmic-1:0] aligner_offset_joined;
  logic [NumMmic-1:0][StampWidth-1:0] aligner_offset;
  // Leave the aligner's frame ends open, because the cube writer closes each context
  /* verilator lint_off UNUSEDSIGNAL */
  logic aligner_ctx_end;
  logic [ContextWidth-1:0] aligner_ctx_end_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ingest chain
  logic [NumLanes-1:0] conditioner_fft_valid;
  logic [NumLanes-1:0] fft_conditioner_ready;
  lane_t [NumLanes-1:0] conditioner_fft_lane;
  logic [NumLanes-1:0] conditioner_cal_saturation;
  logic [NumLanes-1:0][ContextWidth-1:0] conditioner_event_ctx;
  logic [NumLanes-1:0] conditioner_flag_event;
  logic [NumLanes-1:0] conditioner_flag_adc_event;
  logic conditioner_table_req_valid;
  logic [NumLanes-1:0] fft_writer_valid;
  logic [NumLanes-1:0] writer_fft_ready;
  range_out_t [NumLanes-1:0] fft_writer_range;
  logic [NumLanes-1:0][NumContexts-1:0][3:0] fft_sat_event_count;
  logic [NumLanes-1:0] writer_saturation;
  logic [NumLanes-1:0][ContextWidth-1:0] writer_saturation_ctx;
  logic writer_tag_close_valid;
  logic [TagWidth-1:0] writer_tag_close_tag;
  logic [ContextWidth-1:0] writer_tag_close_ctx;
  logic [NumLanes-1:0] writer_raw_tap_valid;
  logic writer_lanes_idle;
  logic [15:0] writer_raw_incomplete;
  logic writer_raw_incomplete_event;
  logic [Buffers-1:0] writer_raw_buffer_incomplete;

  // Memory port requesters
  logic [NumWriters-1:0] port_wr_cmd_valid;
  logic [NumWriters-1:0] port_wr_cmd_ready;
  wr_cmd_t [NumWriters-1:0] port_wr_cmd;
  logic [NumWriters-1:0] port_wr_beat_valid;
  logic [NumWriters-1:0] port_wr_beat_ready;
  wr_beat_t [NumWriters-1:0] port_wr_beat;
  logic [NumReaders-1:0] port_rd_cmd_valid;
  logic [NumReaders-1:0] port_rd_cmd_ready;
  rd_cmd_t [NumReaders-1:0] port_rd_cmd;
  logic [NumReaders-1:0] port_rd_beat_valid;
  logic [NumReaders-1:0] port_rd_beat_ready;
  rd_beat_t [NumReaders-1:0] port_rd_beat;
  logic [NumWriters-1:0] port_tag_close_valid;
  logic [NumWriters-1:0][TagWidth-1:0] port_tag_close_tag;
  logic [NumTags-1:0] port_tag_readable;
  logic port_report_answered;
  logic port_write_error_valid;
  logic [TagWidth-1:0] port_write_error_tag;
  logic port_read_error_valid;
  logic port_idle;
  logic [AxiIdWidth-1:0] port_write_error_id;
  logic [AxiIdWidth-1:0] port_read_error_id;
  // Leave the outstanding counts open, because no unit paces itself on them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MaxWritesOutstanding + 1)-1:0] port_writes_outstanding;
  logic [$clog2(MaxWritesOutstanding + 1)-1:0] port_post_writes_outstanding;
  logic [$clog2(MaxReadsOutstanding + 1)-1:0] port_reads_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  // Post stage
  logic doppler_frame_done;
  logic doppler_frag_read_enable;
  logic [NumMmic-1:0] doppler_frag_bits;
  logic doppler_map_wr_valid;
  map_wr_t doppler_map_wr;
  logic doppler_group_done_valid;
  logic [GroupWidth-1:0] doppler_group_done_group;
  logic [5:0] doppler_sat_event_count;
  logic doppler_map_clamp_event;
  logic [7:0] angle_sat_event_count;
  logic doppler_done_q;
  logic cfar_angle_valid;
  logic angle_cfar_ready;
  detection_t cfar_angle_det;
  logic [31:0] cfar_detections_total;
  logic [31:0] cfar_detections_not_forwarded;
  logic cfar_done;
  logic angle_table_req_valid;
  logic angle_report_valid;
  logic report_angle_ready;
  record_t angle_report_record;
  logic angle_detections_end;
  logic report_frag_read_enable;
  logic [31:0] report_frag_data;
  logic report_other_writes_done;
  logic [31:0] report_records_dropped;
  logic report_frame_done;
  logic [GroupsMax-1:0] post_groups_readable;
  logic post_units_idle;
  logic fft_idle;
  logic units_idle;

  logic doppler_busy;
  logic cfar_busy;
  logic angle_busy;
  logic report_busy;
  // Leave the record count and the post busy flag open, because the report writer fills its own
  // words of the statistics block and frame ownership comes from the sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] report_records_written;
  logic seq_post_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Collect the ingress ports
  assign stream_tdata   = {s3_axis_tdata, s2_axis_tdata, s1_axis_tdata, s0_axis_tdata};
  assign stream_tvalid  = {s3_axis_tvalid, s2_axis_tvalid, s1_axis_tvalid, s0_axis_tvalid};
  assign stream_tlast   = {s3_axis_tlast, s2_axis_tlast, s1_axis_tlast, s0_axis_tlast};
  assign s0_axis_tready = stream_tready[0];
  assign s1_axis_tready = stream_tready[1];
  assign s2_axis_tready = stream_tready[2];
  assign s3_axis_tready = stream_tready[3];

  // Check the fragments of each port
  for (genvar port = 0; port < NumMmic; port++) begin : g_ingress
    hr_ingress #(
        .PORT_INDEX(port)
    ) u_ingress (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .cycle_stamp         (events_cycle_stamp),
        .s_axis_tdata        (stream_tdata[port]),
        .s_axis_tvalid       (stream_tvalid[port]),
        .s_axis_tready       (stream_tready[port]),
        .s_axis_tlast        (stream_tlast[port]),
        .ctx_info            (seq_ctx_info),
        .ctx_open_pulse      (seq_ctx_open_pulse),
        .status_mask         (regs_status_mask),
        .discard             (seq_abort_next),
        .frag_valid          (ingress_aligner_valid[port]),
        .frag_ready          (aligner_ingress_ready[port]),
        .frag_beat           (ingress_aligner_beat[port]),
        .oldest_stamp_q      (ingress_aligner_oldest_stamp[port]),
        .bad_header_pulse    (ingress_bad_header[port]),
        .late_duplicate_pulse(ingress_late_duplicate[port]),
        .sequence_gap_pulse  (ingress_sequence_gap[port]),
        .length_error_pulse  (ingress_length_error[port]),
        .crc_error_pulse     (ingress_crc_error[port]),
        .event_charged       (ingress_event_charged[port]),
        .event_ctx           (ingress_event_ctx[port]),
        .log_read_index      (regs_log_read_index),
        .crc_log_read_data   (ingress_crc_log_read_data[port]),
        .crc_log_pointer     (ingress_crc_log_pointer[port]),
        .skid_high_water     (ingress_skid_high_water[port])
    );
  end

  // Build chirps and read them out into two lanes
  hr_aligner #(
      .NUM_MMIC     (NumMmic),
      .RANGE_LEN_MAX(RANGE_LEN_MAX)
  ) u_aligner (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .discard          (seq_abort_next),
      .ctx_info         (seq_ctx_info),
      .ctx_open_pulse   (seq_ctx_open_pulse),
      .chirp_trigger    (seq_chirp_trigger),
      .frag_valid       (ingress_aligner_valid),
      .frag_ready       (aligner_ingress_ready),
      .frag_beat        (ingress_aligner_beat),
      .frag_oldest_stamp(ingress_aligner_oldest_stamp),
      .lane_valid       (aligner_conditioner_valid),
      .lane_ready       (conditioner_aligner_ready),
      .lane_data        (aligner_conditioner_lane),
      .map_write_valid  (aligner_map_write_valid),
      .map_write_buffer (aligner_map_write_buffer),
      .map_write_chirp  (aligner_map_write_chirp),
      .map_write_bits   (aligner_map_write_bits),
      .map_limit_valid  (aligner_map_limit_valid),
      .map_limit_buffer (aligner_map_limit_buffer),
      .map_limit_chirps (aligner_map_limit_chirps),
      .chirp_closed     (aligner_chirp_closed),
      .chirp_missing    (aligner_chirp_missing),
      .chirp_empty      (aligner_chirp_empty),
      .missing_count    (aligner_missing_count),
      .chirp_ctx        (aligner_chirp_ctx),
      .late_fragment    (aligner_late_fragment),
      .late_ctx         (aligner_late_ctx),
      .ctx_end          (aligner_ctx_end),
      .ctx_end_ctx      (aligner_ctx_end_ctx),
      .skew_shift       (regs_skew_shift),
      .offset_valid     (aligner_offset_valid),
      .offset_ctx       (aligner_offset_ctx),
      .offset_joined    (aligner_offset_joined),
      .offset           (aligner_offset),
      .read_index       (regs_log_read_index),
      .arrival_data     (aligner_arrival_data),
      .histogram_data   (aligner_histogram_data),
      .arrival_pointer  (aligner_arrival_pointer)
  );

  // Keep the fragment map of each cube buffer
  hr_frag_map #(
      .CHIRPS_MAX(FragChirpsMax)
  ) u_frag_map (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .map_write_valid    (aligner_map_write_valid),
      .map_write_buffer   (aligner_map_write_buffer),
      .map_write_chirp    (aligner_map_write_chirp[FragChirpWidth-1:0]),
      .map_write_bits     (aligner_map_write_bits),
      .map_limit_valid    (aligner_map_limit_valid),
      .map_limit_buffer   (aligner_map_limit_buffer),
      .map_limit_chirps   (aligner_map_limit_chirps[FragChirpWidth:0]),
      .doppler_read_enable(doppler_frag_read_enable),
      .doppler_read_buffer(seq_post_buffer),
      .doppler_read_chirp (doppler_frag_chirp[FragChirpWidth-1:0]),
      .doppler_read_bits  (doppler_frag_bits),
      .report_read_enable (report_frag_read_enable),
      .report_read_buffer (seq_post_buffer),
      .report_read_word   (report_frag_address[FragWordWidth-1:0]),
      .report_read_data   (report_frag_data)
  );

  // Condition the samples of both lanes
  assign conditioner_table_req_valid = regs_table_req_valid[TableRangeWindow] ||
      regs_table_req_valid[TableRxCal];

  hr_conditioner #(
      .RANGE_LEN_MAX(RANGE_LEN_MAX)
  ) u_conditioner (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .flush          (seq_abort_next),
      .ctx_info       (seq_ctx_info),
      .lane_in_valid  (aligner_conditioner_valid),
      .lane_in_ready  (conditioner_aligner_ready),
      .lane_in        (aligner_conditioner_lane),
      .lane_out_valid (conditioner_fft_valid),
      .lane_out_ready (fft_conditioner_ready),
      .lane_out       (conditioner_fft_lane),
      .cal_saturation (conditioner_cal_saturation),
      .event_ctx      (conditioner_event_ctx),
      .flag_event     (conditioner_flag_event),
      .flag_adc_event (conditioner_flag_adc_event),
      .table_req_valid(conditioner_table_req_valid),
      .table_req_ready(regs_table_req_ready[TableRangeWindow]),
      .table_req      (regs_table_req),
      .table_rsp_valid(regs_table_rsp_valid[TableRangeWindow]),
      .table_rsp_data (regs_table_rsp_data[TableRangeWindow])
  );

  // The conditioner owns both range-side tables and answers for each
  assign regs_table_req_ready[TableRxCal] = regs_table_req_ready[TableRangeWindow];
  assign regs_table_rsp_valid[TableRxCal] = regs_table_rsp_valid[TableRangeWindow];
  assign regs_table_rsp_data[TableRxCal]  = regs_table_rsp_data[TableRangeWindow];

  // Run the range FFT of both lanes
  hr_range_fft #(
      .LOG2_MAX(RangeLog2Max)
  ) u_range_fft (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .flush          (seq_abort_next),
      .ctx_info       (seq_ctx_info),
      .lane_in_valid  (conditioner_fft_valid),
      .lane_in_ready  (fft_conditioner_ready),
      .lane_in        (conditioner_fft_lane),
      .range_out_valid(fft_writer_valid),
      .range_out_ready(writer_fft_ready),
      .range_out      (fft_writer_range),
      .sat_event_count(fft_sat_event_count),
      .idle           (fft_idle)
  );

  // Write range rows into the cube buffer, and the raw capture tapped at the readout
  assign writer_raw_tap_valid = aligner_conditioner_valid & conditioner_aligner_ready;

  hr_cube_writer #(
      .KEPT_BINS_MAX(KEPT_BINS_MAX)
  ) u_cube_writer (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .flush                (seq_abort_next),
      .ctx_info             (seq_ctx_info),
      .range_in_valid       (fft_writer_valid),
      .range_in_ready       (writer_fft_ready),
      .range_in             (fft_writer_range),
      .wr_cmd_valid         (port_wr_cmd_valid[WriterCube]),
      .wr_cmd_ready         (port_wr_cmd_ready[WriterCube]),
      .wr_cmd               (port_wr_cmd[WriterCube]),
      .wr_beat_valid        (port_wr_beat_valid[WriterCube]),
      .wr_beat_ready        (port_wr_beat_ready[WriterCube]),
      .wr_beat              (port_wr_beat[WriterCube]),
      .tag_close_valid      (writer_tag_close_valid),
      .tag_close_tag        (writer_tag_close_tag),
      .tag_close_ctx        (writer_tag_close_ctx),
      .saturation           (writer_saturation),
      .saturation_ctx       (writer_saturation_ctx),
      .lanes_idle           (writer_lanes_idle),
      .raw_tap_valid        (writer_raw_tap_valid),
      .raw_tap              (aligner_conditioner_lane),
      .raw_wr_cmd_valid     (port_wr_cmd_valid[WriterRaw]),
      .raw_wr_cmd_ready     (port_wr_cmd_ready[WriterRaw]),
      .raw_wr_cmd           (port_wr_cmd[WriterRaw]),
      .raw_wr_beat_valid    (port_wr_beat_valid[WriterRaw]),
      .raw_wr_beat_ready    (port_wr_beat_ready[WriterRaw]),
      .raw_wr_beat          (port_wr_beat[WriterRaw]),
      .raw_tag_close_valid  (port_tag_close_valid[WriterRaw]),
      .raw_tag_close_tag    (port_tag_close_tag[WriterRaw]),
      .raw_incomplete       (writer_raw_incomplete),
      .raw_incomplete_event (writer_raw_incomplete_event),
      .raw_buffer_incomplete(writer_raw_buffer_incomplete)
  );

  assign port_tag_close_valid[WriterCube] = writer_tag_close_valid;
  assign port_tag_close_tag[WriterCube]   = writer_tag_close_tag;

  // Serve every requester on the AXI4 manager
  hr_mem_port u_mem_port (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cfg_ingest_weight      (regs_write_weights[7:0]),
      .cfg_post_weight        (regs_write_weights[15:8]),
      .cfg_doppler_weight     (regs_read_weights[7:0]),
      .cfg_angle_weight       (regs_read_weights[15:8]),
      .cfg_ingest_slots       (regs_ingest_slots),
      .abort_active           (seq_abort_next),
      .wr_cmd_valid           (port_wr_cmd_valid),
      .wr_cmd_ready           (port_wr_cmd_ready),
      .wr_cmd                 (port_wr_cmd),
      .wr_beat_valid          (port_wr_beat_valid),
      .wr_beat_ready          (port_wr_beat_ready),
      .wr_beat                (port_wr_beat),
      .rd_cmd_valid           (port_rd_cmd_valid),
      .rd_cmd_ready           (port_rd_cmd_ready),
      .rd_cmd                 (port_rd_cmd),
      .rd_beat_valid          (port_rd_beat_valid),
      .rd_beat_ready          (port_rd_beat_ready),
      .rd_beat                (port_rd_beat),
      .tag_close_valid        (port_tag_close_valid),
      .tag_close_tag          (port_tag_close_tag),
      .tag_open               (seq_tag_open),
      .tag_readable           (port_tag_readable),
      .report_answered        (port_report_answered),
      .write_error_valid      (port_write_error_valid),
      .write_error_id         (port_write_error_id),
      .write_error_tag        (port_write_error_tag),
      .read_error_valid       (port_read_error_valid),
      .read_error_id          (port_read_error_id),
      .writes_outstanding     (port_writes_outstanding),
      .post_writes_outstanding(port_post_writes_outstanding),
      .reads_outstanding      (port_reads_outstanding),
      .idle                   (port_idle),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready)
  );

  // Run the Doppler pass of the frame in post
  hr_doppler #(
      .DOPPLER_LEN_MAX  (DOPPLER_LEN_MAX),
      .TX_MAX           (TX_MAX),
      .CORNER_HALF_BYTES(CornerHalfBytes)
  ) u_doppler (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .start           (seq_post_start),
      .abort_active    (seq_abort_next),
      .desc            (seq_post_desc),
      .cube_base       (seq_post_cube_base),
      .cube_tag        (seq_post_cube_tag),
      .spare_base      (seq_post_spare_base),
      .tag_readable    (port_tag_readable),
      .busy            (doppler_busy),
      .frame_done      (doppler_frame_done),
      .frag_read_enable(doppler_frag_read_enable),
      .frag_read_chirp (doppler_frag_chirp),
      .frag_read_bits  (doppler_frag_bits),
      .table_req_valid (regs_table_req_valid[TableDopplerWindow]),
      .table_req_ready (regs_table_req_ready[TableDopplerWindow]),
      .table_req       (regs_table_req),
      .table_rsp_valid (regs_table_rsp_valid[TableDopplerWindow]),
      .table_rsp_data  (regs_table_rsp_data[TableDopplerWindow]),
      .rd_cmd_valid    (port_rd_cmd_valid[ReaderDoppler]),
      .rd_cmd_ready    (port_rd_cmd_ready[ReaderDoppler]),
      .rd_cmd          (port_rd_cmd[ReaderDoppler]),
      .rd_beat_valid   (port_rd_beat_valid[ReaderDoppler]),
      .rd_beat_ready   (port_rd_beat_ready[ReaderDoppler]),
      .rd_beat         (port_rd_beat[ReaderDoppler]),
      .wr_cmd_valid    (port_wr_cmd_valid[WriterDoppler]),
      .wr_cmd_ready    (port_wr_cmd_ready[WriterDoppler]),
      .wr_cmd          (port_wr_cmd[WriterDoppler]),
      .wr_beat_valid   (port_wr_beat_valid[WriterDoppler]),
      .wr_beat_ready   (port_wr_beat_ready[WriterDoppler]),
      .wr_beat         (port_wr_beat[WriterDoppler]),
      .tag_close_valid (port_tag_close_valid[WriterDoppler]),
      .tag_close_tag   (port_tag_close_tag[WriterDoppler]),
      .map_wr_valid    (doppler_map_wr_valid),
      .map_wr          (doppler_map_wr),
      .group_done_valid(doppler_group_done_valid),
      .group_done_group(doppler_group_done_group),
      .map_clamp_event (doppler_map_clamp_event),
      .sat_event_count (doppler_sat_event_count)
  );

  // Detect cells in the log2 map
  hr_cfar #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX),
      .MAP_CELLS_MAX  (MAP_CELLS_MAX)
  ) u_cfar (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .start                   (seq_post_start),
      .abort                   (seq_abort_next),
      .cfg                     (seq_post_desc),
      .map_wr_valid            (doppler_map_wr_valid),
      .map_wr                  (doppler_map_wr),
      .group_done_valid        (doppler_group_done_valid),
      .group_done_group        (doppler_group_done_group),
      .det_valid               (cfar_angle_valid),
      .det_ready               (angle_cfar_ready),
      .det                     (cfar_angle_det),
      .detections_total        (cfar_detections_total),
      .detections_not_forwarded(cfar_detections_not_forwarded),
      .done                    (cfar_done),
      .busy                    (cfar_busy)
  );

  // Estimate the angles of each detection
  assign angle_table_req_valid = regs_table_req_valid[TableVaCal] ||
      regs_table_req_valid[TableAntenna];

  hr_angle #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX),
      .TX_MAX         (TX_MAX)
  ) u_angle (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .start          (seq_post_start),
      .abort_active   (seq_abort_next),
      .cfg            (seq_post_desc),
      .cube_base      (seq_post_cube_base),
      .spare_base     (seq_post_spare_base),
      .tag_readable   (port_tag_readable),
      .det_valid      (cfar_angle_valid),
      .det_ready      (angle_cfar_ready),
      .det            (cfar_angle_det),
      .cfar_done      (cfar_done),
      .rd_cmd_valid   (port_rd_cmd_valid[ReaderAngle]),
      .rd_cmd_ready   (port_rd_cmd_ready[ReaderAngle]),
      .rd_cmd         (port_rd_cmd[ReaderAngle]),
      .rd_beat_valid  (port_rd_beat_valid[ReaderAngle]),
      .rd_beat_ready  (port_rd_beat_ready[ReaderAngle]),
      .rd_beat        (port_rd_beat[ReaderAngle]),
      .table_req_valid(angle_table_req_valid),
      .table_req_ready(regs_table_req_ready[TableVaCal]),
      .table_req      (regs_table_req),
      .table_rsp_valid(regs_table_rsp_valid[TableVaCal]),
      .table_rsp_data (regs_table_rsp_data[TableVaCal]),
      .record_valid   (angle_report_valid),
      .record_ready   (report_angle_ready),
      .record         (angle_report_record),
      .detections_end (angle_detections_end),
      .busy           (angle_busy),
      .sat_event_count(angle_sat_event_count)
  );

  // The angle engine owns both angle-side tables and answers for each
  assign regs_table_req_ready[TableAntenna] = regs_table_req_ready[TableVaCal];
  assign regs_table_rsp_valid[TableAntenna] = regs_table_rsp_valid[TableVaCal];
  assign regs_table_rsp_data[TableAntenna]  = regs_table_rsp_data[TableVaCal];

  // Hold the Doppler completion of the frame in post
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      doppler_done_q <= 1'b0;
    end else if (seq_post_start) begin
      doppler_done_q <= 1'b0;
    end else if (doppler_frame_done) begin
      doppler_done_q <= 1'b1;
    end
  end

  // Release the header once every Doppler group of the frame has its responses
  always_comb begin
    for (int group = 0; group < int'(GroupsMax); group++) begin
      post_groups_readable[group] = port_tag_readable[int'(TagGroupBase)+group] ||
          group >= int'(seq_post_desc.kept_bins[KeptWidth-1:4]);
    end
  end

  assign report_other_writes_done = doppler_done_q && (&post_groups_readable) &&
      port_tag_readable[seq_post_buffer?TagRawB : TagRawA];

  // Add the raw capture bit to the header status
  assign report_frame_status = {
    events_frame_status[3] || writer_raw_buffer_incomplete[seq_post_buffer],
    events_frame_status[2:0]
  };

  // Write the detection list and the frame header
  hr_report u_report (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .start              (seq_post_start),
      .abort_active       (seq_abort_next),
      .cfg_list_address   (seq_post_desc.list_address),
      .cfg_capacity       (seq_post_desc.list_capacity),
      .cfg_tx_count       (seq_post_desc.tx_count),
      .cfg_log2_doppler   (seq_post_desc.log2_doppler),
      .cfg_frame_number   (seq_post_frame_number),
      .cfg_desc_tag       (32'(seq_post_desc_tag)),
      .record_valid       (angle_report_valid),
      .record_ready       (report_angle_ready),
      .record             (angle_report_record),
      .detections_end     (angle_detections_end),
      .cfar_detections    (cfar_detections_total),
      .cfar_not_forwarded (cfar_detections_not_forwarded),
      .frame_status       (report_frame_status),
      .missing_fragments  (events_missing_fragments),
      .ingest_saturation  (events_ingest_saturation),
      .post_saturation    (events_post_saturation),
      .stats_block        (events_stats_block),
      .frag_read_enable   (report_frag_read_enable),
      .frag_read_address  (report_frag_address),
      .frag_read_data     (report_frag_data),
      .other_writes_done  (report_other_writes_done),
      .report_tag_readable(port_tag_readable[TagReport]),
      .report_tag_answered(port_report_answered),
      .tag_close_valid    (port_tag_close_valid[WriterReport]),
      .tag_close_tag      (port_tag_close_tag[WriterReport]),
      .wr_cmd_valid       (port_wr_cmd_valid[WriterReport]),
      .wr_cmd_ready       (port_wr_cmd_ready[WriterReport]),
      .wr_cmd             (port_wr_cmd[WriterReport]),
      .wr_beat_valid      (port_wr_beat_valid[WriterReport]),
      .wr_beat_ready      (port_wr_beat_ready[WriterReport]),
      .wr_beat            (port_wr_beat[WriterReport]),
      .records_written    (report_records_written),
      .records_dropped    (report_records_dropped),
      .frame_done         (report_frame_done),
      .busy               (report_busy)
  );

  // Let an abort end only once every post unit and the ingest lanes have gone idle
  assign post_units_idle = !doppler_busy && !cfar_busy && !angle_busy && !report_busy;
  assign units_idle = post_units_idle && fft_idle && writer_lanes_idle;

  // Sequence frames, buffers and the post stage
  hr_frame_seq #(
      .RANGE_LEN_MAX   (RANGE_LEN_MAX),
      .KEPT_BINS_MAX   (KEPT_BINS_MAX),
      .DOPPLER_LEN_MAX (DOPPLER_LEN_MAX),
      .TX_MAX          (TX_MAX),
      .AZIMUTH_LEN_MAX (AZIMUTH_LEN_MAX),
      .MAP_CELLS_MAX   (MAP_CELLS_MAX),
      .LIST_RECORDS_MAX(LIST_RECORDS_MAX)
  ) u_frame_seq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .frame_start        (frame_start),
      .chirp_trigger      (chirp_trigger),
      .seq_chirp_trigger  (seq_chirp_trigger),
      .ctrl_enable        (regs_ctrl_enable),
      .abort_request      (regs_abort_request),
      .expected_frame     (regs_expected_frame),
      .ring_producer      (regs_ring_producer),
      .desc_words         (regs_desc_words),
      .cube_a_base        (regs_cube_a_base),
      .cube_b_base        (regs_cube_b_base),
      .spare_base         (regs_spare_base),
      .ring_consumer      (seq_ring_consumer),
      .frame_number       (seq_frame_number),
      .abort_active       (seq_abort_active),
      .abort_next         (seq_abort_next),
      .abort_done         (seq_abort_done),
      .buffer_owner       (seq_buffer_owner),
      .locked_banks       (seq_locked_banks),
      .frame_done_pulse   (seq_frame_done),
      .frame_skipped_pulse(seq_frame_skipped),
      .desc_refused_pulse (seq_desc_refused),
      .abort_done_pulse   (seq_abort_done_pulse),
      .ctx_info           (seq_ctx_info),
      .ctx_open_pulse     (seq_ctx_open_pulse),
      .eof_valid          (writer_tag_close_valid),
      .eof_ctx            (writer_tag_close_ctx),
      .tag_readable       (port_tag_readable),
      .mem_idle           (port_idle),
      .units_idle         (units_idle),
      .tag_open           (seq_tag_open),
      .post_start         (seq_post_start),
      .post_busy          (seq_post_busy),
      .post_desc          (seq_post_desc),
      .post_cube_base     (seq_post_cube_base),
      .post_cube_tag      (seq_post_cube_tag),
      .post_spare_base    (seq_post_spare_base),
      .post_frame_number  (seq_post_frame_number),
      .post_desc_tag      (seq_post_desc_tag),
      .doppler_done       (doppler_frame_done),
      .report_done        (report_frame_done)
  );

  assign seq_post_buffer = seq_post_cube_tag == TagCubeB;

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_ctx
    assign seq_ctx_open[ctx]   = seq_ctx_info[ctx].open;
    assign seq_ctx_buffer[ctx] = seq_ctx_info[ctx].cube_tag == TagCubeB;
  end

  // Serve the registers over APB
  hr_regs #(
      .RANGE_LEN_MAX     (RANGE_LEN_MAX),
      .DOPPLER_LEN_MAX   (DOPPLER_LEN_MAX),
      .TX_MAX            (TX_MAX),
      .COUNTER_STEP_WIDTH(CounterStepWidth)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .ctrl_enable      (regs_ctrl_enable),
      .abort_request    (regs_abort_request),
      .expected_frame   (regs_expected_frame),
      .status_mask      (regs_status_mask),
      .cube_a_base      (regs_cube_a_base),
      .cube_b_base      (regs_cube_b_base),
      .spare_base       (regs_spare_base),
      .mem_write_weights(regs_write_weights),
      .mem_read_weights (regs_read_weights),
      .mem_ingest_slots (regs_ingest_slots),
      .skew_shift       (regs_skew_shift),
      .ring_producer    (regs_ring_producer),
      .desc_words       (regs_desc_words),
      .seq_abort_active (seq_abort_active),
      .seq_abort_done   (seq_abort_done),
      .seq_ring_consumer(seq_ring_consumer),
      .seq_frame_number (seq_frame_number),
      .seq_buffer_owner (seq_buffer_owner),
      .seq_ctx_open     (seq_ctx_open),
      .seq_locked_banks (seq_locked_banks),
      .raw_incomplete   (writer_raw_incomplete),
      .irq_set          (regs_irq_set),
      .irq_frame_done   (irq_frame_done),
      .irq_error        (irq_error),
      .counter_step     (events_counter_step),
      .log_read_index   (regs_log_read_index),
      .crc_log_read_data(ingress_crc_log_read_data),
      .crc_log_pointer  (ingress_crc_log_pointer),
      .arrival_data     (aligner_arrival_data),
      .arrival_pointer  (aligner_arrival_pointer),
      .histogram_data   (aligner_histogram_data),
      .skid_high_water  (ingress_skid_high_water),
      .table_req_valid  (regs_table_req_valid),
      .table_req_ready  (regs_table_req_ready),
      .table_req        (regs_table_req),
      .table_rsp_valid  (regs_table_rsp_valid),
      .table_rsp_data   (regs_table_rsp_data)
  );

  // Raise the raw capture interrupt as a capture ends early
  always_comb begin
    regs_irq_set = events_irq_set;
    regs_irq_set[IrqRawIncomplete] = events_irq_set[IrqRawIncomplete] || writer_raw_incomplete_event;
  end

  // Collect counter steps, interrupt sets and the figures of each frame
  hr_top_events #(
      .COUNTERS  (NumCounters),
      .STEP_WIDTH(CounterStepWidth)
  ) u_events (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cycle_stamp             (events_cycle_stamp),
      .bad_header              (ingress_bad_header),
      .crc_error               (ingress_crc_error),
      .length_error            (ingress_length_error),
      .sequence_gap            (ingress_sequence_gap),
      .late_duplicate          (ingress_late_duplicate),
      .port_event_charged      (ingress_event_charged),
      .port_event_ctx          (ingress_event_ctx),
      .chirp_closed            (aligner_chirp_closed),
      .map_write_valid         (aligner_map_write_valid),
      .map_write_buffer        (aligner_map_write_buffer),
      .missing_count           (aligner_missing_count),
      .late_fragment           (aligner_late_fragment),
      .chirp_missing           (aligner_chirp_missing),
      .chirp_empty             (aligner_chirp_empty),
      .chirp_ctx               (aligner_chirp_ctx),
      .map_write_bits          (aligner_map_write_bits),
      .late_ctx                (aligner_late_ctx),
      .offset_valid            (aligner_offset_valid),
      .offset_ctx              (aligner_offset_ctx),
      .offset_joined           (aligner_offset_joined),
      .offset                  (aligner_offset),
      .ctx_buffer              (seq_ctx_buffer),
      .ctx_open                (seq_ctx_open),
      .cal_saturation          (conditioner_cal_saturation),
      .flag_event              (conditioner_flag_event),
      .flag_adc_event          (conditioner_flag_adc_event),
      .conditioner_event_ctx   (conditioner_event_ctx),
      .range_saturation        (fft_sat_event_count),
      .cube_saturation         (writer_saturation),
      .cube_saturation_ctx     (writer_saturation_ctx),
      .doppler_saturation      (doppler_sat_event_count),
      .angle_saturation        (angle_sat_event_count),
      .map_clamp               (doppler_map_clamp_event),
      .post_start              (seq_post_start),
      .post_buffer             (seq_post_buffer),
      .records_dropped         (report_records_dropped),
      .detections_not_forwarded(cfar_detections_not_forwarded),
      .tag_open                (seq_tag_open),
      .write_error_valid       (port_write_error_valid),
      .write_error_tag         (port_write_error_tag),
      .write_error_id          (port_write_error_id),
      .read_error_valid        (port_read_error_valid),
      .read_error_id           (port_read_error_id),
      .frame_done              (seq_frame_done),
      .frame_skipped           (seq_frame_skipped),
      .desc_refused            (seq_desc_refused),
      .abort_done              (seq_abort_done_pulse),
      .counter_step            (events_counter_step),
      .irq_set                 (events_irq_set),
      .frame_status            (events_frame_status),
      .missing_fragments       (events_missing_fragments),
      .ingest_saturation       (events_ingest_saturation),
      .post_saturation         (events_post_saturation),
      .stats_words             (events_stats_block)
  );

endmodule
