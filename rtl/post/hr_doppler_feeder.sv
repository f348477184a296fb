// Doppler input read-out and window

module hr_doppler_feeder
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned SlotWidth = Log2DopplerMax - 3,
    localparam int unsigned SlotCountWidth = SlotWidth + 1,
    localparam int unsigned BufferAddrWidth = Log2DopplerMax + 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        run_start,
    input  logic  [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic  [  VirtChanWidth-1:0] cfg_last_channel,
    input  logic  [GroupCountWidth-1:0] cfg_last_group,
    input  logic  [     OctetWidth-1:0] cfg_last_octet,
    input  logic  [      SlotWidth-1:0] cfg_slot_mask,
    input  logic  [ SlotCountWidth-1:0] reader_feeder_filled_count,
    output logic  [ SlotCountWidth-1:0] feeder_reader_freed_count,
    output logic                        buffer_read_enable,
    output logic  [BufferAddrWidth-1:0] buffer_read_address,
    input  logic  [   AxiDataWidth-1:0] buffer_read_data,
    input  logic                        window_feeder_blocked,
    output logic                        window_read_enable,
    output logic  [   DopplerWidth-1:0] window_read_index,
    output logic                        window_read_hold,
    input  logic  [    SampleWidth-1:0] window_feeder_value,
    output logic                        feed_valid,
    input  logic                        feed_ready,
    output feed_t                       feed_data
);

  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned WindowShift = WindowFracBits;
  localparam int unsigned PairBits = PathCount * 2 * SampleWidth;
  localparam int unsigned BeatIndexWidth = Log2DopplerMax + 1;

  typedef struct packed {
    logic           first;
    transform_tag_t tag;
  } item_t;

  // Sequencing
  logic                              running_q;
  logic                              flush_q;
  logic        [ Log2DopplerMax-1:0] doppler_q;
  logic        [      PairWidth-1:0] pair_q;
  logic        [  VirtChanWidth-1:0] channel_q;
  logic        [GroupCountWidth-1:0] group_q;
  logic        [     OctetWidth-1:0] octet_q;
  logic                              half_q;
  logic        [ SlotCountWidth-1:0] freed_count_q;
  logic        [ Log2DopplerMax-1:0] doppler_last;
  logic        [      SlotWidth-1:0] slot;
  logic                              available;
  logic                              advance;
  logic                              issue;
  logic                              row_last;
  logic                              channel_end;
  logic                              lane_last;
  item_t                             item;

  // Pipeline
  logic                              valid_s1_q;
  item_t                             item_s1_q;
  logic        [                1:0] lane_pair_s1_q;
  logic                              valid_s2_q;
  item_t                             item_s2_q;
  iq16_t       [      PathCount-1:0] sample_s2_q;
  logic signed [    SampleWidth-1:0] window_s2_q;
  logic                              valid_s3_q;
  item_t                             item_s3_q;
  logic signed [   ProductWidth-1:0] product_s3_q   [PathCount][2];
  logic                              valid_s4_q;
  feed_t                             feed_s4_q;
  logic        [       PairBits-1:0] pair_word;
  iq16_t       [      PathCount-1:0] rounded;

  assign doppler_last = Log2DopplerMax'((1 << cfg_log2_doppler) - 1);
  assign slot = freed_count_q[SlotWidth-1:0] & cfg_slot_mask;
  assign available = flush_q || reader_feeder_filled_count != freed_count_q;
  assign advance = !valid_s4_q || feed_ready;
  assign issue = running_q && available && !window_feeder_blocked && advance;
  assign row_last = doppler_q == doppler_last;
  assign channel_end = row_last && pair_q == PairWidth'(7);
  assign lane_last = channel_q[LaneWidth-1:0] == LaneWidth'(7);

  // Tag the transform of the next sample
  always_comb begin
    item.first             = doppler_q == '0;
    item.tag.group         = group_q;
    item.tag.pair          = pair_q;
    item.tag.channel       = channel_q;
    item.tag.octet         = octet_q;
    item.tag.half          = half_q;
    item.tag.first_channel = channel_q == '0;
    item.tag.last_channel  = channel_q == cfg_last_channel;
    item.tag.block_first   = octet_q == '0 && channel_q[LaneWidth-1:0] == '0;
    item.tag.block_last    = octet_q == cfg_last_octet && lane_last;
    item.tag.drain         = flush_q || (channel_q == '0 && group_q != '0);
    item.tag.flush         = flush_q;
  end

  // Step through rows, bin pairs, channels and groups
  // After the last group one flush channel of zeros runs, so the odd bins of the last group
  // leave the accumulator the way every other group's do.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      flush_q       <= 1'b0;
      doppler_q     <= '0;
      pair_q        <= '0;
      channel_q     <= '0;
      group_q       <= '0;
      octet_q       <= '0;
      half_q        <= 1'b0;
      freed_count_q <= '0;
    end else if (clear) begin
      running_q     <= 1'b0;
      flush_q       <= 1'b0;
      doppler_q     <= '0;
      pair_q        <= '0;
      channel_q     <= '0;
      group_q       <= '0;
      octet_q       <= '0;
      half_q        <= 1'b0;
      freed_count_q <= '0;
    end else if (run_start) begin
      running_q     <= 1'b1;
      flush_q       <= 1'b0;
      doppler_q     <= '0;
      pair_q        <= '0;
      channel_q     <= '0;
      group_q       <= '0;
      octet_q       <= '0;
      half_q        <= 1'b0;
      freed_count_q <= '0;
    end else if (issue) begin
      doppler_q <= doppler_q + 1'b1;
      if (row_last) begin
        doppler_q <= '0;
        pair_q    <= pair_q + 1'b1;
      end
      if (channel_end && flush_q) begin
        running_q <= 1'b0;
      end else if (channel_end) begin
        freed_count_q <= freed_count_q + 1'b1;
        if (lane_last) begin
          octet_q <= octet_q + 1'b1;
          if (octet_q == cfg_last_octet) begin
            octet_q <= '0;
            half_q  <= !half_q;
          end
        end
        if (channel_q == cfg_last_channel) begin
          channel_q <= '0;
          group_q   <= group_q + 1'b1;
          if (group_q == cfg_last_group) begin
            flush_q <= 1'b1;
          end
        end else begin
          channel_q <= channel_q + 1'b1;
        end
      end
    end
  end

  assign feeder_reader_freed_count = freed_count_q;

  // Read the row word and the window entry
  assign buffer_read_enable = issue && !flush_q;
  assign buffer_read_address = BufferAddrWidth'(({slot, BeatIndexWidth'(0)} >>
                                                 (Log2LenWidth'(Log2DopplerMax) - cfg_log2_doppler)) |
                                                {{SlotWidth{1'b0}}, doppler_q, pair_q[2]});
  assign window_read_enable = issue && !flush_q;
  assign window_read_index = DopplerWidth'(doppler_q);
  assign window_read_hold = valid_s1_q && !advance;

  // Advance the pipeline as one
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
    end else if (advance) begin
      valid_s1_q <= issue;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
    end
  end

  // Pick the two bins of the pair from the registered word
  assign pair_word = buffer_read_data[PairBits*lane_pair_s1_q+:PairBits];

  always_ff @(posedge clk) begin
    if (advance) begin
      if (issue) begin
        item_s1_q      <= item;
        lane_pair_s1_q <= pair_q[1:0];
      end
      if (valid_s1_q) begin
        item_s2_q   <= item_s1_q;
        sample_s2_q <= item_s1_q.tag.flush ? '0 : pair_word;
        window_s2_q <= window_feeder_value;
      end
    end
  end

  // Multiply by the window
  always_ff @(posedge clk) begin
    if (advance && valid_s2_q) begin
      item_s3_q <= item_s2_q;
      for (int path = 0; path < PathCount; path++) begin
        product_s3_q[path][0] <= $signed(sample_s2_q[path].i) * window_s2_q;
        product_s3_q[path][1] <= $signed(sample_s2_q[path].q) * window_s2_q;
      end
    end
  end

  // Round and saturate to 16 bits
  for (genvar path = 0; path < PathCount; path++) begin : g_round
    // The window step counts no saturation events
    /* verilator lint_off UNUSEDSIGNAL */
    logic saturated_i;
    logic saturated_q;
    /* verilator lint_on UNUSEDSIGNAL */

    hr_round_sat #(
        .IN_WIDTH   (ProductWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_i (
        .value_in (product_s3_q[path][0]),
        .shift    (4'(WindowShift)),
        .value_out(rounded[path].i),
        .saturated(saturated_i)
    );

    hr_round_sat #(
        .IN_WIDTH   (ProductWidth),
        .OUT_WIDTH  (SampleWidth),
        .SHIFT_WIDTH(4)
    ) u_round_q (
        .value_in (product_s3_q[path][1]),
        .shift    (4'(WindowShift)),
        .value_out(rounded[path].q),
        .saturated(saturated_q)
    );
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s3_q) begin
      feed_s4_q.first  <= item_s3_q.first;
      feed_s4_q.tag    <= item_s3_q.tag;
      feed_s4_q.sample <= rounded;
    end
  end

  assign feed_valid = valid_s4_q;
  assign feed_data  = feed_s4_q;

endmodule
