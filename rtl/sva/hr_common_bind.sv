// Checker bindings of the common library

bind hr_fifo hr_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n && !clear),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .fill_count(fill_count)
);

bind hr_fifo hr_stream_chk #(
    .WIDTH        (WIDTH),
    .RESET_VALID  (1'b1),
    .RESET_AT_EDGE(1'b1)
) u_pop_chk (
    .clk     (clk),
    .rst_n   (rst_n && !clear),
    .valid   (pop_valid),
    .ready   (pop_ready),
    .data    (pop_data),
    .withdraw(1'b0)
);

bind hr_fifo_ram hr_fifo_ram_chk u_fifo_ram_chk (
    .clk           (clk),
    .rst_n         (rst_n && !clear),
    .read_pending_q(read_pending_q),
    .prefetch_ready(prefetch_ready)
);

bind hr_skid hr_skid_chk u_skid_chk (
    .clk     (clk),
    .rst_n   (rst_n && !clear),
    .in_ready(in_ready)
);

bind hr_skid hr_stream_chk #(
    .WIDTH        (WIDTH),
    .RESET_VALID  (1'b1),
    .RESET_AT_EDGE(1'b1)
) u_out_chk (
    .clk     (clk),
    .rst_n   (rst_n && !clear),
    .valid   (out_valid),
    .ready   (out_ready),
    .data    (out_data),
    .withdraw(1'b0)
);

bind hr_ram_1r1w_packed hr_ram_packed_chk #(
    .WORD_ADDRESS_WIDTH(WordAddressWidth)
) u_packed_chk (
    .clk         (clk),
    .write_enable(write_enable),
    .write_word  (write_word),
    .read_enable (read_enable),
    .read_word   (read_word)
);
