// Fragment map of the two cube buffers

module hr_frag_map
  import hr_pkg::*;
#(
    parameter  int unsigned CHIRPS_MAX      = hr_pkg::ChirpsMax,
    localparam int unsigned ChirpIndexWidth = $clog2(CHIRPS_MAX),
    localparam int unsigned ChirpsPerWord   = 32 / NumMmic,
    localparam int unsigned ReportWordWidth = $clog2(CHIRPS_MAX / ChirpsPerWord)
) (
    input logic clk,
    input logic rst_n,

    // Writes from the aligner, one chirp at a time
    input logic                       map_write_valid,
    input logic                       map_write_buffer,
    input logic [ChirpIndexWidth-1:0] map_write_chirp,
    input logic [        NumMmic-1:0] map_write_bits,

    // Chirp count of a buffer's frame, set at frame start
    input logic                     map_limit_valid,
    input logic                     map_limit_buffer,
    input logic [ChirpIndexWidth:0] map_limit_chirps,

    // Doppler engine port, bits of one chirp a cycle later
    input  logic                       doppler_read_enable,
    input  logic                       doppler_read_buffer,
    input  logic [ChirpIndexWidth-1:0] doppler_read_chirp,
    output logic [        NumMmic-1:0] doppler_read_bits,

    // Report writer port, eight chirps a cycle later, zero beyond the frame
    input  logic                       report_read_enable,
    input  logic                       report_read_buffer,
    input  logic [ReportWordWidth-1:0] report_read_word,
    output logic [               31:0] report_read_data
);

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned PositionWidth = $clog2(ChirpsPerWord);

  localparam int unsigned DopplerPack = 64 / NumMmic;

  logic [NumBuffers-1:0][ChirpIndexWidth:0] limit_q;
  logic [ChirpsPerWord-1:0][NumMmic-1:0] report_write_mask;
  logic [ChirpsPerWord-1:0][NumMmic-1:0] report_bits;
  logic [ChirpsPerWord-1:0] report_keep;
  logic [ChirpsPerWord-1:0] report_keep_q;

  // Keep each buffer's chirp count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else if (map_limit_valid) begin
      limit_q[map_limit_buffer] <= map_limit_chirps;
    end
  end

  // Store every chirp twice, once per read port
  // Both buffers share each RAM, the buffer as the top address bit. The aligner only writes the
  // buffer in ingest while the readers only read the buffer in post, so a read never meets a
  // write in one word.
  hr_ram_1r1w_packed #(
      .WIDTH(NumMmic),
      .DEPTH(NumBuffers * CHIRPS_MAX),
      .PACK (DopplerPack)
  ) u_doppler (
      .clk          (clk),
      .write_enable (map_write_valid),
      .write_address({map_write_buffer, map_write_chirp}),
      .write_data   (map_write_bits),
      .read_enable  (doppler_read_enable),
      .read_address ({doppler_read_buffer, doppler_read_chirp}),
      .read_data    (doppler_read_bits)
  );

  // Keep eight chirps to a report word, writing one under the mask
  always_comb begin
    report_write_mask = '0;
    report_write_mask[map_write_chirp[PositionWidth-1:0]] = '1;
  end

  hr_ram_1r1w_mask #(
      .WIDTH(32),
      .DEPTH(NumBuffers * CHIRPS_MAX / ChirpsPerWord)
  ) u_report (
      .clk          (clk),
      .write_enable (map_write_valid),
      .write_address({map_write_buffer, map_write_chirp[ChirpIndexWidth-1:PositionWidth]}),
      .write_data   ({ChirpsPerWord{map_write_bits}}),
      .write_mask   (report_write_mask),
      .read_enable  (report_read_enable),
      .read_address ({report_read_buffer, report_read_word}),
      .read_data    (report_bits)
  );

  // Hide chirps at or beyond the frame's count, which hold bits of older frames
  always_comb begin
    for (int position = 0; position < ChirpsPerWord; position++) begin
      report_keep[position] = (ChirpIndexWidth + 1)'({report_read_word, PositionWidth'(position)}) <
          limit_q[report_read_buffer];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_keep_q <= '0;
    end else if (report_read_enable) begin
      report_keep_q <= report_keep;
    end
  end

  always_comb begin
    for (int position = 0; position < ChirpsPerWord; position++) begin
      report_read_data[position*NumMmic+:NumMmic] =
          report_keep_q[position] ? report_bits[position] : '0;
    end
  end

endmodule
