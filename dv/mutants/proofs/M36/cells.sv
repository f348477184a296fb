// Doppler accumulator fed in the feeder's order

module hr_doppler_accumulate_cells
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter  int unsigned DOPPLER_LEN_MAX = 16,
    localparam int unsigned Log2DopplerMax  = $clog2(DOPPLER_LEN_MAX)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     enable,
    input  logic                                     fft_valid,
    input  logic                                     fft_first,
    input  logic                                     fft_last,
    input  logic           [Log2DopplerMax-1:0]      fft_bin,
    input  logic           [     PathCount-1:0][1:0] fft_bits,
    input  transform_tag_t                           fft_tag,
    input  logic           [               4:0]      fft_sat_count,
    output logic                                     convert_valid,
    output convert_t                                 convert_data,
    output logic                                     map_wr_valid,
    output map_wr_t                                  map_wr,
    output logic                                     map_clamp_event,
    output logic                                     group_done_valid,
    output logic           [    GroupWidth-1:0]      group_done_group,
    output logic           [               5:0]      sat_event_count
);

  localparam int unsigned Cells = 8 * DOPPLER_LEN_MAX;
  localparam int unsigned CellWidth = PairWidth + Log2DopplerMax;
  localparam int unsigned Stages = 4;

  typedef struct packed {
    logic                 first_channel;
    logic                 last_channel;
    logic                 drain;
    logic                 flush;
    logic [CellWidth-1:0] address;
  } shadow_t;

  logic    [   Stages-1:0] valid_q;
  shadow_t                 shadow_q [   Stages];
  logic    [    Cells-1:0] written_q[PathCount];
  logic    [PathCount-1:0] reads;
  logic    [PathCount-1:0] writes;
  logic                    pending;
  cplx24_t [PathCount-1:0] fft_data;

  hr_doppler_accumulate #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_accumulate (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .enable          (enable),
      .cfg_log2_doppler(Log2LenWidth'(Log2DopplerMax)),
      .cfg_shift       (4'd0),
      .cfg_map_shift   (5'd0),
      .fft_valid       (fft_valid),
      .fft_first       (fft_first),
      .fft_last        (fft_last),
      .fft_bin         (fft_bin),
      .fft_data        (fft_data),
      .fft_tag         (fft_tag),
      .fft_sat_count   (fft_sat_count),
      .convert_valid   (convert_valid),
      .convert_data    (convert_data),
      .map_wr_valid    (map_wr_valid),
      .map_wr          (map_wr),
      .map_clamp_event (map_clamp_event),
      .group_done_valid(group_done_valid),
      .group_done_group(group_done_group),
      .sat_event_count (sat_event_count)
  );

  // Drive each part with 0 or 1 and leave the output and map shifts at zero
  // Small powers keep the multipliers out of the proof, and the fault does not depend on values.
  always_comb begin
    for (int path = 0; path < PathCount; path++) begin
      fft_data[path].re = FftDataWidth'(fft_bits[path][0]);
      fft_data[path].im = FftDataWidth'(fft_bits[path][1]);
    end
  end

  // Follow each item from stage 1 to stage 4 as the accumulator moves it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], fft_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable && fft_valid) begin
      shadow_q[0] <= '{
          first_channel: fft_tag.first_channel,
          last_channel: fft_tag.last_channel,
          drain: fft_tag.drain,
          flush: fft_tag.flush,
          address: {fft_tag.pair, fft_bin}
      };
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (enable && valid_q[stage-1]) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  // Mark the cells that the first channel has written since the last abort
  // A flush item marks its cell unwritten again because the fault lets it write there.
  assign writes[0] = !shadow_q[3].last_channel;
  assign writes[1] = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '{default: '0};
    end else if (clear) begin
      written_q <= '{default: '0};
    end else if (enable && valid_q[3]) begin
      if (shadow_q[3].flush) begin
        written_q[1][shadow_q[3].address] <= 1'b0;
      end else if (shadow_q[3].first_channel) begin
        for (int path = 0; path < PathCount; path++) begin
          if (writes[path]) begin
            written_q[path][shadow_q[3].address] <= 1'b1;
          end
        end
      end
    end
  end

  // Read only written cells with no write of the same cell still in flight
  assign reads[0] = !shadow_q[0].first_channel && !shadow_q[0].flush;
  assign reads[1] = reads[0] || shadow_q[0].drain;

  always_comb begin
    pending = 1'b0;
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage] && shadow_q[stage].address == shadow_q[0].address) begin
        pending = 1'b1;
      end
    end
    for (int path = 0; path < PathCount; path++) begin
      if (rst_n && !clear && enable && valid_q[0] && reads[path]) begin
        assume (written_q[path][shadow_q[0].address] && !pending);
      end
    end
  end

endmodule
