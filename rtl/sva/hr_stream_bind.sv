// Stream checker bindings

// Ingress
bind hr_ingress hr_stream_chk #(
    .WIDTH      ($bits(s_axis_tdata) + 1),
    .RESET_READY(1'b1)
) u_input_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (s_axis_tvalid),
    .ready   (s_axis_tready),
    .data    ({s_axis_tlast, s_axis_tdata}),
    .withdraw(1'b0)
);

bind hr_ingress hr_stream_chk #(
    .WIDTH      ($bits(frag_beat)),
    .RESET_VALID(1'b1)
) u_output_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (frag_valid),
    .ready   (frag_ready),
    .data    (frag_beat),
    .withdraw(1'b0)
);

// Chirp aligner
bind hr_aligner hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::frag_beat_t)),
    .STREAMS    (NUM_MMIC),
    .RESET_READY(1'b1)
) u_input_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (frag_valid),
    .ready   (frag_ready),
    .data    (frag_beat),
    .withdraw(1'b0)
);

bind hr_aligner hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::lane_t)),
    .STREAMS    (hr_pkg::NumLanes),
    .RESET_VALID(1'b1)
) u_output_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (lane_valid),
    .ready   (lane_ready),
    .data    (lane_data),
    .withdraw(1'b0)
);

// Conditioner
bind hr_conditioner hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::lane_t)),
    .STREAMS    (hr_pkg::NumLanes),
    .RESET_READY(1'b1)
) u_input_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (lane_in_valid),
    .ready   (lane_in_ready),
    .data    (lane_in),
    .withdraw(1'b0)
);

bind hr_conditioner hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::lane_t)),
    .STREAMS    (hr_pkg::NumLanes),
    .RESET_VALID(1'b1)
) u_output_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (lane_out_valid),
    .ready   (lane_out_ready),
    .data    (lane_out),
    .withdraw(1'b0)
);

bind hr_conditioner hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::table_req_t)),
    .RESET_READY(1'b1)
) u_table_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (table_req_valid),
    .ready   (table_req_ready),
    .data    (table_req),
    .withdraw(1'b0)
);

// Cube writer, whose range input an abort withdraws
// The range FFT clears its output skid on the flush and hides its valid meanwhile, and the
// writer drops whatever a flush offers, so a stalled item may vanish in the flush's first cycle.
bind hr_cube_writer hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::range_out_t)),
    .STREAMS    (hr_pkg::NumLanes),
    .RESET_READY(1'b1)
) u_input_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (range_in_valid),
    .ready   (range_in_ready),
    .data    (range_in),
    .withdraw(flush_q)
);

bind hr_cube_writer hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_cmd_t)),
    .RESET_VALID(1'b1)
) u_command_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_cmd_valid),
    .ready   (wr_cmd_ready),
    .data    (wr_cmd),
    .withdraw(1'b0)
);

bind hr_cube_writer hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_beat_t)),
    .RESET_VALID(1'b1)
) u_beat_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_beat_valid),
    .ready   (wr_beat_ready),
    .data    (wr_beat),
    .withdraw(1'b0)
);

// Raw capture writer
bind hr_cube_writer_raw hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_cmd_t)),
    .RESET_VALID(1'b1)
) u_command_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_cmd_valid),
    .ready   (wr_cmd_ready),
    .data    (wr_cmd),
    .withdraw(1'b0)
);

bind hr_cube_writer_raw hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_beat_t)),
    .RESET_VALID(1'b1)
) u_beat_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_beat_valid),
    .ready   (wr_beat_ready),
    .data    (wr_beat),
    .withdraw(1'b0)
);

// Doppler engine, checked outside aborts
bind hr_doppler hr_stream_chk #(
    .WIDTH($bits(rd_cmd))
) u_read_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (rd_cmd_valid),
    .ready   (rd_cmd_ready),
    .data    (rd_cmd),
    .withdraw(1'b0)
);

bind hr_doppler hr_stream_chk #(
    .WIDTH($bits(wr_cmd))
) u_command_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (wr_cmd_valid),
    .ready   (wr_cmd_ready),
    .data    (wr_cmd),
    .withdraw(1'b0)
);

bind hr_doppler hr_stream_chk #(
    .WIDTH($bits(wr_beat))
) u_beat_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (wr_beat_valid),
    .ready   (wr_beat_ready),
    .data    (wr_beat),
    .withdraw(1'b0)
);

