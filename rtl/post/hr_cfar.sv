// CFAR detector

module hr_cfar
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned MAP_CELLS_MAX   = 65536
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    // Waive the C++ word warning on abort, which only touches generated model names
    /* verilator lint_off SYMRSVDWORD */
    input  logic                        abort,
    /* verilator lint_on SYMRSVDWORD */
    // The descriptor travels whole between the post units, and this one reads its CFAR fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        map_wr_valid,
    input  map_wr_t                     map_wr,
    input  logic                        group_done_valid,
    input  logic       [GroupWidth-1:0] group_done_group,
    output logic                        det_valid,
    input  logic                        det_ready,
    output detection_t                  det,
    output logic       [          31:0] detections_total,
    output logic       [          31:0] detections_not_forwarded,
    output logic                        done,
    output logic                        busy
);

  localparam int unsigned BundleDepth = 4;
  localparam int unsigned PreDepth = 2;
  localparam int unsigned BundleCountWidth = $clog2(BundleDepth + 1);
  localparam int unsigned PreCountWidth = $clog2(PreDepth + 1);
  localparam int unsigned BankAddrWidth = $clog2(MAP_CELLS_MAX / GroupBins);
  localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX);
  localparam int unsigned ResultAddrWidth = SlotWidth + PairWidth + Log2DopplerMax;

  // Frame configuration and abort
  logic                           busy_q;
  logic                           flush_q;
  logic                           clear;
  logic                           drained;
  logic    [    Log2LenWidth-1:0] log2_doppler_q;
  logic    [ GroupCountWidth-1:0] groups_q;
  logic    [                 4:0] guard_range_q;
  logic    [                 4:0] train_range_q;
  logic    [       RankWidth-1:0] rank_q;
  logic    [                 2:0] guard_doppler_q;
  logic    [                 2:0] train_doppler_log2_q;
  logic    [       Log2Width-1:0] offset_range_q;
  logic    [       Log2Width-1:0] offset_doppler_q;
  logic    [  ListCountWidth-1:0] capacity_q;
  logic    [      WindowSize-1:0] training_mask_q;
  logic    [ GroupCountWidth-1:0] groups_done_q;

  // Handshake and activity signals that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           reader_active;
  logic    [     BundleLanes-1:0] bundle_push_ready;
  logic    [     BundleLanes-1:0] bundle_pop_valid;
  logic    [        PreLanes-1:0] pre_push_ready;
  logic    [        PreLanes-1:0] pre_pop_valid;
  logic                           ca_push_ready;
  logic    [BundleCountWidth-1:0] ca_fill;
  logic                           engine_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // Map reads
  logic                           write_busy;
  logic                           read_enable;
  logic    [   BankAddrWidth-1:0] read_address;
  column_t                        read_data;
  logic    [     BundleLanes-1:0] bundle_push;
  logic    [        PreLanes-1:0] pre_push;
  column_t                        push_data;
  logic                           sum_valid;
  logic                           sum_load;
  logic                           sum_subtract;
  logic                           sum_emit;

  // Lanes between the reader and the engine
  column_t                        bundle_head          [BundleLanes];
  logic    [BundleCountWidth-1:0] bundle_fill          [BundleLanes];
  logic                           bundle_pop;
  logic    [     BundleLanes-1:0] bundle_lane_pop;
  logic    [       Log2Width-1:0] pre_low_head;
  column_t                        pre_mid_head;
  logic    [       Log2Width-1:0] pre_high_head;
  logic    [   PreCountWidth-1:0] pre_fill             [   PreLanes];
  logic                           pre_pop;
  logic    [        PreLanes-1:0] pre_lane_pop;
  logic                           ca_push;
  column_t                        ca_push_data;
  logic                           ca_valid;
  column_t                        ca_head;
  logic                           ca_pop;
  logic                           ca_lane_pop;

  // Results
  logic                           result_valid;
  logic    [ ResultAddrWidth-1:0] result_address;
  logic    [          SnrWidth:0] result_data          [  PairCells];
  logic                           group_written;
  logic    [ GroupCountWidth-1:0] groups_emitted;
  logic                           emit_pending;
  logic                           emit_done;

  // Latch the frame configuration
  always_ff @(posedge clk) begin
    if (start) begin
      log2_doppler_q       <= cfg.log2_doppler;
      groups_q             <= GroupCountWidth'(cfg.kept_bins >> CellWidth);
      guard_range_q        <= cfg.cfar_guard_range;
      train_range_q        <= cfg.cfar_train_range;
      rank_q               <= RankWidth'(cfg.cfar_rank);
      guard_doppler_q      <= cfg.cfar_guard_doppler;
      train_doppler_log2_q <= cfg.cfar_train_doppler_log2;
      offset_range_q       <= cfg.cfar_offset_range;
      offset_doppler_q     <= cfg.cfar_offset_doppler;
      capacity_q           <= cfg.list_capacity;
    end
  end

  // Mark the training rows of the range window
  // Window position i below the reach holds row r - 32 + i, the others row r - 31 + i.
  always_ff @(posedge clk) begin
    for (int index = 0; index < WindowSize; index++) begin
      logic [5:0] distance;
      distance = (index < int'(WindowReach)) ? 6'(WindowReach - index) :
          6'(index - WindowReach + 1);
      training_mask_q[index] <= distance > 6'(guard_range_q) &&
          distance <= 6'(guard_range_q) + 6'(train_range_q);
    end
  end

  // Count the groups the Doppler engine has finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_done_q <= '0;
    end else if (clear) begin
      groups_done_q <= '0;
    end else if (group_done_valid) begin
      groups_done_q <= GroupCountWidth'(group_done_group) + 1'b1;
    end else if (start) begin
      groups_done_q <= '0;
    end
  end

  // Register the abort
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort;
    end
  end

  // Clear the frame on an abort and drain the lanes before dropping busy
  // The flush outlives a short abort, so that no stale column reaches the next frame.
  assign clear = abort_q || flush_q;
  assign drained = !reader_active && !engine_active && !ca_push && !ca_valid &&
      bundle_pop_valid == '0 && pre_pop_valid == '0 && !emit_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      busy_q  <= 1'b0;
    end else if (clear) begin
      flush_q <= !drained;
      busy_q  <= !drained;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (emit_done) begin
      busy_q <= 1'b0;
    end
  end

  // Map storage
  hr_cfar_map #(
      .MAP_CELLS_MAX(MAP_CELLS_MAX)
  ) u_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_log2_doppler(log2_doppler_q),
      .map_wr_valid    (map_wr_valid),
      .map_wr          (map_wr),
      .write_busy      (write_busy),
      .read_enable     (read_enable),
      .read_address    (read_address),
      .read_data       (read_data)
  );

  hr_cfar_reader #(
      .MAP_CELLS_MAX(MAP_CELLS_MAX),
      .BUNDLE_DEPTH (BundleDepth),
      .PRE_DEPTH    (PreDepth)
  ) u_reader (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (start),
      .clear                 (clear),
      .cfg_log2_doppler      (log2_doppler_q),
      .cfg_groups            (groups_q),
      .cfg_guard_doppler     (guard_doppler_q),
      .cfg_train_doppler_log2(train_doppler_log2_q),
      .groups_done           (groups_done_q),
      .bundle_pop            (bundle_pop),
      .pre_pop               (pre_pop),
      .write_busy            (write_busy),
      .read_enable           (read_enable),
      .read_address          (read_address),
      .read_data             (read_data),
      .bundle_push           (bundle_push),
      .pre_push              (pre_push),
      .push_data             (push_data),
      .sum_valid             (sum_valid),
      .sum_load              (sum_load),
      .sum_subtract          (sum_subtract),
      .sum_emit              (sum_emit),
      .active                (reader_active)
  );

  // Queue the column windows, popping every lane on its own during a flush
  assign bundle_lane_pop = clear ? bundle_pop_valid : {BundleLanes{bundle_pop}};
  assign pre_lane_pop = clear ? pre_pop_valid : {PreLanes{pre_pop}};
  assign ca_lane_pop = clear ? ca_valid : ca_pop;

  for (genvar lane = 0; lane < BundleLanes; lane++) begin : g_bundle
    hr_fifo #(
        .WIDTH($bits(column_t)),
        .DEPTH(BundleDepth)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (1'b0),
        .push_valid(bundle_push[lane]),
        .push_ready(bundle_push_ready[lane]),
        .push_data (push_data),
        .pop_valid (bundle_pop_valid[lane]),
        .pop_ready (bundle_lane_pop[lane]),
        .pop_data  (bundle_head[lane]),
        .fill_count(bundle_fill[lane])
    );
  end

  // Queue the wrapped left neighbour, keeping only its near rows
  hr_fifo #(
      .WIDTH(Log2Width),
      .DEPTH(PreDepth)
  ) u_pre_low (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(pre_push[0]),
      .push_ready(pre_push_ready[0]),
      .push_data (push_data[GroupBins-1]),
      .pop_valid (pre_pop_valid[0]),
      .pop_ready (pre_lane_pop[0]),
      .pop_data  (pre_low_head),
      .fill_count(pre_fill[0])
  );

  hr_fifo #(
      .WIDTH($bits(column_t)),
      .DEPTH(PreDepth)
  ) u_pre_mid (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(pre_push[1]),
      .push_ready(pre_push_ready[1]),
      .push_data (push_data),
      .pop_valid (pre_pop_valid[1]),
      .pop_ready (pre_lane_pop[1]),
      .pop_data  (pre_mid_head),
      .fill_count(pre_fill[1])
  );

  hr_fifo #(
      .WIDTH(Log2Width),
      .DEPTH(PreDepth)
  ) u_pre_high (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(pre_push[2]),
      .push_ready(pre_push_ready[2]),
      .push_data (push_data[0]),
      .pop_valid (pre_pop_valid[2]),
      .pop_ready (pre_lane_pop[2]),
      .pop_data  (pre_high_head),
      .fill_count(pre_fill[2])
  );

  // Doppler training averages, one per column
  hr_cfar_doppler_sum u_sum (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .cfg_train_doppler_log2(train_doppler_log2_q),
      .sum_valid             (sum_valid),
      .sum_load              (sum_load),
      .sum_subtract          (sum_subtract),
      .sum_emit              (sum_emit),
      .sum_data              (push_data),
      .ca_valid              (ca_push),
      .ca_data               (ca_push_data)
  );

  hr_fifo #(
      .WIDTH($bits(column_t)),
      .DEPTH(BundleDepth)
  ) u_ca (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(ca_push),
      .push_ready(ca_push_ready),
      .push_data (ca_push_data),
      .pop_valid (ca_valid),
      .pop_ready (ca_lane_pop),
      .pop_data  (ca_head),
      .fill_count(ca_fill)
  );

  // Cell tests
  hr_cfar_engine #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX),
      .BUNDLE_DEPTH   (BundleDepth),
      .PRE_DEPTH      (PreDepth)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .clear             (clear),
      .cfg_log2_doppler  (log2_doppler_q),
      .cfg_groups        (groups_q),
      .cfg_training_mask (training_mask_q),
      .cfg_rank          (rank_q),
      .cfg_offset_range  (offset_range_q),
      .cfg_offset_doppler(offset_doppler_q),
      .bundle_head       (bundle_head),
      .bundle_count      (bundle_fill[BundleLanes-1]),
      .bundle_pop        (bundle_pop),
      .pre_low_head      (pre_low_head),
      .pre_mid_head      (pre_mid_head),
      .pre_high_head     (pre_high_head),
      .pre_count         (pre_fill[PreLanes-1]),
      .pre_pop           (pre_pop),
      .ca_valid          (ca_valid),
      .ca_head           (ca_head),
      .ca_pop            (ca_pop),
      .groups_emitted    (groups_emitted),
      .result_valid      (result_valid),
      .result_address    (result_address),
      .result_data       (result_data),
      .group_written     (group_written),
      .active            (engine_active)
  );

  // Detections in map order
  hr_cfar_emit #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_emit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (start),
      .clear                   (clear),
      .cfg_log2_doppler        (log2_doppler_q),
      .cfg_groups              (groups_q),
      .cfg_capacity            (capacity_q),
      .result_valid            (result_valid),
      .result_address          (result_address),
      .result_data             (result_data),
      .group_written           (group_written),
      .groups_emitted          (groups_emitted),
      .det_valid               (det_valid),
      .det_ready               (det_ready),
      .det                     (det),
      .detections_total        (detections_total),
      .detections_not_forwarded(detections_not_forwarded),
      .pending                 (emit_pending),
      .done                    (emit_done)
  );

  assign done = emit_done;
  assign busy = busy_q;

endmodule
