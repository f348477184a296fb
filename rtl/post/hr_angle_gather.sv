// Angle engine gather

module hr_angle_gather
  import hr_pkg::*;
  import hr_angle_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic              [      TxWidth-1:0] cfg_tx_count,
    input  logic              [ Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic              [             31:0] cfg_reciprocal,
    input  logic              [AxiAddrWidth-1:12] cfg_cube_base,
    input  logic              [AxiAddrWidth-1:12] cfg_spare_base,
    input  logic              [      NumTags-1:0] tag_readable,
    input  logic                                  det_valid,
    output logic                                  det_ready,
    input  detection_t                            det,
    output logic                                  rd_cmd_valid,
    input  logic                                  rd_cmd_ready,
    output rd_cmd_t                               rd_cmd,
    input  logic                                  rd_beat_valid,
    output logic                                  rd_beat_ready,
    // Beats are used as returned, and a read error is marked on the frame by the memory port
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_beat_t                              rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  info_valid,
    input  logic                                  info_ready,
    output scaled_detection_t                     info_detection,
    output logic              [             31:0] info_step,
    output logic                                  beat_valid,
    input  logic                                  beat_ready,
    output logic              [ AxiDataWidth-1:0] beat_data
);

  localparam int unsigned CellWidth = 4 + DopplerWidth;
  localparam int unsigned SignedDopplerWidth = DopplerWidth + 1;
  localparam int unsigned SlotProductWidth = GroupWidth + TxWidth;
  localparam int unsigned CellProductWidth = CellWidth + TxWidth;
  localparam int unsigned OffsetWidth = 28;
  localparam int unsigned PageWidth = AxiAddrWidth - 12;
  localparam int unsigned InfoWidth = $bits(detection_t) + 32;
  localparam int unsigned InfoDepth = 8;

  typedef enum logic [1:0] {
    IssueWait   = 2'd0,
    IssueFirst  = 2'd1,
    IssueSecond = 2'd2
  } issue_e;

  logic                                 awake_q;

  // Stage 1, detection
  logic                                 valid_s1_q;
  detection_t                           detection_s1_q;
  logic        [        GroupWidth-1:0] group_s1;
  logic        [         CellWidth-1:0] cell_s1;
  logic                                 upper_half_s1;
  logic        [SignedDopplerWidth-1:0] doppler_signed_s1;

  // Stage 2, products
  logic                                 valid_s2_q;
  detection_t                           detection_s2_q;
  logic                                 spare_s2_q;
  logic        [        GroupWidth-1:0] group_s2_q;
  logic        [        GroupWidth-1:0] slot_s2_q;
  logic        [         CellWidth-1:0] cell_s2_q;
  logic signed [SignedDopplerWidth-1:0] doppler_signed_s2_q;

  // Stage 3, offsets
  logic                                 valid_s3_q;
  detection_t                           detection_s3_q;
  logic                                 spare_s3_q;
  logic        [        GroupWidth-1:0] group_s3_q;
  logic        [  SlotProductWidth-1:0] slot_product_s3_q;
  logic        [  CellProductWidth-1:0] cell_product_s3_q;
  logic        [                  31:0] step_low_s3_q;
  logic        [                  15:0] step_high_s3_q;
  logic        [       OffsetWidth-1:0] offset_s3;

  // Stage 4, address and split
  logic                                 valid_s4_q;
  detection_t                           detection_s4_q;
  logic                                 spare_s4_q;
  logic        [        GroupWidth-1:0] group_s4_q;
  logic        [       OffsetWidth-1:0] offset_s4_q;
  logic        [                  31:0] step_s4_q;
  logic        [         PageWidth-1:0] page_s4;
  logic        [   BurstBeatsWidth-1:0] beats_s4;
  logic        [                   7:0] room_s4;
  logic        [   BurstBeatsWidth-1:0] first_beats_s4;

  // Stage 5, issue
  logic                                 valid_s5_q;
  issue_e                               issue_q;
  detection_t                           detection_s5_q;
  logic        [        GroupWidth-1:0] group_s5_q;
  logic        [      AxiAddrWidth-1:0] address_s5_q;
  logic        [   BurstBeatsWidth-1:0] beats_s5_q;
  logic        [   BurstBeatsWidth-1:0] first_beats_s5_q;
  logic        [                  31:0] step_s5_q;
  logic        [   BurstBeatsWidth-1:0] second_beats_s5;
  logic        [         PageWidth-1:0] next_page_s5;
  logic        [          TagWidth-1:0] group_tag_s5;
  logic                                 reserve;
  logic                                 finish_s5;

  // Pipeline movement
  logic                                 accept_s1;
  logic                                 accept_s2;
  logic                                 accept_s3;
  logic                                 accept_s4;
  logic                                 accept_s5;

  // Credits and queues
  logic        [   BeatCreditWidth-1:0] credit_q;
  detection_t                           info_pop_detection;
  logic                                 info_pop_valid;
  logic                                 exponent_pop_valid;
  logic                                 info_pop;

  // Fill level that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   BeatCreditWidth-1:0] beat_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 info_push_ready;
  logic        [         InfoWidth-1:0] info_pop_data;
  logic                                 beat_push_ready;
  logic                                 beat_push;
  logic                                 beat_pop;

  // Block exponent, folded in as the beats arrive
  logic        [   BurstBeatsWidth-1:0] beat_count_q;
  logic                                 beat_last;
  logic        [     MagnitudeBits-1:0] beat_bits;
  logic                                 fold_valid_q;
  logic                                 fold_last_q;
  logic        [     MagnitudeBits-1:0] fold_bits_q;
  logic                                 block_fresh_q;
  logic                                 block_done_q;
  logic        [     MagnitudeBits-1:0] block_bits_q;
  logic signed [     ExponentWidth-1:0] block_exponent;
  logic signed [     ExponentWidth-1:0] exponent_pop_data;

  // Leave reset before taking detections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else if (clear) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Move each stage when the next one takes it
  // The issue stage refills only once empty, so det_ready never waits on rd_cmd_ready.
  assign finish_s5 = rd_cmd_valid && rd_cmd_ready &&
      (issue_q == IssueSecond || second_beats_s5 == '0);
  assign accept_s5 = !valid_s5_q;
  assign accept_s4 = !valid_s4_q || accept_s5;
  assign accept_s3 = !valid_s3_q || accept_s4;
  assign accept_s2 = !valid_s2_q || accept_s3;
  assign accept_s1 = !valid_s1_q || accept_s2;
  assign det_ready = awake_q && accept_s1;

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
    end else begin
      if (accept_s1) begin
        valid_s1_q <= det_valid && det_ready;
      end
      if (accept_s2) begin
        valid_s2_q <= valid_s1_q;
      end
      if (accept_s3) begin
        valid_s3_q <= valid_s2_q;
      end
      if (accept_s4) begin
        valid_s4_q <= valid_s3_q;
      end
    end
  end

  // Split the range bin and sign the Doppler bin
  assign group_s1 = detection_s1_q.range_bin[BinWidth-1:4];
  assign cell_s1 = (CellWidth'(detection_s1_q.range_bin[3:0]) << cfg_log2_doppler) |
      CellWidth'(detection_s1_q.doppler_bin);
  assign upper_half_s1 = detection_s1_q.doppler_bin[3'(cfg_log2_doppler-1'b1)];
  assign doppler_signed_s1 = SignedDopplerWidth'(detection_s1_q.doppler_bin) -
      (upper_half_s1 ? SignedDopplerWidth'(1) << cfg_log2_doppler : '0);

  always_ff @(posedge clk) begin
    if (det_valid && det_ready) begin
      detection_s1_q <= det;
    end
    if (accept_s2 && valid_s1_q) begin
      detection_s2_q      <= detection_s1_q;
      spare_s2_q          <= group_s1 == '0;
      group_s2_q          <= group_s1;
      slot_s2_q           <= group_s1 - 1'b1;
      cell_s2_q           <= cell_s1;
      doppler_signed_s2_q <= doppler_signed_s1;
    end
  end

  // Multiply by T and form the phase step
  // The step only needs the low 32 bits of ks * RECIPROCAL, so the upper half product is cut
  // to 16 bits.
  always_ff @(posedge clk) begin
    if (accept_s3 && valid_s2_q) begin
      logic signed [SignedDopplerWidth+16:0] low_product;
      logic        [                   15:0] high_product;
      low_product  = doppler_signed_s2_q * $signed({1'b0, cfg_reciprocal[15:0]});
      high_product = 16'(doppler_signed_s2_q * $signed({1'b0, cfg_reciprocal[31:16]}));
      detection_s3_q    <= detection_s2_q;
      spare_s3_q        <= spare_s2_q;
      group_s3_q        <= group_s2_q;
      slot_product_s3_q <= slot_s2_q * cfg_tx_count;
      cell_product_s3_q <= cell_s2_q * cfg_tx_count;
      step_low_s3_q     <= 32'(low_product);
      step_high_s3_q    <= high_product;
    end
  end

  // Place the slot and the cell
  // A slot is T D 1024 bytes and a cell V 4 = T 64 bytes.
  assign offset_s3 = (OffsetWidth'(slot_product_s3_q) << (5'(cfg_log2_doppler) + 5'd10)) +
      (OffsetWidth'(cell_product_s3_q) << 6);

  always_ff @(posedge clk) begin
    if (accept_s4 && valid_s3_q) begin
      detection_s4_q <= detection_s3_q;
      spare_s4_q     <= spare_s3_q;
      group_s4_q     <= group_s3_q;
      offset_s4_q    <= spare_s3_q ? OffsetWidth'(cell_product_s3_q) << 6 : offset_s3;
      step_s4_q      <= step_low_s3_q + {step_high_s3_q, 16'h0000};
    end
  end

  // Cut the burst at a 4 KB boundary
  assign page_s4 = (spare_s4_q ? cfg_spare_base : cfg_cube_base) +
      PageWidth'(offset_s4_q[OffsetWidth-1:12]);
  assign beats_s4 = BurstBeatsWidth'({cfg_tx_count, 1'b0});
  assign room_s4 = 8'(PageBeats) - 8'(offset_s4_q[11:5]);
  assign first_beats_s4 = 8'(beats_s4) <= room_s4 ? beats_s4 : BurstBeatsWidth'(room_s4);

  always_ff @(posedge clk) begin
    if (accept_s5 && valid_s4_q) begin
      detection_s5_q   <= detection_s4_q;
      group_s5_q       <= group_s4_q;
      address_s5_q     <= {page_s4, offset_s4_q[11:0]};
      beats_s5_q       <= beats_s4;
      first_beats_s5_q <= first_beats_s4;
      step_s5_q        <= step_s4_q;
    end
  end

  // Issue once the group is readable and its beats have room
  assign group_tag_s5 = TagGroupBase + TagWidth'(group_s5_q);
  assign second_beats_s5 = beats_s5_q - first_beats_s5_q;
  assign next_page_s5 = address_s5_q[AxiAddrWidth-1:12] + 1'b1;
  assign reserve = valid_s5_q && issue_q == IssueWait && tag_readable[group_tag_s5] &&
      credit_q >= BeatCreditWidth'(beats_s5_q) && info_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5_q <= 1'b0;
      issue_q    <= IssueWait;
    end else if (clear) begin
      valid_s5_q <= 1'b0;
      issue_q    <= IssueWait;
    end else begin
      if (accept_s5) begin
        valid_s5_q <= valid_s4_q;
      end else if (finish_s5) begin
        valid_s5_q <= 1'b0;
        issue_q    <= IssueWait;
      end else if (reserve) begin
        issue_q <= IssueFirst;
      end else if (rd_cmd_valid && rd_cmd_ready) begin
        issue_q <= IssueSecond;
      end
    end
  end

  assign rd_cmd_valid = valid_s5_q && issue_q != IssueWait;

  always_comb begin
    if (issue_q == IssueSecond) begin
      rd_cmd.address         = {next_page_s5, 12'h000};
      rd_cmd.beats_minus_one = AxiLenWidth'(second_beats_s5) - 1'b1;
    end else begin
      rd_cmd.address         = address_s5_q;
      rd_cmd.beats_minus_one = AxiLenWidth'(first_beats_s5_q) - 1'b1;
    end
  end

  // Count free beat slots, taken when the read is committed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= BeatCreditWidth'(BeatFifoDepth);
    end else if (clear) begin
      credit_q <= BeatCreditWidth'(BeatFifoDepth);
    end else begin
      credit_q <= credit_q - (reserve ? BeatCreditWidth'(beats_s5_q) : '0) +
          BeatCreditWidth'(beat_pop);
    end
  end

  // Queue the detection with its phase step
  // A detection leaves only once its block exponent is known, which is after its last beat.
  assign info_valid = info_pop_valid && exponent_pop_valid;
  assign info_pop   = info_valid && info_ready;

  hr_fifo #(
      .WIDTH(InfoWidth),
      .DEPTH(InfoDepth)
  ) u_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(reserve),
      .push_ready(info_push_ready),
      .push_data ({detection_s5_q, step_s5_q}),
      .pop_valid (info_pop_valid),
      .pop_ready (info_pop),
      .pop_data  (info_pop_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // A detection enters only with room here, so the fill level is not needed.
      .fill_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {info_pop_detection, info_step} = info_pop_data;
  assign info_detection.detection = info_pop_detection;
  assign info_detection.exponent = exponent_pop_data;

  // Buffer the returned beats
  // Every read holds credits for all of its beats, so the buffer never refuses one.
  assign beat_push = rd_beat_valid && beat_push_ready;
  assign beat_pop = beat_valid && beat_ready;

  hr_fifo #(
      .WIDTH(AxiDataWidth),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(rd_beat_valid),
      .push_ready(beat_push_ready),
      .push_data (rd_beat.data),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .pop_data  (beat_data),
      .fill_count(beat_fill)
  );

  assign rd_beat_ready = beat_push_ready;

  // Count the beats of each detection, 2 T in order
  assign beat_last = beat_count_q == BurstBeatsWidth'({cfg_tx_count, 1'b0}) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q  <= '0;
      fold_valid_q  <= 1'b0;
      fold_last_q   <= 1'b0;
      block_fresh_q <= 1'b1;
      block_done_q  <= 1'b0;
    end else if (clear) begin
      beat_count_q  <= '0;
      fold_valid_q  <= 1'b0;
      fold_last_q   <= 1'b0;
      block_fresh_q <= 1'b1;
      block_done_q  <= 1'b0;
    end else begin
      if (beat_push) begin
        beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
      end
      fold_valid_q <= beat_push;
      fold_last_q  <= beat_push && beat_last;
      if (fold_valid_q) begin
        block_fresh_q <= fold_last_q;
      end
      block_done_q <= fold_valid_q && fold_last_q;
    end
  end

  // Merge the magnitude bits of the sixteen parts of a beat
  // The leading one of the OR over all parts is that of the largest part, which is all the
  // exponent needs, so no comparison tree is built.
  always_comb begin
    beat_bits = '0;
    for (int part = 0; part < 2 * GridLanes; part++) begin
      logic [SampleWidth-1:0] value;
      value = rd_beat.data[SampleWidth*part+:SampleWidth];
      beat_bits = beat_bits | (value[MagnitudeBits-1:0] ^ {MagnitudeBits{value[SampleWidth-1]}});
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      fold_bits_q <= beat_bits;
    end
    if (fold_valid_q) begin
      block_bits_q <= (block_fresh_q ? '0 : block_bits_q) | fold_bits_q;
    end
  end

  // Find the exponent that puts the leading one at the scaled top bit
  always_comb begin
    block_exponent = '0;
    for (int position = 0; position < MagnitudeBits; position++) begin
      if (block_bits_q[position]) begin
        block_exponent = ExponentWidth'(ScaledTopBit) - ExponentWidth'(position);
      end
    end
  end

  hr_fifo #(
      .WIDTH(ExponentWidth),
      .DEPTH(InfoDepth)
  ) u_exponent_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(block_done_q),
      /* verilator lint_off PINCONNECTEMPTY */
      // Every exponent belongs to a queued detection, so there is always room for it.
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (block_exponent),
      .pop_valid (exponent_pop_valid),
      .pop_ready (info_pop),
      .pop_data  (exponent_pop_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .fill_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
