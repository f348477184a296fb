// CFAR cell tests

module hr_cfar_engine
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned BUNDLE_DEPTH = 4,
    parameter int unsigned PRE_DEPTH = 2,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned ResultAddrWidth = SlotWidth + PairWidth + Log2DopplerMax,
    localparam int unsigned BundleCountWidth = $clog2(BUNDLE_DEPTH + 1),
    localparam int unsigned PreCountWidth = $clog2(PRE_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           clear,
    input  logic    [    Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic    [ GroupCountWidth-1:0] cfg_groups,
    input  logic    [      WindowSize-1:0] cfg_training_mask,
    input  logic    [       RankWidth-1:0] cfg_rank,
    input  logic    [       Log2Width-1:0] cfg_offset_range,
    input  logic    [       Log2Width-1:0] cfg_offset_doppler,
    input  column_t                        bundle_head       [BundleLanes],
    input  logic    [BundleCountWidth-1:0] bundle_count,
    output logic                           bundle_pop,
    input  logic    [       Log2Width-1:0] pre_low_head,
    input  column_t                        pre_mid_head,
    input  logic    [       Log2Width-1:0] pre_high_head,
    input  logic    [   PreCountWidth-1:0] pre_count,
    output logic                           pre_pop,
    input  logic                           ca_valid,
    input  column_t                        ca_head,
    output logic                           ca_pop,
    input  logic    [ GroupCountWidth-1:0] groups_emitted,
    output logic                           result_valid,
    output logic    [ ResultAddrWidth-1:0] result_address,
    output logic    [          SnrWidth:0] result_data       [  PairCells],
    output logic                           group_written,
    output logic                           active
);

  localparam int unsigned CenterRow = WindowReach;
  localparam int unsigned CellTagWidth = $bits(cell_tag_t);
  localparam int unsigned CellTestWidth = $bits(cell_test_t);
  localparam int unsigned DiffWidth = Log2Width + 1;
  localparam int unsigned ProductWidth = Log2Width + 15;

  // Column sequencing
  logic                               running_q;
  logic                               loaded_all_q;
  logic        [ GroupCountWidth-1:0] load_group_q;
  logic        [       SlotWidth-1:0] load_slot_q;
  logic        [       SlotWidth-1:0] slot_q;
  logic        [    DopplerWidth-1:0] load_doppler_q;
  logic                               column_active_q;
  logic        [       CellWidth-1:0] bin_q;
  logic        [ GroupCountWidth-1:0] group_q;
  logic        [    DopplerWidth-1:0] doppler_q;
  logic        [    DopplerWidth-1:0] doppler_last;
  logic        [BundleCountWidth-1:0] bundle_needed;
  logic                               load_ok;
  logic                               load;
  logic                               shift;
  logic                               cell_valid;

  // Column registers
  logic        [       Log2Width-1:0] column_q         [BundleRows];
  logic        [       Log2Width-1:0] previous_q       [  NearRows];
  logic        [       Log2Width-1:0] first_q          [  NearRows];
  logic        [       Log2Width-1:0] ca_q             [ GroupBins];
  logic        [       Log2Width-1:0] head_near        [  NearRows];
  logic        [       Log2Width-1:0] pre_near         [  NearRows];
  logic        [       Log2Width-1:0] next_near        [  NearRows];

  // Cell pair under test, bin_q being the bin of the second cell
  logic        [       CellWidth-1:0] bin_first;
  logic        [       Log2Width-1:0] window           [ PairCells] [WindowSize];
  logic        [       Log2Width-1:0] center           [ PairCells];
  logic        [       Log2Width-1:0] next_low;
  logic        [       Log2Width-1:0] next_mid;
  logic        [       Log2Width-1:0] next_high;
  logic        [       Log2Width-1:0] first_low;
  logic        [       Log2Width-1:0] first_mid;
  logic        [       Log2Width-1:0] first_high;
  logic                               row_below_ok;
  logic                               row_above_ok;
  logic        [       PairCells-1:0] peak;
  cell_tag_t                          cell_tag;
  cell_test_t                         second_test;

  // Rank outputs
  logic        [       PairCells-1:0] rank_valid;
  logic        [       Log2Width-1:0] rank_value       [ PairCells];
  logic        [    CellTagWidth-1:0] rank_tag_bits;
  logic        [   CellTestWidth-1:0] rank_second_bits;
  cell_tag_t                          rank_tag;
  cell_test_t                         rank_test        [ PairCells];

  // Decision stages
  logic                               valid_a_q;
  cell_place_t                        tag_a_q;
  logic                               valid_b_q;
  cell_place_t                        tag_b_q;
  logic                               valid_c_q;
  cell_place_t                        tag_c_q;

  assign doppler_last = DopplerWidth'((9'd1 << cfg_log2_doppler) - 9'd1);
  assign bundle_needed = (load_doppler_q == doppler_last) ? BundleCountWidth'(1) :
      BundleCountWidth'(2);

  // Start a column once it and its right neighbour are in the lanes
  // The first column of a group also needs the wrapped left neighbour and a free result slot.
  assign load_ok = running_q && !loaded_all_q && bundle_count >= bundle_needed && ca_valid &&
      (load_doppler_q != '0 || (pre_count != '0 &&
                                {1'b0, load_group_q} < {1'b0, groups_emitted} + 7'(ResultSlots)));
  assign load = load_ok && (!column_active_q || bin_q == CellWidth'(GroupBins - 1));
  assign shift = column_active_q && bin_q != CellWidth'(GroupBins - 1);
  assign cell_valid = column_active_q && !clear;

  assign bundle_pop = load;
  assign ca_pop = load;
  assign pre_pop = load && load_doppler_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      loaded_all_q    <= 1'b0;
      load_group_q    <= '0;
      load_slot_q     <= '0;
      load_doppler_q  <= '0;
      column_active_q <= 1'b0;
      bin_q           <= '0;
      group_q         <= '0;
      slot_q          <= '0;
      doppler_q       <= '0;
    end else if (clear) begin
      running_q       <= 1'b0;
      loaded_all_q    <= 1'b0;
      column_active_q <= 1'b0;
    end else if (start) begin
      running_q       <= 1'b1;
      loaded_all_q    <= 1'b0;
      load_group_q    <= '0;
      load_slot_q     <= '0;
      load_doppler_q  <= '0;
      column_active_q <= 1'b0;
      bin_q           <= CellWidth'(1);
    end else begin
      if (load) begin
        column_active_q <= 1'b1;
        bin_q           <= CellWidth'(1);
        group_q         <= load_group_q;
        slot_q          <= load_slot_q;
        doppler_q       <= load_doppler_q;
        if (load_doppler_q != doppler_last) begin
          load_doppler_q <= load_doppler_q + 1'b1;
        end else begin
          load_doppler_q <= '0;
          load_group_q   <= load_group_q + 1'b1;
          load_slot_q    <= (load_slot_q == SlotWidth'(ResultSlots - 1)) ? '0 : load_slot_q + 1'b1;
          loaded_all_q   <= load_group_q == cfg_groups - 1'b1;
        end
      end else if (shift) begin
        bin_q <= bin_q + CellWidth'(PairCells);
      end else if (column_active_q) begin
        column_active_q <= 1'b0;
        running_q       <= !loaded_all_q;
      end
    end
  end

  // Gather the near rows of the neighbouring columns
  always_comb begin
    head_near[0] = bundle_head[1][GroupBins-1];
    pre_near[0]  = pre_low_head;
    for (int bin = 0; bin < GroupBins; bin++) begin
      head_near[bin+1] = bundle_head[2][bin];
      pre_near[bin+1]  = pre_mid_head[bin];
    end
    head_near[NearRows-1] = bundle_head[3][0];
    pre_near[NearRows-1]  = pre_high_head;
  end

  // Load a column or slide the window down two bins
  // The previous column takes the near rows of the current one, which sit 14 places lower
  // after the last slide.
  always_ff @(posedge clk) begin
    if (load) begin
      for (int lane = 0; lane < BundleLanes; lane++) begin
        for (int bin = 0; bin < GroupBins; bin++) begin
          column_q[lane*GroupBins+bin] <= bundle_head[lane][bin];
        end
      end
      for (int row = 0; row < NearRows; row++) begin
        previous_q[row] <= (load_doppler_q == '0) ? pre_near[row] :
            column_q[CenterRow-GroupBins+PairCells-1+row];
      end
      if (load_doppler_q == '0) begin
        first_q <= head_near;
      end
      for (int bin = 0; bin < GroupBins; bin++) begin
        ca_q[bin] <= ca_head[bin];
      end
    end else if (shift) begin
      for (int row = 0; row < BundleRows - PairCells; row++) begin
        column_q[row] <= column_q[row+PairCells];
      end
      for (int row = 0; row < NearRows - PairCells; row++) begin
        previous_q[row] <= previous_q[row+PairCells];
      end
      for (int bin = 0; bin < GroupBins - PairCells; bin++) begin
        ca_q[bin] <= ca_q[bin+PairCells];
      end
    end
  end

  // Take the range windows around both cells
  always_comb begin
    for (int member = 0; member < PairCells; member++) begin
      for (int index = 0; index < WindowSize; index++) begin
        window[member][index] = (index < int'(WindowReach)) ? column_q[index+member] :
            column_q[index+member+1];
      end
      center[member] = column_q[CenterRow+member];
    end
  end

  // Test each cell against its eight neighbours
  // The right neighbour column is the lane head, except in the last column where it is the
  // first column of the group kept since its load. Only the first cell of a pair can sit on
  // bin 0 and only the second on bin 15.
  always_comb begin
    for (int row = 0; row < NearRows; row++) begin
      next_near[row] = (doppler_q == doppler_last) ? first_q[row] : head_near[row];
    end
  end

  assign bin_first = {bin_q[CellWidth-1:1], 1'b0};
  assign first_low = next_near[5'(bin_first)];
  assign first_mid = next_near[5'(bin_first)+5'd1];
  assign first_high = next_near[5'(bin_first)+5'd2];
  assign next_low = next_near[5'(bin_q)];
  assign next_mid = next_near[5'(bin_q)+5'd1];
  assign next_high = next_near[5'(bin_q)+5'd2];
  assign row_below_ok = group_q != '0 || bin_first != '0;
  assign row_above_ok = group_q != cfg_groups - 1'b1 || bin_q != CellWidth'(GroupBins - 1);

  assign peak[0] = (!row_below_ok ||
                    (center[0] >= column_q[CenterRow-1] && center[0] >= previous_q[0] &&
                     center[0] >= first_low)) &&
      center[0] >= previous_q[1] && center[0] >= first_mid &&
      center[0] >= column_q[CenterRow+1] && center[0] >= previous_q[2] &&
      center[0] >= first_high;

  assign peak[1] = center[1] >= column_q[CenterRow] && center[1] >= previous_q[1] &&
      center[1] >= next_low && center[1] >= previous_q[2] && center[1] >= next_mid &&
      (!row_above_ok ||
       (center[1] >= column_q[CenterRow+2] && center[1] >= previous_q[3] &&
        center[1] >= next_high));

  always_comb begin
    cell_tag.place.group_last = bin_q == CellWidth'(GroupBins - 1) && doppler_q == doppler_last;
    cell_tag.place.slot       = slot_q;
    cell_tag.place.bin        = bin_q;
    cell_tag.place.doppler    = doppler_q;
    cell_tag.test.peak        = peak[0];
    cell_tag.test.ca          = ca_q[0];
    cell_tag.test.value       = center[0];
    second_test.peak          = peak[1];
    second_test.ca            = ca_q[1];
    second_test.value         = center[1];
  end

  // Select the ordered statistic of the range training cells, one select per cell
  hr_cfar_rank #(
      .COUNT    (WindowSize),
      .WIDTH    (Log2Width),
      .TAG_WIDTH(CellTagWidth)
  ) u_rank_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (cell_valid),
      .in_value (window[0]),
      .in_active(cfg_training_mask),
      .in_rank  (cfg_rank),
      .in_tag   (cell_tag),
      .out_valid(rank_valid[0]),
      .out_value(rank_value[0]),
      .out_tag  (rank_tag_bits)
  );

  hr_cfar_rank #(
      .COUNT    (WindowSize),
      .WIDTH    (Log2Width),
      .TAG_WIDTH(CellTestWidth)
  ) u_rank_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (cell_valid),
      .in_value (window[1]),
      .in_active(cfg_training_mask),
      .in_rank  (cfg_rank),
      .in_tag   (second_test),
      .out_valid(rank_valid[1]),
      .out_value(rank_value[1]),
      .out_tag  (rank_second_bits)
  );

  assign rank_tag     = cell_tag_t'(rank_tag_bits);
  assign rank_test[0] = rank_tag.test;
  assign rank_test[1] = cell_test_t'(rank_second_bits);

  // Carry the valid and the place along the decision stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a_q <= 1'b0;
      valid_b_q <= 1'b0;
      valid_c_q <= 1'b0;
    end else if (clear) begin
      valid_a_q <= 1'b0;
      valid_b_q <= 1'b0;
      valid_c_q <= 1'b0;
    end else begin
      valid_a_q <= rank_valid[0];
      valid_b_q <= valid_a_q;
      valid_c_q <= valid_b_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid[0]) begin
      tag_a_q <= rank_tag.place;
    end
    if (valid_a_q) begin
      tag_b_q <= tag_a_q;
    end
    if (valid_b_q) begin
      tag_c_q <= tag_b_q;
    end
  end

  for (genvar member = 0; member < PairCells; member++) begin : g_decide
    logic [             DiffWidth-1:0] range_threshold;
    logic [             DiffWidth-1:0] doppler_threshold;
    logic [             Log2Width-1:0] noise;
    logic                              detect_a_q;
    logic [             Log2Width-1:0] diff_a_q;
    logic [          ProductWidth-1:0] product;
    logic                              detect_b_q;
    logic [          ProductWidth-1:0] product_b_q;
    logic [ProductWidth-Log2Width-1:0] quotient;
    logic [             Log2Width-1:0] remainder;
    logic                              round_up;
    logic                              detect_c_q;
    logic [              SnrWidth-1:0] snr_c_q;

    // Compare against both thresholds
    assign range_threshold = DiffWidth'(rank_value[member]) + DiffWidth'(cfg_offset_range);
    assign doppler_threshold = DiffWidth'(rank_test[member].ca) + DiffWidth'(cfg_offset_doppler);
    assign noise = (rank_value[member] > rank_test[member].ca) ? rank_value[member] :
        rank_test[member].ca;

    always_ff @(posedge clk) begin
      if (rank_valid[member]) begin
        detect_a_q <= rank_test[member].peak &&
            DiffWidth'(rank_test[member].value) >= range_threshold &&
            DiffWidth'(rank_test[member].value) >= doppler_threshold;
        diff_a_q <= (rank_test[member].value >= noise) ? rank_test[member].value - noise : '0;
      end
    end

    // Scale the margin to Q8.8 dB
    assign product = ProductWidth'(diff_a_q) * ProductWidth'(SnrConstant);

    always_ff @(posedge clk) begin
      if (valid_a_q) begin
        detect_b_q  <= detect_a_q;
        product_b_q <= product;
      end
    end

    // Round to nearest, ties to even
    // The margin is at most 65,535, so the rounded value stays below 24,660 and never
    // reaches the 16-bit clamp.
    assign quotient  = product_b_q[ProductWidth-1:Log2Width];
    assign remainder = product_b_q[Log2Width-1:0];
    assign round_up  = remainder > 16'h8000 || (remainder == 16'h8000 && quotient[0]);

    always_ff @(posedge clk) begin
      if (valid_b_q) begin
        detect_c_q <= detect_b_q;
        snr_c_q    <= SnrWidth'(quotient) + SnrWidth'(round_up);
      end
    end

    assign result_data[member] = {detect_c_q, snr_c_q};
  end

  // Write both verdicts into the result slot of their group
  assign result_valid = valid_c_q;
  assign result_address = {
    tag_c_q.slot, tag_c_q.bin[CellWidth-1:1], Log2DopplerMax'(tag_c_q.doppler)
  };
  assign group_written = valid_c_q && tag_c_q.group_last;
  assign active = running_q || column_active_q || rank_valid[0] || valid_a_q || valid_b_q ||
      valid_c_q;

endmodule
