// Checker bindings of the common library

bind hr_fifo hr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n && !clear),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .fill_count(fill_count)
);

bind hr_fifo_ram hr_fifo_ram_chk u_fifo_ram_chk (
    .clk           (clk),
    .rst_n         (rst_n && !clear),
    .read_pending_q(read_pending_q),
    .prefetch_ready(prefetch_ready)
);

bind hr_skid hr_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n && !clear),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