bind hr_doppler hr_stream_chk #(
    .WIDTH($bits(feed_data))
) u_feed_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (feed_valid),
    .ready   (feed_ready),
    .data    (feed_data),
    .withdraw(1'b0)
);

// CFAR detections, which an abort drops
bind hr_cfar hr_stream_chk #(
    .WIDTH($bits(det))
) u_detection_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (det_valid),
    .ready   (det_ready),
    .data    (det),
    .withdraw(abort_q)
);

// Report writer, whose streams an abort withdraws
bind hr_report hr_stream_chk #(
    .WIDTH($bits(record))
) u_record_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (record_valid),
    .ready   (record_ready),
    .data    (record),
    .withdraw(1'b0)
);

bind hr_report hr_stream_chk #(
    .WIDTH($bits(wr_cmd))
) u_command_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (wr_cmd_valid),
    .ready   (wr_cmd_ready),
    .data    (wr_cmd),
    .withdraw(1'b0)
);

bind hr_report hr_stream_chk #(
    .WIDTH($bits(wr_beat))
) u_beat_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n && !abort_active_q),
    .valid   (wr_beat_valid),
    .ready   (wr_beat_ready),
    .data    (wr_beat),
    .withdraw(1'b0)
);

// Memory port requesters
// Excuse the requester streams during an abort
// A writer drops a burst the port holds nothing of and fills a begun one with zero beats.
// The port checker allows exactly that and no other change. A reader drops a command that the
// port has not taken.
bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_cmd_t)),
    .STREAMS    (hr_mem_port_pkg::NumWriters),
    .RESET_READY(1'b1)
) u_command_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_cmd_valid),
    .ready   (wr_cmd_ready),
    .data    (wr_cmd),
    .withdraw(abort_active_q)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::wr_beat_t)),
    .STREAMS    (hr_mem_port_pkg::NumWriters),
    .RESET_READY(1'b1)
) u_beat_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (wr_beat_valid),
    .ready   (wr_beat_ready),
    .data    (wr_beat),
    .withdraw(abort_active_q)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::rd_cmd_t)),
    .STREAMS    (hr_mem_port_pkg::NumReaders),
    .RESET_READY(1'b1)
) u_read_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (rd_cmd_valid),
    .ready   (rd_cmd_ready),
    .data    (rd_cmd),
    .withdraw(abort_active_q)
);

// Memory port read data, which an abort flushes
bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits(hr_pkg::rd_beat_t)),
    .STREAMS    (hr_mem_port_pkg::NumReaders),
    .RESET_VALID(1'b1)
) u_data_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (rd_beat_valid),
    .ready   (rd_beat_ready),
    .data    (rd_beat),
    .withdraw(abort_active_q)
);

// Memory port AXI channels
bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits({m_axi_awid, m_axi_awaddr, m_axi_awlen})),
    .RESET_VALID(1'b1)
) u_aw_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (m_axi_awvalid),
    .ready   (m_axi_awready),
    .data    ({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
    .withdraw(1'b0)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits({m_axi_wdata, m_axi_wlast})),
    .RESET_VALID(1'b1)
) u_w_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (m_axi_wvalid),
    .ready   (m_axi_wready),
    .data    ({m_axi_wdata, m_axi_wlast}),
    .withdraw(1'b0)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits({m_axi_bid, m_axi_bresp})),
    .RESET_READY(1'b1)
) u_b_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (m_axi_bvalid),
    .ready   (m_axi_bready),
    .data    ({m_axi_bid, m_axi_bresp}),
    .withdraw(1'b0)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits({m_axi_arid, m_axi_araddr, m_axi_arlen})),
    .RESET_VALID(1'b1)
) u_ar_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (m_axi_arvalid),
    .ready   (m_axi_arready),
    .data    ({m_axi_arid, m_axi_araddr, m_axi_arlen}),
    .withdraw(1'b0)
);

bind hr_mem_port hr_stream_chk #(
    .WIDTH      ($bits({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast})),
    .RESET_READY(1'b1)
) u_r_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (m_axi_rvalid),
    .ready   (m_axi_rready),
    .data    ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
    .withdraw(1'b0)
);

// Register table requests, which share one payload
bind hr_regs hr_stream_chk #(
    .WIDTH      ($bits(table_req)),
    .STREAMS    ($bits(table_req_valid)),
    .RESET_VALID(1'b1)
) u_table_stream_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (table_req_valid),
    .ready   (table_req_ready),
    .data    ({$bits(table_req_valid) {table_req}}),
    .withdraw(1'b0)
);
