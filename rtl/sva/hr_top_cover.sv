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
    input logic                    cfar_busy,
    input logic                    angle_busy,
    input logic                    report_busy,
    input logic                    post_busy,
    input logic [ NumContexts-1:0] ctx_open,
    input logic                    abort_request,
    input logic                    abort_active,
    input logic                    frame_done,
    input logic                    frame_memory_error,

    // Errors and events
    input logic [ NumMmic-1:0] bad_header,
    input logic [ NumMmic-1:0] crc_error,
    input logic [ NumMmic-1:0] length_error,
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
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic [AxiIdWidth-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic                  rvalid,
    input logic                  rready,
    input logic [AxiIdWidth-1:0] rid,
    input logic [           1:0] rresp,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,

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

  typedef enum logic [2:0] {
    PostIdle,
    PostWait,
    PostDoppler,
    PostCfar,
    PostAngle,
    PostReport
  } post_phase_e;

  typedef enum logic [2:0] {
    ErrorBadHeader,
    ErrorCrc,
    ErrorLength,
    ErrorGap,
    ErrorLateDuplicate,
    ErrorLate
  } ingress_error_e;

  int unsigned                   log2_samples;
  int unsigned                   kept_bins;
  int unsigned                   log2_doppler;
  int unsigned                   tx_count;
  int unsigned                   log2_azimuth;
  int unsigned                   channels;
  logic                          abort_start;
  logic                          ingest_open;
  post_phase_e                   post_phase;
  logic                          write_error_frame_q;
  logic                          chirp_missing_q;
  logic        [           31:0] records_dropped_q;
  logic        [    NumMmic-1:0] ingress_stall;
  logic        [   NumLanes-1:0] aligner_stall;
  logic        [   NumLanes-1:0] conditioner_stall;
  logic        [   NumLanes-1:0] fft_stall;
  logic        [ NumWriters-1:0] write_command_stall;
  logic        [ NumWriters-1:0] write_beat_stall;
  logic        [ NumReaders-1:0] read_command_stall;
  logic        [ NumReaders-1:0] read_beat_stall;
  logic        [TABLE_COUNT-1:0] table_stall;
  logic                          internal_stall;

  // Decode the loaded sizes
  assign log2_samples = 32'(load_log2_samples);
  assign kept_bins = 32'(load_kept_bins);
  assign log2_doppler = 32'(load_log2_doppler);
  assign tx_count = 32'(load_tx_count);
  assign log2_azimuth = 32'(load_log2_azimuth);
  assign channels = 16 * tx_count;

  // Name the phase that an abort meets
  // Post units overlap, and the report writer is busy for the whole post stage, so the earliest
  // busy unit names the phase. A frame in post with every unit idle waits for its last responses.
  assign abort_start = abort_request && !abort_active;
  assign ingest_open = ctx_open != '0;

  always_comb begin
    if (doppler_busy) begin
      post_phase = PostDoppler;
    end else if (cfar_busy) begin
      post_phase = PostCfar;
    end else if (angle_busy) begin
      post_phase = PostAngle;
    end else if (report_busy) begin
      post_phase = PostReport;
    end else if (post_busy) begin
      post_phase = PostWait;
    end else begin
      post_phase = PostIdle;
    end
  end

  // Find the stalled streams
  assign ingress_stall = ingress_valid & ~ingress_ready;
  assign aligner_stall = aligner_valid & ~aligner_ready;
  assign conditioner_stall = conditioner_valid & ~conditioner_ready;
  assign fft_stall = fft_valid & ~fft_ready;
  assign write_command_stall = wr_cmd_valid & ~wr_cmd_ready;
  assign write_beat_stall = wr_beat_valid & ~wr_beat_ready;
  assign read_command_stall = rd_cmd_valid & ~rd_cmd_ready;
  assign read_beat_stall = rd_beat_valid & ~rd_beat_ready;
  assign table_stall = table_valid & ~table_ready;
  assign internal_stall = |{ingress_stall, aligner_stall, conditioner_stall, fft_stall,
                            write_command_stall, write_beat_stall, read_command_stall,
                            read_beat_stall, table_stall};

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

  // Turn off the unused-signal and hidden-name warnings for the covergroups, because Verilator
  // declares option fields and helpers that it never reads in every covergroup, and repeats the
  // arguments of a sample function as members.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */

  // Descriptor sizes at load
  covergroup descriptor_cg;
    samples: coverpoint log2_samples {
      bins min = {4}; bins mid = {[5 : Log2RangeMax - 1]}; bins max = {Log2RangeMax};
    }
    kept: coverpoint kept_bins {
      bins min = {16}; bins mid = {[17 : KEPT_BINS_MAX - 1]}; bins max = {KEPT_BINS_MAX};
    }
    doppler: coverpoint log2_doppler {
      bins min = {4}; bins mid = {[5 : Log2DopplerMax - 1]}; bins max = {Log2DopplerMax};
    }
    tx: coverpoint tx_count {bins min = {1}; bins mid = {[2 : TX_MAX - 1]}; bins max = {TX_MAX};}
    azimuth: coverpoint log2_azimuth {
      bins min = {4}; bins mid = {[5 : Log2AzimuthMax - 1]}; bins max = {Log2AzimuthMax};
    }
    antenna_rows: coverpoint channels {
      bins min = {16}; bins mid = {[17 : ChannelsMax - 1]}; bins max = {ChannelsMax};
    }
    samples_x_kept: cross samples, kept;
    tx_x_doppler: cross tx, doppler;
    kept_x_doppler: cross kept, doppler;
  endgroup

  // Abort requests by phase
  covergroup abort_cg;
    ingest: coverpoint ingest_open {bins closed = {1'b0}; bins open = {1'b1};}
    post: coverpoint post_phase {
      bins idle = {PostIdle};
      bins wait_responses = {PostWait};
      bins doppler = {PostDoppler};
      bins cfar = {PostCfar};
      bins angle = {PostAngle};
      bins report = {PostReport};
    }
    ingest_x_post: cross ingest, post;
  endgroup

  // Ingress errors by port
  covergroup ingress_error_cg with function sample (
      int unsigned error_port, ingress_error_e error_kind
  );
    port: coverpoint error_port {
      bins mmic_0 = {0}; bins mmic_1 = {1}; bins mmic_2 = {2}; bins mmic_3 = {3};
    }
    kind: coverpoint error_kind {
      bins bad_header = {ErrorBadHeader};
      bins crc = {ErrorCrc};
      bins length = {ErrorLength};
      bins gap = {ErrorGap};
      bins late_duplicate = {ErrorLateDuplicate};
      bins late = {ErrorLate};
    }
    port_x_kind: cross port, kind;
  endgroup

  // Write responses by requester
  covergroup write_response_cg;
    requester: coverpoint bid {
      bins cube = {IdCubeWriter};
      bins raw = {IdRawCapture};
      bins doppler = {IdDoppler};
      bins report = {IdReport};
    }
    response: coverpoint bresp {bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};}
    requester_x_response: cross requester, response;
  endgroup

  // Read beats by requester
  covergroup read_response_cg;
    requester: coverpoint rid {bins doppler = {IdDoppler}; bins angle = {IdAngle};}
    response: coverpoint rresp {bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};}
    requester_x_response: cross requester, response;
  endgroup

  // Internal back-pressure by port, lane, requester and table
  covergroup stall_cg;
    ingress_aligner: coverpoint ingress_stall {
      wildcard bins mmic_0 = {4'b???1};
      wildcard bins mmic_1 = {4'b??1?};
      wildcard bins mmic_2 = {4'b?1??};
      wildcard bins mmic_3 = {4'b1???};
    }
    aligner_conditioner: coverpoint aligner_stall {
      wildcard bins lane_0 = {2'b?1}; wildcard bins lane_1 = {2'b1?};
    }
    conditioner_fft: coverpoint conditioner_stall {
      wildcard bins lane_0 = {2'b?1}; wildcard bins lane_1 = {2'b1?};
    }
    fft_writer: coverpoint fft_stall {
      wildcard bins lane_0 = {2'b?1}; wildcard bins lane_1 = {2'b1?};
    }
    write_command: coverpoint write_command_stall {
      wildcard bins cube = {4'b???1};
      wildcard bins raw = {4'b??1?};
      wildcard bins doppler = {4'b?1??};
      wildcard bins report = {4'b1???};
    }
    write_beat: coverpoint write_beat_stall {
      wildcard bins cube = {4'b???1};
      wildcard bins raw = {4'b??1?};
      wildcard bins doppler = {4'b?1??};
      wildcard bins report = {4'b1???};
    }
    read_command: coverpoint read_command_stall {
      wildcard bins doppler = {2'b?1}; wildcard bins angle = {2'b1?};
    }
    read_beat: coverpoint read_beat_stall {
      wildcard bins doppler = {2'b?1}; wildcard bins angle = {2'b1?};
    }
    table_request: coverpoint table_stall {
      wildcard bins range_window = {5'b????1};
      wildcard bins doppler_window = {5'b???1?};
      wildcard bins rx_calibration = {5'b??1??};
      wildcard bins va_calibration = {5'b?1???};
      wildcard bins antenna = {5'b1????};
    }
  endgroup

  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  descriptor_cg     descriptor_cover = new;
  abort_cg          abort_cover = new;
  ingress_error_cg  ingress_error_cover = new;
  write_response_cg write_response_cover = new;
  read_response_cg  read_response_cover = new;
  stall_cg          stall_cover = new;

  // Sample the covergroups on their events
  always @(posedge clk) begin
    if (rst_n) begin
      if (load) begin
        descriptor_cover.sample();
      end
      if (abort_start) begin
        abort_cover.sample();
      end
      for (int unsigned port = 0; port < NumMmic; port++) begin
        if (bad_header[port]) begin
          ingress_error_cover.sample(port, ErrorBadHeader);
        end
        if (crc_error[port]) begin
          ingress_error_cover.sample(port, ErrorCrc);
        end
        if (length_error[port]) begin
          ingress_error_cover.sample(port, ErrorLength);
        end
        if (sequence_gap[port]) begin
          ingress_error_cover.sample(port, ErrorGap);
        end
        if (late_duplicate[port]) begin
          ingress_error_cover.sample(port, ErrorLateDuplicate);
        end
        if (late_fragment[port]) begin
          ingress_error_cover.sample(port, ErrorLate);
        end
      end
      if (bvalid && bready) begin
        write_response_cover.sample();
      end
      if (rvalid && rready) begin
        read_response_cover.sample();
      end
      if (internal_stall) begin
        stall_cover.sample();
      end
    end
  end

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

  // Error classes outside the ingress ports and the responses
  c_error_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) chirp_missing);
  c_error_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_error);
  c_error_list_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) records_dropped != records_dropped_q);
  c_error_raw_truncation :
  cover property (@(posedge clk) disable iff (!rst_n) raw_incomplete);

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

  // Detection and record streams
  c_stall_cfar_angle :
  cover property (@(posedge clk) disable iff (!rst_n) cfar_valid && !cfar_ready);
  c_stall_angle_report :
  cover property (@(posedge clk) disable iff (!rst_n) angle_valid && !angle_ready);

endmodule
