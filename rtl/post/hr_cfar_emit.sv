// CFAR detection emitter

module hr_cfar_emit
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned LANE_DEPTH = 4,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned ResultAddrWidth = SlotWidth + PairWidth + Log2DopplerMax
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             clear,
    input  logic       [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic       [GroupCountWidth-1:0] cfg_groups,
    input  logic       [ ListCountWidth-1:0] cfg_capacity,
    input  logic                             result_valid,
    input  logic       [ResultAddrWidth-1:0] result_address,
    input  logic       [         SnrWidth:0] result_data             [PairCells],
    input  logic                             group_written,
    output logic       [GroupCountWidth-1:0] groups_emitted,
    output logic                             det_valid,
    input  logic                             det_ready,
    output detection_t                       det,
    output logic       [               31:0] detections_total,
    output logic       [               31:0] detections_not_forwarded,
    output logic                             pending,
    output logic                             done
);

  localparam int unsigned LaneCountWidth = $clog2(LANE_DEPTH + 1);
  localparam int unsigned BankDepth = ResultSlots * GroupBins * DOPPLER_LEN_MAX / PairCells;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned HalfDopplerWidth = Log2DopplerMax - 1;
  localparam int unsigned CapacityWidth = ListCountWidth + 1;
  localparam int unsigned SegmentBins = 16;
  localparam int unsigned SegmentShift = $clog2(SegmentBins);
  localparam int unsigned SegmentCount = DOPPLER_LEN_MAX / SegmentBins;
  localparam int unsigned SegmentWidth = (SegmentCount > 1) ? $clog2(SegmentCount) : 1;

  // Scan position, two Doppler bins of one range bin per read
  // A 16-bin segment of a range bin without a detection is passed over in one step.
  logic                             active_q;
  logic       [GroupCountWidth-1:0] written_q;
  logic       [GroupCountWidth-1:0] group_q;
  logic       [      SlotWidth-1:0] slot_q;
  logic       [      CellWidth-1:0] bin_q;
  logic       [   DopplerWidth-1:0] doppler_q;
  logic       [   DopplerWidth-1:0] doppler_last;
  logic                             scan_done;
  logic                             scan_step;
  logic                             skip;
  logic                             row_end;
  logic                             read_issue;
  logic                             cell_last;
  logic       [   SegmentWidth-1:0] scan_segment;
  logic       [   SegmentWidth-1:0] write_segment;
  logic       [   SegmentCount-1:0] flag_q            [ResultSlots] [GroupBins];
  logic       [ LaneCountWidth+1:0] in_flight;

  // Result banks
  // A cell (b, k) sits in bank (b + k) mod 2, so the engine's two range bins of one Doppler bin
  // and the scan's two Doppler bins of one range bin always fall in different banks.
  logic       [      PairCells-1:0] bank_write;
  logic       [  BankAddrWidth-1:0] bank_write_address[  PairCells];
  logic       [         SnrWidth:0] bank_write_data   [  PairCells];
  logic       [         SnrWidth:0] bank_read_data    [  PairCells];
  logic       [      SlotWidth-1:0] write_slot;
  logic       [      PairWidth-1:0] write_pair;
  logic       [ Log2DopplerMax-1:0] write_doppler;

  // Read and decision stages
  logic                             read_valid_q;
  logic       [       BinWidth-1:0] read_range_q;
  logic       [   DopplerWidth-1:0] read_doppler_q;
  logic                             read_swap_q;
  logic                             data_valid_q;
  logic       [       BinWidth-1:0] data_range_q;
  logic       [   DopplerWidth-1:0] data_doppler_q;
  logic       [         SnrWidth:0] data_q            [  PairCells];
  logic       [      PairCells-1:0] detected;
  logic       [      PairCells-1:0] forward;
  logic       [  CapacityWidth-1:0] forwarded_next;

  // Output lanes, taken in turn so that the detections leave in scan order
  // The read credit keeps the lanes from filling, so only the bound checker reads their ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [      PairCells-1:0] lane_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      PairCells-1:0] lane_push;
  detection_t                       lane_push_det     [  PairCells];
  logic       [      PairCells-1:0] lane_valid;
  logic       [      PairCells-1:0] lane_pop;
  detection_t                       lane_det          [  PairCells];
  logic       [ LaneCountWidth-1:0] lane_count        [  PairCells];
  logic                             push_lane_q;
  logic                             pop_lane_q;
  detection_t                       pair_det          [  PairCells];
  logic       [ ListCountWidth-1:0] forwarded_q;
  logic       [               31:0] total_q;
  logic       [               31:0] not_forwarded_q;
  logic                             done_q;

  assign doppler_last = DopplerWidth'((9'd1 << cfg_log2_doppler) - 9'd1);
  assign scan_done = group_q == cfg_groups;
  assign scan_segment = SegmentWidth'(doppler_q >> SegmentShift);
  assign skip = doppler_q[SegmentShift-1:0] == '0 && !flag_q[slot_q][bin_q][scan_segment];
  assign row_end = skip ? (doppler_q | DopplerWidth'(SegmentBins - 1)) == doppler_last :
      doppler_q == doppler_last - DopplerWidth'(1);
  assign cell_last = bin_q == CellWidth'(GroupBins - 1) && row_end;

  // Read one pair per cycle while every lane has room for each pair in flight
  assign in_flight = (LaneCountWidth + 2)'(read_valid_q) + (LaneCountWidth + 2)'(data_valid_q) +
      (LaneCountWidth + 2)'(1);
  assign scan_step = active_q && !clear && !scan_done && written_q > group_q && (skip ||
      ((LaneCountWidth + 2)'(lane_count[0]) + in_flight <= (LaneCountWidth + 2)'(LANE_DEPTH) &&
       (LaneCountWidth + 2)'(lane_count[1]) + in_flight <= (LaneCountWidth + 2)'(LANE_DEPTH)));
  assign read_issue = scan_step && !skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      written_q <= '0;
      group_q   <= '0;
      slot_q    <= '0;
      bin_q     <= '0;
      doppler_q <= '0;
    end else if (clear) begin
      active_q  <= 1'b0;
      written_q <= '0;
      group_q   <= '0;
      slot_q    <= '0;
      bin_q     <= '0;
      doppler_q <= '0;
    end else if (start) begin
      active_q  <= 1'b1;
      written_q <= '0;
      group_q   <= '0;
      slot_q    <= '0;
      bin_q     <= '0;
      doppler_q <= '0;
    end else begin
      if (group_written) begin
        written_q <= written_q + 1'b1;
      end
      if (scan_step) begin
        if (!row_end) begin
          doppler_q <= doppler_q + DopplerWidth'(skip ? SegmentBins : PairCells);
        end else begin
          doppler_q <= '0;
          bin_q     <= bin_q + 1'b1;
          if (cell_last) begin
            group_q <= group_q + 1'b1;
            slot_q  <= (slot_q == SlotWidth'(ResultSlots - 1)) ? '0 : slot_q + 1'b1;
          end
        end
      end
      if (done_q) begin
        active_q <= 1'b0;
      end
    end
  end

  assign groups_emitted = group_q;

  // Flag the segments that hold a detection, and free the flags of a slot once it is read out
  assign write_segment  = SegmentWidth'(write_doppler >> SegmentShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ResultSlots; slot++) begin
        for (int bin = 0; bin < GroupBins; bin++) begin
          flag_q[slot][bin] <= '0;
        end
      end
    end else if (clear || start) begin
      for (int slot = 0; slot < ResultSlots; slot++) begin
        for (int bin = 0; bin < GroupBins; bin++) begin
          flag_q[slot][bin] <= '0;
        end
      end
    end else begin
      if (scan_step && cell_last) begin
        for (int bin = 0; bin < GroupBins; bin++) begin
          flag_q[slot_q][bin] <= '0;
        end
      end
      if (result_valid) begin
        for (int member = 0; member < PairCells; member++) begin
          if (result_data[member][SnrWidth]) begin
            flag_q[write_slot][{write_pair, 1'(member)}][write_segment] <= 1'b1;
          end
        end
      end
    end
  end

  // Steer each verdict of the engine pair to its bank
  assign {write_slot, write_pair, write_doppler} = result_address;

  always_comb begin
    for (int bank = 0; bank < PairCells; bank++) begin
      logic member;
      member = 1'(bank) ^ write_doppler[0];
      bank_write[bank] = result_valid;
      bank_write_address[bank] = {
        write_slot, write_pair, member, write_doppler[Log2DopplerMax-1:1]
      };
      bank_write_data[bank] = result_data[member];
    end
  end

  // Hold the verdicts of three groups, so that the engine runs on while one is read out
  // Two verdicts share a register file word. The engine never writes the slot being read, so a
  // read and a write never meet in one word.
  for (genvar bank = 0; bank < PairCells; bank++) begin : g_bank
    hr_ram_1r1w_packed #(
        .WIDTH(SnrWidth + 1),
        .DEPTH(BankDepth),
        .PACK (2)
    ) u_results (
        .clk          (clk),
        .write_enable (bank_write[bank]),
        .write_address(bank_write_address[bank]),
        .write_data   (bank_write_data[bank]),
        .read_enable  (read_issue),
        .read_address ({slot_q, bin_q, HalfDopplerWidth'(doppler_q >> 1)}),
        .read_data    (bank_read_data[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      data_valid_q <= read_valid_q;
    end
  end

  // Put the even Doppler bin first
  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_range_q   <= BinWidth'({group_q, bin_q});
      read_doppler_q <= doppler_q;
      read_swap_q    <= bin_q[0];
    end
    if (read_valid_q) begin
      data_range_q   <= read_range_q;
      data_doppler_q <= read_doppler_q;
      data_q[0]      <= bank_read_data[read_swap_q];
      data_q[1]      <= bank_read_data[!read_swap_q];
    end
  end

  // Count every detection and forward those within the capacity
  // A first detection past the capacity also leaves the second one past it.
  for (genvar member = 0; member < PairCells; member++) begin : g_member
    assign detected[member] = data_valid_q && !clear && data_q[member][SnrWidth];

    always_comb begin
      pair_det[member].range_bin   = data_range_q;
      pair_det[member].doppler_bin = data_doppler_q | DopplerWidth'(member);
      pair_det[member].snr         = data_q[member][SnrWidth-1:0];
    end
  end

  assign forwarded_next = CapacityWidth'(forwarded_q) + CapacityWidth'(detected[0]);
  assign forward[0] = detected[0] && forwarded_q < cfg_capacity;
  assign forward[1] = detected[1] && forwarded_next < CapacityWidth'(cfg_capacity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forwarded_q     <= '0;
      total_q         <= '0;
      not_forwarded_q <= '0;
    end else if (start) begin
      forwarded_q     <= '0;
      total_q         <= '0;
      not_forwarded_q <= '0;
    end else begin
      forwarded_q <= forwarded_q + ListCountWidth'(forward[0]) + ListCountWidth'(forward[1]);
      total_q <= total_q + 32'(detected[0]) + 32'(detected[1]);
      not_forwarded_q <= not_forwarded_q + 32'(detected[0] && !forward[0]) +
          32'(detected[1] && !forward[1]);
    end
  end

  // Push the first forwarded detection into the lane whose turn it is
  always_comb begin
    for (int lane = 0; lane < PairCells; lane++) begin
      if (1'(lane) == push_lane_q) begin
        lane_push[lane]     = |forward;
        lane_push_det[lane] = forward[0] ? pair_det[0] : pair_det[1];
      end else begin
        lane_push[lane]     = &forward;
        lane_push_det[lane] = pair_det[1];
      end
    end
  end

  // Drain both lanes while the abort runs
  for (genvar lane = 0; lane < PairCells; lane++) begin : g_lane
    assign lane_pop[lane] = clear ? lane_valid[lane] :
        det_ready && 1'(lane) == pop_lane_q && lane_valid[lane];

    hr_fifo #(
        .WIDTH($bits(detection_t)),
        .DEPTH(LANE_DEPTH)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .push_valid(lane_push[lane]),
        .push_ready(lane_push_ready[lane]),
        .push_data (lane_push_det[lane]),
        .pop_valid (lane_valid[lane]),
        .pop_ready (lane_pop[lane]),
        .pop_data  (lane_det[lane]),
        .fill_count(lane_count[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_lane_q <= 1'b0;
      pop_lane_q  <= 1'b0;
    end else if (clear || start) begin
      push_lane_q <= 1'b0;
      pop_lane_q  <= 1'b0;
    end else begin
      push_lane_q <= push_lane_q ^ ^forward;
      pop_lane_q  <= pop_lane_q ^ (det_valid && det_ready);
    end
  end

  assign det_valid = lane_valid[pop_lane_q] && !clear;
  assign det       = lane_det[pop_lane_q];

  // Finish once the last detection has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= active_q && !done_q && !start && !clear && scan_done && !read_valid_q &&
          !data_valid_q && lane_valid == '0;
    end
  end

  assign detections_total         = total_q;
  assign detections_not_forwarded = not_forwarded_q;
  assign pending                  = read_valid_q || data_valid_q || lane_valid != '0;
  assign done                     = done_q;

endmodule
