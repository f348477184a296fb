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
    .force_close        (force_close),
    .frame_expired      (frame_expired_q[cur_ctx_q])
);

// Memory port
bind hr_mem_port hr_mem_port_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .abort_active     (abort_active),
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
