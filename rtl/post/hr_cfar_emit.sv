// CFAR detection emitter

module hr_cfar_emit
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned ResultAddrWidth = SlotWidth + CellWidth + Log2DopplerMax
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic       [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic       [GroupCountWidth-1:0] cfg_groups,
    input  logic       [ ListCountWidth-1:0] cfg_capacity,
    input  logic                             result_valid,
    input  logic       [ResultAddrWidth-1:0] result_address,
    input  logic       [         SnrWidth:0] result_data,
    input  logic                             group_written,
    output logic       [GroupCountWidth-1:0] groups_emitted,
    output logic                             det_valid,
    input  logic                             det_ready,
    output detection_t                       det,
    output logic       [               31:0] detections_total,
    output logic       [               31:0] detections_not_forwarded,
    output logic                             done
);

  localparam int unsigned OutCountWidth = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ResultDepth = ResultSlots * GroupBins * DOPPLER_LEN_MAX;

  // Scan position
  logic                             active_q;
  logic       [GroupCountWidth-1:0] written_q;
  logic       [GroupCountWidth-1:0] group_q;
  logic       [      SlotWidth-1:0] slot_q;
  logic       [      CellWidth-1:0] bin_q;
  logic       [   DopplerWidth-1:0] doppler_q;
  logic       [   DopplerWidth-1:0] doppler_last;
  logic                             scan_done;
  logic                             read_issue;
  logic                             cell_last;

  // Read and decision stages
  logic                             read_valid_q;
  logic       [       BinWidth-1:0] read_range_q;
  logic       [   DopplerWidth-1:0] read_doppler_q;
  logic       [         SnrWidth:0] read_data;
  logic                             data_valid_q;
  logic       [       BinWidth-1:0] data_range_q;
  logic       [   DopplerWidth-1:0] data_doppler_q;
  logic       [         SnrWidth:0] data_q;
  logic                             detected;
  logic                             forward;

  // Output queue
  // The read credit keeps the queue from filling, so only the bound checker reads its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  OutCountWidth-1:0] out_count;
  logic       [  OutCountWidth+1:0] reserved;
  detection_t                       push_det;
  logic       [ ListCountWidth-1:0] forwarded_q;
  logic       [               31:0] total_q;
  logic       [               31:0] not_forwarded_q;
  logic                             done_q;

  assign doppler_last = DopplerWidth'((9'd1 << cfg_log2_doppler) - 9'd1);
  assign scan_done = group_q == cfg_groups;
  assign cell_last = bin_q == CellWidth'(GroupBins - 1) && doppler_q == doppler_last;

  // Read one cell per cycle while the output queue has room for every read in flight
  assign reserved = (OutCountWidth + 2)'(out_count) + (OutCountWidth + 2)'(read_valid_q) +
      (OutCountWidth + 2)'(data_valid_q);
  assign read_issue = active_q && !scan_done && written_q > group_q &&
      reserved < (OutCountWidth + 2)'(OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      if (read_issue) begin
        if (doppler_q != doppler_last) begin
          doppler_q <= doppler_q + 1'b1;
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

  // Hold the verdicts of three groups, so that the engine runs on while one is read out
  hr_ram_1r1w #(
      .WIDTH(SnrWidth + 1),
      .DEPTH(ResultDepth)
  ) u_results (
      .clk          (clk),
      .write_enable (result_valid),
      .write_address(result_address),
      .write_data   (result_data),
      .read_enable  (read_issue),
      .read_address ({slot_q, bin_q, Log2DopplerMax'(doppler_q)}),
      .read_data    (read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_range_q   <= BinWidth'({group_q, bin_q});
      read_doppler_q <= doppler_q;
    end
    if (read_valid_q) begin
      data_range_q   <= read_range_q;
      data_doppler_q <= read_doppler_q;
      data_q         <= read_data;
    end
  end

  // Count every detection and forward those within the capacity
  assign detected = data_valid_q && data_q[SnrWidth];
  assign forward  = detected && forwarded_q < cfg_capacity;

  always_comb begin
    push_det.range_bin   = data_range_q;
    push_det.doppler_bin = data_doppler_q;
    push_det.snr         = data_q[SnrWidth-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forwarded_q     <= '0;
      total_q         <= '0;
      not_forwarded_q <= '0;
    end else if (start) begin
      forwarded_q     <= '0;
      total_q         <= '0;
      not_forwarded_q <= '0;
    end else if (detected) begin
      total_q <= total_q + 1'b1;
      if (forward) begin
        forwarded_q <= forwarded_q + 1'b1;
      end else begin
        not_forwarded_q <= not_forwarded_q + 1'b1;
      end
    end
  end

  hr_fifo #(
      .WIDTH($bits(detection_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(forward),
      .push_ready(push_ready),
      .push_data (push_det),
      .pop_valid (det_valid),
      .pop_ready (det_ready),
      .pop_data  (det),
      .fill_count(out_count)
  );

  // Finish once the last detection has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= active_q && !done_q && !start && scan_done && !read_valid_q && !data_valid_q &&
          out_count == '0 && !det_valid;
    end
  end

  assign detections_total         = total_q;
  assign detections_not_forwarded = not_forwarded_q;
  assign done                     = done_q;

endmodule
