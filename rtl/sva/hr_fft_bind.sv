// Checker bindings of the FFT core

bind hr_fft_sdf hr_fft_sdf_chk #(
    .LOG2_MAX (LOG2_MAX),
    .TAG_WIDTH(TAG_WIDTH),
    .CONTEXTS (CONTEXTS),
    .LANES    (LANES)
) u_fft_sdf_chk (
    .clk            (clk),
    .rst_n          (rst_n && !clear),
    .enable         (enable),
    .cfg_log2_len   (cfg_log2_len),
    .cfg_scale      (cfg_scale),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_first       (in_first),
    .in_data        (in_data),
    .in_tag         (in_tag),
    .in_context     (in_context),
    .out_valid      (out_valid),
    .out_first      (out_first),
    .out_last       (out_last),
    .out_bin        (out_bin),
    .out_data       (out_data),
    .out_tag        (out_tag),
    .sat_event_count(sat_event_count),
    .in_at_first    (in_at_first),
    .input_valid_q  (input_valid_q),
    .in_position_q  (in_position_q),
    .in_flight_q    (in_flight_q),
    .final_valid    (final_valid),
    .length_log2_q  (length_log2_q),
    .stage_scale_q  (stage_scale_q),
    .tag_count_q    (tag_count_q),
    .sat_residual   (sat_residual_q)
);

bind hr_fft_stage hr_fft_stage_chk #(
    .DELAY(DELAY)
) u_fft_stage_chk (
    .clk             (clk),
    .rst_n           (rst_n && !clear),
    .cfg_active      (cfg_active),
    .butterfly_phase (butterfly_phase),
    .butterfly_accept(butterfly_accept),
    .delay_head_valid(delay_head_valid),
    .count_q         (count_q),
    .pending_q       (pending_q)
);

bind hr_fft_delay hr_fft_delay_chk #(
    .DEPTH(DEPTH)
) u_fft_delay_chk (
    .clk       (clk),
    .rst_n     (rst_n && !clear),
    .enable    (enable),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid)
);
