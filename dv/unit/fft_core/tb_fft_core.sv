// FFT core testbench top

module tb_fft_core #(
    parameter int unsigned CORES = 3
) (
    input  logic        clk,
    input  logic        rst_n          [CORES],
    input  logic        enable         [CORES],
    input  logic [ 3:0] cfg_log2_len   [CORES],
    input  logic [ 9:0] cfg_scale      [CORES],
    input  logic        in_valid       [CORES],
    output logic        in_ready       [CORES],
    input  logic        in_first       [CORES],
    input  logic [47:0] in_data        [CORES],
    input  logic [ 7:0] in_tag         [CORES],
    output logic        out_valid      [CORES],
    output logic        out_first      [CORES],
    output logic        out_last       [CORES],
    output logic [ 9:0] out_bin        [CORES],
    output logic [47:0] out_data       [CORES],
    output logic [ 7:0] out_tag        [CORES],
    output logic [ 3:0] sat_event_count[CORES]
);

  localparam int unsigned TagWidth = 8;

  // Build the range, azimuth and elevation sizes side by side
  for (genvar core = 0; core < CORES; core++) begin : g_core
    localparam int unsigned Log2Max = (core == 0) ? 10 : ((core == 1) ? 7 : 4);

    logic [Log2Max-1:0] core_out_bin;

    hr_fft_sdf #(
        .LOG2_MAX (Log2Max),
        .TAG_WIDTH(TagWidth)
    ) u_core (
        .clk            (clk),
        .rst_n          (rst_n[core]),
        .clear          (1'b0),
        .enable         (enable[core]),
        .cfg_log2_len   (cfg_log2_len[core]),
        .cfg_scale      (cfg_scale[core][Log2Max-1:0]),
        .in_valid       (in_valid[core]),
        .in_ready       (in_ready[core]),
        .in_first       (in_first[core]),
        .in_data        (in_data[core]),
        .in_tag         (in_tag[core]),
        .in_context     (1'b0),
        .out_valid      (out_valid[core]),
        .out_first      (out_first[core]),
        .out_last       (out_last[core]),
        .out_bin        (core_out_bin),
        .out_data       (out_data[core]),
        .out_tag        (out_tag[core]),
        .sat_event_count(sat_event_count[core])
    );

    assign out_bin[core] = 10'(core_out_bin);
  end

endmodule
