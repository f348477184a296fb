// Doppler output corner-turn buffer

module hr_doppler_corner_out
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned CORNER_HALF_BYTES = 262144,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned CornerDepth = CORNER_HALF_BYTES / 64,
    localparam int unsigned CornerAddrWidth = $clog2(CornerDepth)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              run_start,
    input  logic        [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic                              enable,
    input  logic                              convert_valid,
    input  convert_t                          convert_data,
    output logic                              corner_stall,
    output logic        [                1:0] corner_writer_full,
    output block_info_t [                1:0] corner_writer_info,
    input  logic                              writer_read_enable,
    input  logic                              writer_read_half,
    input  logic                              writer_read_path,
    input  logic        [CornerAddrWidth-1:0] writer_read_address,
    output logic        [   AxiDataWidth-1:0] writer_read_data,
    input  logic                              writer_release_valid,
    input  logic                              writer_release_half
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Lanes = 8;
  localparam int unsigned SampleBits = 2 * SampleWidth;
  localparam int unsigned IndexWidth = OctetWidth + PairWidth + Log2DopplerMax;

  logic                              write_fire;
  logic                              block_claim;
  logic                              block_complete;
  logic        [CornerAddrWidth-1:0] write_address;
  logic        [                1:0] full_q;
  block_info_t [                1:0] info_q;
  logic                              read_half_q;
  logic                              read_path_q;
  logic        [     SampleBits-1:0] bank_read_data [Halves][PathCount][Lanes];

  // Write both paths of one channel into their own lane banks
  assign write_fire = convert_valid && enable && !convert_data.tag.flush;
  assign write_address = CornerAddrWidth'(({convert_data.tag.octet, convert_data.tag.pair,
                                           Log2DopplerMax'(0)} >>
                                          (Log2LenWidth'(Log2DopplerMax) - cfg_log2_doppler)) |
                                         IndexWidth'(convert_data.bin));

  // Hold the pipeline while the half it needs still drains
  assign corner_stall = convert_valid && !convert_data.tag.flush && full_q[convert_data.tag.half];

  for (genvar half = 0; half < Halves; half++) begin : g_half
    for (genvar path = 0; path < PathCount; path++) begin : g_path
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        logic write_this;
        logic read_this;

        assign write_this = write_fire && convert_data.tag.half == 1'(half) &&
            convert_data.tag.channel[LaneWidth-1:0] == LaneWidth'(lane);
        assign read_this = writer_read_enable && writer_read_half == 1'(half) &&
            writer_read_path == 1'(path);

        hr_ram_sp #(
            .WIDTH(SampleBits),
            .DEPTH(CornerDepth)
        ) u_ram (
            .clk         (clk),
            .enable      (write_this || read_this),
            .write_enable(write_this),
            .address     (write_this ? write_address : writer_read_address),
            .write_data  (convert_data.value[path]),
            .read_data   (bank_read_data[half][path][lane])
        );
      end
    end
  end

  // Gather the eight lanes of the bank group that was read
  always_ff @(posedge clk) begin
    if (writer_read_enable) begin
      read_half_q <= writer_read_half;
      read_path_q <= writer_read_path;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      writer_read_data[SampleBits*lane+:SampleBits] = bank_read_data[read_half_q][read_path_q][lane];
    end
  end

  // Track which halves hold a complete block
  assign block_claim = write_fire && convert_data.tag.block_first && convert_data.first &&
      convert_data.tag.pair == '0;
  assign block_complete = write_fire && convert_data.tag.block_last && convert_data.last &&
      convert_data.tag.pair == PairWidth'(7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      info_q <= '0;
    end else if (clear) begin
      full_q <= '0;
      info_q <= '0;
    end else if (run_start) begin
      full_q <= '0;
    end else begin
      if (block_claim) begin
        info_q[convert_data.tag.half].group         <= GroupWidth'(convert_data.tag.group);
        info_q[convert_data.tag.half].first_channel <= convert_data.tag.channel;
        info_q[convert_data.tag.half].group_last    <= 1'b0;
      end
      if (block_complete) begin
        full_q[convert_data.tag.half]            <= 1'b1;
        info_q[convert_data.tag.half].group_last <= convert_data.tag.last_channel;
      end
      if (writer_release_valid) begin
        full_q[writer_release_half] <= 1'b0;
      end
    end
  end

  assign corner_writer_full = full_q;
  assign corner_writer_info = info_q;

endmodule
