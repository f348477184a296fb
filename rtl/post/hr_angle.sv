// Angle engine

module hr_angle
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    parameter int unsigned TX_MAX = 12
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             abort_active,
    // The descriptor travels whole between the post units, and this one reads its angle fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  AxiAddrWidth-1:12] cube_base,
    input  logic       [  AxiAddrWidth-1:12] spare_base,
    input  logic       [        NumTags-1:0] tag_readable,
    input  logic                             det_valid,
    output logic                             det_ready,
    input  detection_t                       det,
    input  logic                             cfar_done,
    output logic                             rd_cmd_valid,
    input  logic                             rd_cmd_ready,
    output rd_cmd_t                          rd_cmd,
    input  logic                             rd_beat_valid,
    output logic                             rd_beat_ready,
    input  rd_beat_t                         rd_beat,
    input  logic                             table_req_valid,
    output logic                             table_req_ready,
    input  table_req_t                       table_req,
    output logic                             table_rsp_valid,
    output logic       [   ApbDataWidth-1:0] table_rsp_data,
    output logic                             record_valid,
    input  logic                             record_ready,
    output record_t                          record,
    output logic                             detections_end,
    output logic                             busy,
    output logic       [EventCountWidth-1:0] sat_event_count
);

  localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX);
  localparam int unsigned ChannelWidth = $clog2(16 * TX_MAX);
  localparam int unsigned GridAddrWidth = Log2AzimuthMax + 1;
  localparam int unsigned SpectrumAddrWidth = Log2AzimuthMax + 2;
  localparam int unsigned InFlightWidth = 8;

  // Build sizes within the shared package widths
  if (AZIMUTH_LEN_MAX > AzimuthLenMax || AZIMUTH_LEN_MAX < 16 || TX_MAX > TxMax)
  begin : g_size_check
    $error("hr_angle: build maxima outside the package limits");
  end

  // Frame configuration
  logic                                      busy_q;
  logic                                      done_seen_q;
  logic                                      end_q;
  logic              [    InFlightWidth-1:0] in_flight_q;
  logic              [          TxWidth-1:0] cfg_tx_count_q;
  logic              [     Log2LenWidth-1:0] cfg_log2_doppler_q;
  logic              [     Log2LenWidth-1:0] cfg_log2_azimuth_q;
  logic              [   Log2AzimuthMax-1:0] cfg_az_scale_q;
  logic              [                  3:0] cfg_az_shift_q;
  logic              [                  3:0] cfg_el_scale_q;
  logic              [                  3:0] cfg_el_shift_q;
  logic              [                  7:0] cfg_second_threshold_q;
  logic              [                 31:0] cfg_reciprocal_q;
  logic                                      cfg_bank_va_cal_q;
  logic                                      cfg_bank_antenna_q;
  logic              [    AxiAddrWidth-1:12] cfg_cube_base_q;
  logic              [    AxiAddrWidth-1:12] cfg_spare_base_q;

  // Gather to correction
  logic                                      gather_det_ready;
  logic                                      gather_rd_cmd_valid;
  logic                                      gather_rd_beat_ready;
  logic                                      record_out_valid;
  logic                                      gather_correct_info_valid;
  logic                                      gather_correct_info_ready;
  scaled_detection_t                         gather_correct_info_detection;
  logic              [                 31:0] gather_correct_info_step;
  logic                                      gather_correct_beat_valid;
  logic                                      gather_correct_beat_ready;
  logic              [     AxiDataWidth-1:0] gather_correct_beat_data;

  // Correction and tables
  logic                                      correct_tables_lookup_enable;
  logic              [     ChannelWidth-1:0] correct_tables_lookup_channel;
  logic                                      tables_correct_lookup_blocked;
  cal_t                                      tables_correct_va_cal;
  logic                                      tables_correct_antenna_enable;
  logic              [     AzimuthWidth-1:0] tables_correct_antenna_column;
  logic              [   ElevationWidth-1:0] tables_correct_antenna_row;

  // Correction to grid
  logic                                      correct_grid_claim_valid;
  logic                                      correct_grid_claim_buffer;
  scaled_detection_t                         correct_grid_claim_detection;
  logic                                      correct_grid_acc_valid;
  logic                                      correct_grid_acc_buffer;
  logic                                      correct_grid_acc_enable;
  logic              [   ElevationWidth-1:0] correct_grid_acc_row;
  logic              [   Log2AzimuthMax-1:0] correct_grid_acc_column;
  iq16_t                                     correct_grid_acc_value;
  logic                                      correct_grid_acc_last;
  logic              [                  1:0] grid_correct_free;

  // Grid to azimuth
  logic              [                  1:0] grid_azimuth_full;
  scaled_detection_t                         grid_azimuth_detection           [        2];
  logic              [                  1:0] grid_azimuth_halves              [        2];
  logic                                      azimuth_grid_read_enable;
  logic                                      azimuth_grid_read_buffer;
  logic              [    GridAddrWidth-1:0] azimuth_grid_read_address;
  logic                                      azimuth_grid_read_last;
  iq16_t                                     grid_azimuth_read_data           [GridLanes];

  // Azimuth, profile and spectrum
  logic                                      azimuth_profile_z_valid;
  logic                                      azimuth_profile_z_first;
  logic                                      azimuth_profile_z_last;
  logic                                      azimuth_profile_z_half;
  logic                                      azimuth_profile_z_alone;
  logic                                      azimuth_profile_z_buffer;
  logic              [   Log2AzimuthMax-1:0] azimuth_profile_z_bin;
  iq16_t                                     azimuth_profile_z_value          [GridLanes];
  logic                                      azimuth_spectrum_write_enable;
  logic              [SpectrumAddrWidth-1:0] azimuth_spectrum_write_address;
  logic              [     AxiDataWidth-1:0] azimuth_spectrum_write_data;
  scaled_detection_t                         azimuth_elevation_detection      [        2];
  logic              [                  1:0] azimuth_elevation_halves         [        2];

  // Profile to search
  logic                                      profile_search_valid;
  logic                                      profile_search_first;
  logic                                      profile_search_last;
  logic                                      profile_search_buffer;
  logic              [   Log2AzimuthMax-1:0] profile_search_bin;
  logic              [       PowerWidth-1:0] profile_search_power;

  // Handshake that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      profile_search_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Search to elevation to record
  logic                                      search_elevation_job_valid;
  logic                                      search_elevation_job_ready;
  peak_job_t                                 search_elevation_job;
  logic                                      elevation_spectrum_read_enable;
  logic              [SpectrumAddrWidth-1:0] elevation_spectrum_read_address;
  logic              [     AxiDataWidth-1:0] spectrum_elevation_read_data;
  logic                                      elevation_azimuth_release_valid;
  logic                                      elevation_azimuth_release_buffer;
  logic                                      elevation_record_item_valid;
  logic                                      elevation_record_item_ready;
  peak_item_t                                elevation_record_item;
  logic                                      record_detection_done;

  // Saturation events of every step
  logic              [                  1:0] correct_sat_count;
  logic                                      grid_sat_event;
  logic              [  EventCountWidth-1:0] azimuth_sat_count;
  logic                                      profile_sat_event;
  logic              [                  4:0] elevation_sat_count;
  logic                                      record_sat_event;
  logic              [  EventCountWidth-1:0] sat_event_count_q;

  // Register the abort
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                      abort_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_active_q <= 1'b0;
    end else begin
      abort_active_q <= abort_active;
    end
  end

  // Latch the frame configuration at start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_tx_count_q         <= TxWidth'(1);
      cfg_log2_doppler_q     <= Log2LenWidth'(4);
      cfg_log2_azimuth_q     <= Log2LenWidth'(4);
      cfg_az_scale_q         <= '0;
      cfg_az_shift_q         <= '0;
      cfg_el_scale_q         <= '0;
      cfg_el_shift_q         <= '0;
      cfg_second_threshold_q <= '0;
      cfg_reciprocal_q       <= '0;
      cfg_bank_va_cal_q      <= 1'b0;
      cfg_bank_antenna_q     <= 1'b0;
      cfg_cube_base_q        <= '0;
      cfg_spare_base_q       <= '0;
    end else if (start) begin
      cfg_tx_count_q         <= cfg.tx_count;
      cfg_log2_doppler_q     <= cfg.log2_doppler;
      cfg_log2_azimuth_q     <= cfg.log2_azimuth;
      cfg_az_scale_q         <= cfg.az_scale[Log2AzimuthMax-1:0];
      cfg_az_shift_q         <= cfg.az_shift;
      cfg_el_scale_q         <= cfg.el_scale;
      cfg_el_shift_q         <= cfg.el_shift;
      cfg_second_threshold_q <= cfg.second_threshold;
      cfg_reciprocal_q       <= cfg.reciprocal;
      cfg_bank_va_cal_q      <= cfg.bank_va_cal;
      cfg_bank_antenna_q     <= cfg.bank_antenna;
      cfg_cube_base_q        <= cube_base;
      cfg_spare_base_q       <= spare_base;
    end
  end

  // Request nothing, take every beat and detection, and pass nothing on while an abort runs
  assign rd_cmd_valid = gather_rd_cmd_valid && !abort_active_q;
  assign rd_beat_ready = gather_rd_beat_ready || abort_active_q;
  assign det_ready = gather_det_ready || abort_active_q;
  assign record_valid = record_out_valid && !abort_active_q;

  // Count detections until their last record leaves
  // The end of detections follows CFAR's done once nothing is left inside.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      done_seen_q <= 1'b0;
      end_q       <= 1'b0;
      in_flight_q <= '0;
    end else if (abort_active_q) begin
      busy_q      <= 1'b0;
      done_seen_q <= 1'b0;
      end_q       <= 1'b0;
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightWidth'(det_valid && det_ready) -
          InFlightWidth'(record_detection_done);
      end_q <= done_seen_q && in_flight_q == '0 && !end_q;
      if (start) begin
        busy_q      <= 1'b1;
        done_seen_q <= 1'b0;
      end else begin
        if (cfar_done) begin
          done_seen_q <= 1'b1;
        end
        if (end_q) begin
          busy_q      <= 1'b0;
          done_seen_q <= 1'b0;
        end
      end
    end
  end

  assign detections_end = end_q && !abort_active_q;
  assign busy = busy_q;

  hr_angle_gather u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (abort_active_q),
      .cfg_tx_count    (cfg_tx_count_q),
      .cfg_log2_doppler(cfg_log2_doppler_q),
      .cfg_reciprocal  (cfg_reciprocal_q),
      .cfg_cube_base   (cfg_cube_base_q),
      .cfg_spare_base  (cfg_spare_base_q),
      .tag_readable    (tag_readable),
      .det_valid       (det_valid),
      .det_ready       (gather_det_ready),
      .det             (det),
      .rd_cmd_valid    (gather_rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd          (rd_cmd),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat_ready   (gather_rd_beat_ready),
      .rd_beat         (rd_beat),
      .info_valid      (gather_correct_info_valid),
      .info_ready      (gather_correct_info_ready),
      .info_detection  (gather_correct_info_detection),
      .info_step       (gather_correct_info_step),
      .beat_valid      (gather_correct_beat_valid),
      .beat_ready      (gather_correct_beat_ready),
      .beat_data       (gather_correct_beat_data)
  );

  hr_angle_tables #(
      .TX_MAX(TX_MAX)
  ) u_tables (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_req_valid      (table_req_valid),
      .table_req_ready      (table_req_ready),
      .table_req            (table_req),
      .table_rsp_valid      (table_rsp_valid),
      .table_rsp_data       (table_rsp_data),
      .cfg_bank_va_cal      (cfg_bank_va_cal_q),
      .cfg_bank_antenna     (cfg_bank_antenna_q),
      .lookup_enable        (correct_tables_lookup_enable),
      .lookup_channel       (correct_tables_lookup_channel),
      .lookup_blocked       (tables_correct_lookup_blocked),
      .lookup_va_cal        (tables_correct_va_cal),
      .lookup_antenna_enable(tables_correct_antenna_enable),
      .lookup_antenna_column(tables_correct_antenna_column),
      .lookup_antenna_row   (tables_correct_antenna_row)
  );

  hr_angle_correct #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX),
      .TX_MAX         (TX_MAX)
  ) u_correct (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (abort_active_q),
      .cfg_tx_count         (cfg_tx_count_q),
      .cfg_log2_azimuth     (cfg_log2_azimuth_q),
      .info_valid           (gather_correct_info_valid),
      .info_ready           (gather_correct_info_ready),
      .info_detection       (gather_correct_info_detection),
      .info_step            (gather_correct_info_step),
      .beat_valid           (gather_correct_beat_valid),
      .beat_ready           (gather_correct_beat_ready),
      .beat_data            (gather_correct_beat_data),
      .lookup_enable        (correct_tables_lookup_enable),
      .lookup_channel       (correct_tables_lookup_channel),
      .lookup_blocked       (tables_correct_lookup_blocked),
      .lookup_va_cal        (tables_correct_va_cal),
      .lookup_antenna_enable(tables_correct_antenna_enable),
      .lookup_antenna_column(tables_correct_antenna_column),
      .lookup_antenna_row   (tables_correct_antenna_row),
      .grid_free            (grid_correct_free),
      .claim_valid          (correct_grid_claim_valid),
      .claim_buffer         (correct_grid_claim_buffer),
      .claim_detection      (correct_grid_claim_detection),
      .acc_valid            (correct_grid_acc_valid),
      .acc_buffer           (correct_grid_acc_buffer),
      .acc_enable           (correct_grid_acc_enable),
      .acc_row              (correct_grid_acc_row),
      .acc_column           (correct_grid_acc_column),
      .acc_value            (correct_grid_acc_value),
      .acc_last             (correct_grid_acc_last),
      .sat_count            (correct_sat_count)
  );

  hr_angle_grid #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX)
  ) u_grid (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (abort_active_q),
      .claim_valid      (correct_grid_claim_valid),
      .claim_buffer     (correct_grid_claim_buffer),
      .claim_detection  (correct_grid_claim_detection),
      .acc_valid        (correct_grid_acc_valid),
      .acc_buffer       (correct_grid_acc_buffer),
      .acc_enable       (correct_grid_acc_enable),
      .acc_row          (correct_grid_acc_row),
      .acc_column       (correct_grid_acc_column),
      .acc_value        (correct_grid_acc_value),
      .acc_last         (correct_grid_acc_last),
      .feed_read_enable (azimuth_grid_read_enable),
      .feed_read_buffer (azimuth_grid_read_buffer),
      .feed_read_address(azimuth_grid_read_address),
      .feed_read_last   (azimuth_grid_read_last),
      .feed_read_data   (grid_azimuth_read_data),
      .grid_free        (grid_correct_free),
      .grid_full        (grid_azimuth_full),
      .grid_detection   (grid_azimuth_detection),
      .grid_halves      (grid_azimuth_halves),
      .sat_event        (grid_sat_event)
  );

  // Let the search take every profile value
  // The search forms a job within 10 cycles of its last profile value, while the next profile
  // starts at least 16 cycles later (the azimuth feed spaces detections of one half). It waits
  // longer only while the elevation stage holds the previous job, and that stage then also holds
  // the spectrum buffer that the next profile needs, so the feed cannot start it. The bound
  // checker asserts that no value is refused.
  hr_angle_azimuth #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX)
  ) u_azimuth (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clear                  (abort_active_q),
      .cfg_log2_azimuth       (cfg_log2_azimuth_q),
      .cfg_az_scale           (cfg_az_scale_q),
      .cfg_az_shift           (cfg_az_shift_q),
      .grid_full              (grid_azimuth_full),
      .grid_detection         (grid_azimuth_detection),
      .grid_halves            (grid_azimuth_halves),
      .feed_read_enable       (azimuth_grid_read_enable),
      .feed_read_buffer       (azimuth_grid_read_buffer),
      .feed_read_address      (azimuth_grid_read_address),
      .feed_read_last         (azimuth_grid_read_last),
      .feed_read_data         (grid_azimuth_read_data),
      .spectrum_release_valid (elevation_azimuth_release_valid),
      .spectrum_release_buffer(elevation_azimuth_release_buffer),
      .spectrum_detection     (azimuth_elevation_detection),
      .spectrum_halves        (azimuth_elevation_halves),
      .spectrum_write_enable  (azimuth_spectrum_write_enable),
      .spectrum_write_address (azimuth_spectrum_write_address),
      .spectrum_write_data    (azimuth_spectrum_write_data),
      .z_valid                (azimuth_profile_z_valid),
      .z_first                (azimuth_profile_z_first),
      .z_last                 (azimuth_profile_z_last),
      .z_half                 (azimuth_profile_z_half),
      .z_alone                (azimuth_profile_z_alone),
      .z_buffer               (azimuth_profile_z_buffer),
      .z_bin                  (azimuth_profile_z_bin),
      .z_value                (azimuth_profile_z_value),
      .sat_count              (azimuth_sat_count)
  );

  // Keep both spectrum buffers for the elevation columns
  hr_ram_1r1w #(
      .WIDTH(AxiDataWidth),
      .DEPTH(4 * AZIMUTH_LEN_MAX)
  ) u_spectrum (
      .clk          (clk),
      .write_enable (azimuth_spectrum_write_enable),
      .write_address(azimuth_spectrum_write_address),
      .write_data   (azimuth_spectrum_write_data),
      .read_enable  (elevation_spectrum_read_enable),
      .read_address (elevation_spectrum_read_address),
      .read_data    (spectrum_elevation_read_data)
  );

  hr_angle_profile #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX)
  ) u_profile (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (abort_active_q),
      .z_valid       (azimuth_profile_z_valid),
      .z_first       (azimuth_profile_z_first),
      .z_last        (azimuth_profile_z_last),
      .z_half        (azimuth_profile_z_half),
      .z_alone       (azimuth_profile_z_alone),
      .z_buffer      (azimuth_profile_z_buffer),
      .z_bin         (azimuth_profile_z_bin),
      .z_value       (azimuth_profile_z_value),
      .profile_valid (profile_search_valid),
      .profile_first (profile_search_first),
      .profile_last  (profile_search_last),
      .profile_buffer(profile_search_buffer),
      .profile_bin   (profile_search_bin),
      .profile_power (profile_search_power),
      .sat_event     (profile_sat_event)
  );

  hr_angle_search #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX)
  ) u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (abort_active_q),
      .cfg_log2_azimuth    (cfg_log2_azimuth_q),
      .cfg_second_threshold(cfg_second_threshold_q),
      .profile_valid       (profile_search_valid),
      .profile_ready       (profile_search_ready),
      .profile_first       (profile_search_first),
      .profile_last        (profile_search_last),
      .profile_buffer      (profile_search_buffer),
      .profile_bin         (profile_search_bin),
      .profile_power       (profile_search_power),
      .job_valid           (search_elevation_job_valid),
      .job_ready           (search_elevation_job_ready),
      .job                 (search_elevation_job)
  );

  hr_angle_elevation #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX)
  ) u_elevation (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clear                  (abort_active_q),
      .cfg_el_scale           (cfg_el_scale_q),
      .cfg_el_shift           (cfg_el_shift_q),
      .job_valid              (search_elevation_job_valid),
      .job_ready              (search_elevation_job_ready),
      .job                    (search_elevation_job),
      .spectrum_detection     (azimuth_elevation_detection),
      .spectrum_halves        (azimuth_elevation_halves),
      .spectrum_read_enable   (elevation_spectrum_read_enable),
      .spectrum_read_address  (elevation_spectrum_read_address),
      .spectrum_read_data     (spectrum_elevation_read_data),
      .spectrum_release_valid (elevation_azimuth_release_valid),
      .spectrum_release_buffer(elevation_azimuth_release_buffer),
      .item_valid             (elevation_record_item_valid),
      .item_ready             (elevation_record_item_ready),
      .item                   (elevation_record_item),
      .sat_count              (elevation_sat_count)
  );

  hr_angle_record u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (abort_active_q),
      .cfg_log2_azimuth(cfg_log2_azimuth_q),
      .item_valid      (elevation_record_item_valid),
      .item_ready      (elevation_record_item_ready),
      .item            (elevation_record_item),
      .record_valid    (record_out_valid),
      .record_ready    (record_ready),
      .record          (record),
      .detection_done  (record_detection_done),
      .sat_event       (record_sat_event)
  );

  // Add up the saturation events of the cycle
  // Each source is registered, and every event of a detection arrives here before its last
  // record leaves, so the count is complete when the end of detections is signalled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event_count_q <= '0;
    end else if (abort_active_q) begin
      sat_event_count_q <= '0;
    end else begin
      sat_event_count_q <= EventCountWidth'(correct_sat_count) + EventCountWidth'(grid_sat_event) +
          azimuth_sat_count + EventCountWidth'(profile_sat_event) +
          EventCountWidth'(elevation_sat_count) + EventCountWidth'(record_sat_event);
    end
  end

  assign sat_event_count = sat_event_count_q;

endmodule
