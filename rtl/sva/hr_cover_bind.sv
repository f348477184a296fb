// Cover point bindings

// Frame sequencer
bind hr_frame_seq hr_frame_seq_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctx_open(ctx_open_q)
);

// Aligner event builder
bind hr_aligner_builder hr_aligner_builder_cover u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .close_fire         (close_fire),
    .close_opened       (close_opened),
    .close_ended        (&ended_q[close_slot_q]),
    .close_timer_expired(slot_open_q[close_slot_q] && close_drained),
    .close_cut_set      (cut_valid_q[close_slot_q]),
    .frame_expired      (frame_expired_q[cur_ctx_q])
);

// Memory port
bind hr_mem_port hr_mem_port_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .abort_active     (abort_active_q),
    .reads_outstanding(reads_outstanding),
    .write_error_valid(write_error_valid),
    .tag_open         (tag_open),
    .tag_count        (u_tags.count_q),
    .tag_closed       (u_tags.closed_q),
    .tag_readable     (tag_readable)
);

// Report writer
bind hr_report_source hr_report_source_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .record_fire(record_fire),
    .record_kept(record_kept)
);

// Top level
bind hr_top hr_top_cover #(
    .RANGE_LEN_MAX  (RANGE_LEN_MAX),
    .KEPT_BINS_MAX  (KEPT_BINS_MAX),
    .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX),
    .TX_MAX         (TX_MAX),
    .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX),
    .TABLE_COUNT    (TableCount)
) u_top_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .load(u_frame_seq.load),
    .load_log2_samples(u_frame_seq.new_desc.log2_samples),
    .load_kept_bins(u_frame_seq.new_desc.kept_bins),
    .load_log2_doppler(u_frame_seq.new_desc.log2_doppler),
    .load_tx_count(u_frame_seq.new_desc.tx_count),
    .load_log2_azimuth(u_frame_seq.new_desc.log2_azimuth),
    .post_sizes_differ (
        u_frame_seq.new_desc.log2_samples != seq_post_desc.log2_samples ||
        u_frame_seq.new_desc.kept_bins != seq_post_desc.kept_bins ||
        u_frame_seq.new_desc.log2_doppler != seq_post_desc.log2_doppler ||
        u_frame_seq.new_desc.tx_count != seq_post_desc.tx_count),
    .doppler_busy(doppler_busy),
    .cfar_busy(cfar_busy),
    .angle_busy(angle_busy),
    .report_busy(report_busy),
    .post_busy(seq_post_busy),
    .ctx_open(seq_ctx_open),
    .abort_request(regs_abort_request),
    .abort_active(seq_abort_active),
    .frame_done(seq_frame_done),
    .frame_memory_error(events_frame_status[0]),
    .bad_header(ingress_bad_header),
    .crc_error(ingress_crc_error),
    .length_error(ingress_length_error),
    .sequence_gap(ingress_sequence_gap),
    .late_duplicate(ingress_late_duplicate),
    .late_fragment(aligner_late_fragment),
    .chirp_missing(aligner_chirp_missing),
    .adc_event(conditioner_flag_adc_event),
    .interference_event(conditioner_flag_event),
    .records_dropped(report_records_dropped),
    .raw_incomplete(writer_raw_incomplete_event),
    .write_error(port_write_error_valid),
    .stream_tvalid(stream_tvalid),
    .stream_tready(stream_tready),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rresp(m_axi_rresp),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .ingress_valid(ingress_aligner_valid),
    .ingress_ready(aligner_ingress_ready),
    .aligner_valid(aligner_conditioner_valid),
    .aligner_ready(conditioner_aligner_ready),
    .conditioner_valid(conditioner_fft_valid),
    .conditioner_ready(fft_conditioner_ready),
    .fft_valid(fft_writer_valid),
    .fft_ready(writer_fft_ready),
    .wr_cmd_valid(port_wr_cmd_valid),
    .wr_cmd_ready(port_wr_cmd_ready),
    .wr_beat_valid(port_wr_beat_valid),
    .wr_beat_ready(port_wr_beat_ready),
    .rd_cmd_valid(port_rd_cmd_valid),
    .rd_cmd_ready(port_rd_cmd_ready),
    .rd_beat_valid(port_rd_beat_valid),
    .rd_beat_ready(port_rd_beat_ready),
    .cfar_valid(cfar_angle_valid),
    .cfar_ready(angle_cfar_ready),
    .angle_valid(angle_report_valid),
    .angle_ready(report_angle_ready),
    .table_valid(regs_table_req_valid),
    .table_ready(regs_table_req_ready)
);
