// Checker bindings of the ingest chain

bind hr_conditioner hr_conditioner_chk u_conditioner_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lane_in_valid   (lane_in_valid),
    .lane_in_ready   (lane_in_ready),
    .lane_in         (lane_in),
    .lane_out_valid  (lane_out_valid),
    .lane_out_ready  (lane_out_ready),
    .lane_out        (lane_out),
    .access_pending_q(access_pending_q),
    .table_req_valid (table_req_valid),
    .table_req_ready (table_req_ready),
    .table_req       (table_req),
    .table_rsp_valid (table_rsp_valid)
);

bind hr_range_fft_path hr_range_fft_chk #(
    .COUNT_WIDTH($bits(started_q))
) u_range_fft_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_in_valid  (lane_in_valid),
    .lane_in_ready  (lane_in_ready),
    .lane_in        (lane_in),
    .range_out_valid(range_out_valid),
    .range_out_ready(range_out_ready),
    .range_out      (range_out),
    .enable         (enable),
    .marker_due     (marker_due),
    .started_q      (started_q),
    .finished_q     (finished_q)
);

bind hr_cube_writer hr_cube_writer_chk u_cube_writer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_info       (ctx_info),
    .range_in_valid (range_in_valid),
    .range_in_ready (range_in_ready),
    .range_in       (range_in),
    .wr_cmd_valid   (wr_cmd_valid),
    .wr_cmd_ready   (wr_cmd_ready),
    .wr_cmd         (wr_cmd),
    .wr_cmd_ctx     (issue_out.ctx),
    .wr_beat_valid  (wr_beat_valid),
    .wr_beat_ready  (wr_beat_ready),
    .wr_beat        (wr_beat),
    .tag_close_valid(tag_close_valid),
    .tag_close_tag  (tag_close_tag),
    .tag_close_ctx  (tag_close_ctx),
    .row_request    (row_request),
    .grant          (grant),
    .beat_push_valid({g_path[1].u_path.read_valid_s2, g_path[0].u_path.read_valid_s2}),
    .beat_push_ready({g_path[1].u_path.beat_push_ready, g_path[0].u_path.beat_push_ready}),
    .half_free      ({g_path[1].u_path.half_free_q, g_path[0].u_path.half_free_q}),
    .half_full      ({g_path[1].u_path.half_full_q, g_path[0].u_path.half_full_q})
);
