// Aligner header probe of the top-level testbench

module tb_header_probe
  import hr_pkg::*;
#(
    parameter int unsigned NUM_MMIC = hr_pkg::NumMmic
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           discard,
    input ingest_ctx_t [ NumContexts-1:0] ctx_info,
    input logic        [ NumContexts-1:0] ctx_open_pulse,
    input logic        [    NUM_MMIC-1:0] frag_valid,
    input logic        [    NUM_MMIC-1:0] frag_ready,
    input frag_beat_t  [    NUM_MMIC-1:0] frag_beat,
    input logic                           map_write_valid,
    input logic        [  ChirpWidth-1:0] map_write_chirp,
    input logic        [ContextWidth-1:0] chirp_ctx
);

  import "DPI-C" function void tb_header_take(
    input int          port,
    input int          ctx,
    input int          chirp,
    input int unsigned stamp
  );
  import "DPI-C" function void tb_header_open(
    input int ctx,
    input int chirps
  );
  import "DPI-C" function void tb_header_cycle(
    input int discard,
    input int write_valid,
    input int write_ctx,
    input int write_chirp
  );

  logic [NUM_MMIC-1:0] header_fire;

  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_header
    assign header_fire[mmic] = frag_valid[mmic] && frag_ready[mmic] &&
        frag_beat[mmic].kind == BeatHeader;
  end

  // Hand the headers in port order, the opens and the map write of each cycle to the testbench
  always_ff @(posedge clk) begin
    if (rst_n && (discard || ctx_open_pulse != '0 || header_fire != '0 || map_write_valid)) begin
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (header_fire[mmic]) begin
          tb_header_take(mmic, 32'(frag_beat[mmic].ctx), 32'(frag_beat[mmic].chirp),
                         32'(frag_beat[mmic].stamp));
        end
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx]) begin
          tb_header_open(ctx, 32'(ctx_info[ctx].desc.tx_count) << ctx_info[ctx].desc.log2_doppler);
        end
      end
      tb_header_cycle(32'(discard), 32'(map_write_valid), 32'(chirp_ctx), 32'(map_write_chirp));
    end
  end

endmodule

bind hr_aligner tb_header_probe #(
    .NUM_MMIC(NUM_MMIC)
) u_tb_header_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .discard        (discard_q),
    .ctx_info       (ctx_info),
    .ctx_open_pulse (ctx_open_pulse),
    .frag_valid     (frag_valid),
    .frag_ready     (frag_ready),
    .frag_beat      (frag_beat),
    .map_write_valid(map_write_valid),
    .map_write_chirp(map_write_chirp),
    .chirp_ctx      (chirp_ctx)
);
