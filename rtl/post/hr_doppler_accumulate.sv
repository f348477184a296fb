// Doppler output conversion, power and accumulation

module hr_doppler_accumulate
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter  int unsigned DOPPLER_LEN_MAX = 256,
    localparam int unsigned Log2DopplerMax  = $clog2(DOPPLER_LEN_MAX)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                enable,
    input  logic           [  Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic           [               3:0] cfg_shift,
    input  logic           [               4:0] cfg_map_shift,
    input  logic                                fft_valid,
    input  logic                                fft_first,
    input  logic                                fft_last,
    input  logic           [Log2DopplerMax-1:0] fft_bin,
    input  cplx24_t        [     PathCount-1:0] fft_data,
    input  transform_tag_t                      fft_tag,
    input  logic           [               4:0] fft_sat_count,
    output logic                                convert_valid,
    output convert_t                            convert_data,
    output logic                                map_wr_valid,
    output map_wr_t                             map_wr,
    output logic                                map_clamp_event,
    output logic                                group_done_valid,
    output logic           [    GroupWidth-1:0] group_done_group,
    output logic           [               5:0] sat_event_count
);

  localparam int unsigned AccDepth = 8 * DOPPLER_LEN_MAX;
  localparam int unsigned AccAddrWidth = PairWidth + Log2DopplerMax;
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned Log2Latency = 3;
  localparam int unsigned RowWidth = GroupWidth + PairWidth + 1;
  localparam int unsigned CellWidth = $bits(acc_cell_t);
  localparam int unsigned RenormWidth = $clog2(PowerWidth - CellMantissaWidth + 1);
  localparam int unsigned OffsetWidth = CellExponentWidth + 2;
  localparam int unsigned LevelWidth = Log2Width + 2;

  // Flags of an item after conversion
  typedef struct packed {
    logic                    first_channel;
    logic                    last_channel;
    logic                    drain;
    logic                    flush;
    logic                    group_last;
    logic [GroupWidth-1:0]   map_group;
    logic [AccAddrWidth-1:0] address;
  } flags_t;

  // Stage 1, conversion
  logic                           valid_s1_q;
  convert_t                       convert_s1_q;
  logic        [   PathCount-1:0] convert_sat;
  iq16_t       [   PathCount-1:0] converted;
  logic                           fire_s1;
  logic        [   PathCount-1:0] sat_s1_q;
  flags_t                         flags_s1;

  // Stages 2 to 4, power and accumulation
  logic                           valid_s2_q;
  flags_t                         flags_s2_q;
  logic signed [ SquareWidth-1:0] square_s2_q        [  PathCount] [2];
  logic                           valid_s3_q;
  flags_t                         flags_s3_q;
  logic        [  PowerWidth-1:0] power_s3_q         [  PathCount];
  acc_cell_t                      stored_s3_q        [  PathCount];
  logic                           valid_s4_q;
  // Stage 4 keeps the whole flag set although the first-channel and drain flags are spent
  /* verilator lint_off UNUSEDSIGNAL */
  flags_t                         flags_s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  acc_cell_t                      sum_s4_q           [  PathCount];
  acc_cell_t                      map_value_s4_q;
  logic                           map_s4_q;
  logic        [MapAddrWidth-1:0] map_address_s4_q;
  logic        [   PathCount-1:0] read_enable;
  logic        [   PathCount-1:0] write_enable;
  acc_cell_t                      read_data          [  PathCount];
  acc_cell_t                      sum_next           [  PathCount];
  // Read only by the checker, the channel count keeps the exponent in range
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   PathCount-1:0] exponent_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    RowWidth-1:0] map_row;

  // Log2, map shift and the map write
  logic                           log2_valid;
  logic        [   Log2Width-1:0] log2_value;
  logic signed [ OffsetWidth-1:0] map_offset_q       [Log2Latency];
  logic signed [  LevelWidth-1:0] map_level;
  logic                           map_clamp_low;
  logic                           map_clamp_high;
  logic        [MapAddrWidth-1:0] map_address_q      [Log2Latency];
  logic        [ Log2Latency-1:0] group_last_q;
  logic        [  GroupWidth-1:0] map_group_q        [Log2Latency];
  logic                           map_valid_q;
  map_wr_t                        map_wr_q;
  logic                           map_clamp_q;
  logic                           group_done_q;
  logic        [  GroupWidth-1:0] group_done_group_q;
  logic        [             5:0] sat_count_q;

  // Convert to 16 bits with the output shift
  for (genvar path = 0; path < PathCount; path++) begin : g_convert
    logic saturated_re;
    logic saturated_im;

    hr_round_sat #(
        .IN_WIDTH   (FftDataWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_re (
        .value_in (fft_data[path].re),
        .shift    (cfg_shift),
        .value_out(converted[path].i),
        .saturated(saturated_re)
    );

    hr_round_sat #(
        .IN_WIDTH   (FftDataWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_im (
        .value_in (fft_data[path].im),
        .shift    (cfg_shift),
        .value_out(converted[path].q),
        .saturated(saturated_im)
    );

    assign convert_sat[path] = saturated_re || saturated_im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
    end else if (enable) begin
      valid_s1_q <= fft_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && fft_valid) begin
      convert_s1_q.tag   <= fft_tag;
      convert_s1_q.first <= fft_first;
      convert_s1_q.last  <= fft_last;
      convert_s1_q.bin   <= DopplerWidth'(fft_bin);
      convert_s1_q.value <= converted;
      sat_s1_q           <= convert_sat;
    end
  end

  assign fire_s1 = valid_s1_q && enable;
  assign convert_valid = valid_s1_q;
  assign convert_data = convert_s1_q;

  // Decide what the item does with the accumulator
  // The first channel of a group reads the odd bins of the previous group on its way in, so
  // each channel hands at most one map value per cycle to log2.
  always_comb begin
    flags_s1.first_channel = convert_s1_q.tag.first_channel;
    flags_s1.last_channel = convert_s1_q.tag.last_channel;
    flags_s1.drain = convert_s1_q.tag.drain;
    flags_s1.flush = convert_s1_q.tag.flush;
    flags_s1.group_last    = convert_s1_q.tag.drain && convert_s1_q.last &&
        convert_s1_q.tag.pair == PairWidth'(7);
    flags_s1.map_group     = convert_s1_q.tag.drain ?
        GroupWidth'(convert_s1_q.tag.group - 1'b1) : GroupWidth'(convert_s1_q.tag.group);
    flags_s1.address = {convert_s1_q.tag.pair, Log2DopplerMax'(convert_s1_q.bin)};
  end

  assign read_enable[0] = fire_s1 && !flags_s1.first_channel && !flags_s1.flush;
  assign read_enable[1] = fire_s1 && ((!flags_s1.first_channel && !flags_s1.flush) || flags_s1.drain);

  // Square both parts
  always_ff @(posedge clk) begin
    if (fire_s1) begin
      flags_s2_q <= flags_s1;
      for (int path = 0; path < PathCount; path++) begin
        square_s2_q[path][0] <= $signed(
            convert_s1_q.value[path].i
        ) * $signed(
            convert_s1_q.value[path].i
        );
        square_s2_q[path][1] <= $signed(
            convert_s1_q.value[path].q
        ) * $signed(
            convert_s1_q.value[path].q
        );
      end
    end
  end

  // Sum the squares and register the stored cells
  always_ff @(posedge clk) begin
    if (enable && valid_s2_q) begin
      flags_s3_q <= flags_s2_q;
      for (int path = 0; path < PathCount; path++) begin
        power_s3_q[path] <= PowerWidth'($unsigned(
            square_s2_q[path][0]
        ) + $unsigned(
            square_s2_q[path][1]
        ));
        stored_s3_q[path] <= read_data[path];
      end
    end
  end

  // Add the power to the cell at the cell's exponent and renormalize
  // The first channel starts from an empty cell. The sum stays below 2**32, so at most four
  // bits are shifted out.
  for (genvar path = 0; path < PathCount; path++) begin : g_sum
    acc_cell_t                   base;
    logic      [ PowerWidth-1:0] aligned;
    logic      [ PowerWidth-1:0] total;
    logic      [RenormWidth-1:0] renorm;

    assign base = flags_s3_q.first_channel ? '0 : stored_s3_q[path];
    assign aligned = power_s3_q[path] >> base.exponent;
    assign total = PowerWidth'(base.mantissa) + aligned;

    always_comb begin
      renorm = '0;
      for (int bit_index = CellMantissaWidth; bit_index < PowerWidth; bit_index++) begin
        if (total[bit_index]) begin
          renorm = RenormWidth'(bit_index - CellMantissaWidth + 1);
        end
      end
    end

    assign sum_next[path].mantissa = CellMantissaWidth'(total >> renorm);
    assign {exponent_carry[path], sum_next[path].exponent} =
        {1'b0, base.exponent} + (CellExponentWidth + 1)'(renorm);
  end

  // Drained cells are odd bins, the last channel maps the even ones
  assign map_row = {
    flags_s3_q.map_group, flags_s3_q.address[AccAddrWidth-1-:PairWidth], flags_s3_q.drain
  };

  always_ff @(posedge clk) begin
    if (enable && valid_s3_q) begin
      flags_s4_q <= flags_s3_q;
      sum_s4_q <= sum_next;
      map_s4_q <= (flags_s3_q.last_channel && !flags_s3_q.flush) || flags_s3_q.drain;
      map_value_s4_q <= flags_s3_q.drain ? stored_s3_q[1] : sum_next[0];
      map_address_s4_q <= MapAddrWidth'({map_row, Log2DopplerMax'(0)} >>
                                        (Log2LenWidth'(Log2DopplerMax) - cfg_log2_doppler)) |
                          MapAddrWidth'(flags_s3_q.address[Log2DopplerMax-1:0]);
    end
  end

  // Write the sums back, except the last channel's even bins which go to the map
  assign write_enable[0] = valid_s4_q && enable && !flags_s4_q.flush && !flags_s4_q.last_channel;
  assign write_enable[1] = valid_s4_q && enable && !flags_s4_q.flush;

  // Two cells share a register file word, pair p with pair p + 4 of the same bin
  // Cells of one path arrive pair by pair, so the cell read at stage 1 and the cell written at
  // stage 4 never share a word.
  for (genvar path = 0; path < PathCount; path++) begin : g_bank
    hr_ram_1r1w_packed #(
        .WIDTH        (CellWidth),
        .DEPTH        (AccDepth),
        .PACK         (2),
        .HIGH_POSITION(1'b1)
    ) u_ram (
        .clk          (clk),
        .write_enable (write_enable[path]),
        .write_address(flags_s4_q.address),
        .write_data   (sum_s4_q[path]),
        .read_enable  (read_enable[path]),
        .read_address (flags_s1.address),
        .read_data    (read_data[path])
    );
  end

  // Take the log2 of the mantissa, the exponent and map shift follow it in whole octaves
  hr_log2 u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .enable   (enable),
      .in_valid (valid_s4_q && map_s4_q),
      .in_value (PowerWidth'(map_value_s4_q.mantissa)),
      .out_valid(log2_valid),
      .out_value(log2_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_last_q <= '0;
    end else if (clear) begin
      group_last_q <= '0;
    end else if (enable) begin
      group_last_q <= {
        group_last_q[Log2Latency-2:0], valid_s4_q && map_s4_q && flags_s4_q.group_last
      };
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      map_address_q[0] <= map_address_s4_q;
      map_group_q[0]   <= flags_s4_q.map_group;
      map_offset_q[0]  <= $signed({2'b0, map_value_s4_q.exponent}) - $signed({1'b0, cfg_map_shift});
      for (int stage = 1; stage < Log2Latency; stage++) begin
        map_address_q[stage] <= map_address_q[stage-1];
        map_group_q[stage]   <= map_group_q[stage-1];
        map_offset_q[stage]  <= map_offset_q[stage-1];
      end
    end
  end

  // Add the octave offset and clamp to the map range
  assign map_level = $signed(
      {2'b0, log2_value}
  ) + $signed(
      {map_offset_q[Log2Latency-1], Log2FracBits'(0)}
  );
  assign map_clamp_low = map_level[LevelWidth-1];
  assign map_clamp_high = !map_level[LevelWidth-1] && map_level[Log2Width];

  // Send one map write per finished cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q  <= 1'b0;
      map_clamp_q  <= 1'b0;
      group_done_q <= 1'b0;
      sat_count_q  <= '0;
    end else if (clear) begin
      map_valid_q  <= 1'b0;
      map_clamp_q  <= 1'b0;
      group_done_q <= 1'b0;
      sat_count_q  <= '0;
    end else begin
      map_valid_q <= enable && log2_valid;
      map_clamp_q <= enable && log2_valid && map_clamp_high;
      group_done_q <= enable && log2_valid && group_last_q[Log2Latency-1];
      sat_count_q  <= (enable ? 6'(fft_sat_count) : 6'd0) +
          (fire_s1 ? 6'(sat_s1_q[0]) + 6'(sat_s1_q[1]) : 6'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (enable && log2_valid) begin
      map_wr_q.address   <= map_address_q[Log2Latency-1];
      map_wr_q.value     <= map_clamp_low ? '0 : map_clamp_high ? '1 : map_level[Log2Width-1:0];
      group_done_group_q <= map_group_q[Log2Latency-1];
    end
  end

  assign map_wr_valid     = map_valid_q;
  assign map_wr           = map_wr_q;
  assign map_clamp_event  = map_clamp_q;
  assign group_done_valid = group_done_q;
  assign group_done_group = group_done_group_q;
  assign sat_event_count  = sat_count_q;

endmodule
