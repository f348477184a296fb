// Angle engine azimuth peak search

module hr_angle_search
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter  int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax  = $clog2(AZIMUTH_LEN_MAX)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic      [  Log2LenWidth-1:0] cfg_log2_azimuth,
    input  logic      [               7:0] cfg_second_threshold,
    input  logic                           profile_valid,
    output logic                           profile_ready,
    input  logic                           profile_first,
    input  logic                           profile_last,
    input  logic                           profile_buffer,
    input  logic      [Log2AzimuthMax-1:0] profile_bin,
    input  logic      [    PowerWidth-1:0] profile_power,
    output logic                           job_valid,
    input  logic                           job_ready,
    output peak_job_t                      job
);

  localparam int unsigned Levels = Log2AzimuthMax;
  localparam int unsigned TreeCycles = Levels / 2;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned ReadStart = 2 + TreeCycles;
  localparam int unsigned JobStep = ReadStart + 4;
  localparam int unsigned ProductWidth = PowerWidth + 8;
  localparam int unsigned ThresholdWidth = ProductWidth + 2;

  typedef struct packed {
    logic                      valid;
    logic [PowerWidth-1:0]     power;
    logic [Log2AzimuthMax-1:0] index;
  } node_t;

  // Collection and evaluation state
  logic                            evaluate_q;
  logic      [      StepWidth-1:0] step_q;
  logic                            accept;
  logic      [ Log2AzimuthMax-1:0] index_mask_q;
  logic      [     PowerWidth-1:0] profile_q           [AZIMUTH_LEN_MAX];
  logic                            buffer_q;

  // Largest value, first index on a tie
  logic      [     PowerWidth-1:0] first_power_q;
  logic      [ Log2AzimuthMax-1:0] first_index_q;
  logic                            first_update;

  // Local peaks
  logic      [AZIMUTH_LEN_MAX-1:0] rising_q;
  logic      [AZIMUTH_LEN_MAX-1:0] excluded_q;
  logic      [AZIMUTH_LEN_MAX-1:0] candidate_q;
  node_t                           leaf                [AZIMUTH_LEN_MAX];
  node_t                           second;
  logic                            wrap_rising;
  // The product is below 2^40, so its two sign bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ ThresholdWidth-1:0] threshold_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   ProductWidth-1:0] threshold_product_q;

  // Neighbour reads
  logic      [ Log2AzimuthMax-1:0] read_index;
  logic      [     PowerWidth-1:0] read_power;
  logic      [     PowerWidth-1:0] first_below_q;
  logic      [     PowerWidth-1:0] first_above_q;
  logic      [     PowerWidth-1:0] second_below_q;
  logic      [     PowerWidth-1:0] second_above_q;
  logic                            job_load;
  logic                            job_valid_q;
  peak_job_t                       job_q;

  // Collect one detection, then evaluate it
  // The profile is taken again only after the job has been formed from it.
  assign profile_ready = !evaluate_q;
  assign accept = profile_valid && profile_ready;
  assign job_load = evaluate_q && step_q == StepWidth'(JobStep) && (!job_valid_q || job_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluate_q <= 1'b0;
      step_q     <= '0;
    end else if (clear) begin
      evaluate_q <= 1'b0;
      step_q     <= '0;
    end else begin
      if (accept && profile_last) begin
        evaluate_q <= 1'b1;
        step_q     <= '0;
      end else if (evaluate_q && step_q != StepWidth'(JobStep)) begin
        step_q <= step_q + 1'b1;
      end else if (job_load) begin
        evaluate_q <= 1'b0;
      end
    end
  end

  // Store the profile and track its maximum
  assign first_update = profile_first || profile_power > first_power_q ||
      (profile_power == first_power_q && profile_bin < first_index_q);

  always_ff @(posedge clk) begin
    if (accept) begin
      profile_q[profile_bin] <= profile_power;
      if (first_update) begin
        first_power_q <= profile_power;
        first_index_q <= profile_bin;
      end
    end
    if (accept && profile_first) begin
      buffer_q     <= profile_buffer;
      index_mask_q <= Log2AzimuthMax'((1 << cfg_log2_azimuth) - 1);
    end
  end

  // Compare every bin with the next one, modulo A
  // Only bin A - 1 wraps to bin 0, so its comparison takes bin A - 1 from the neighbour read,
  // which is free in this step, and every other bin compares with the bin above it.
  assign wrap_rising = read_power < profile_q[0];

  always_ff @(posedge clk) begin
    if (evaluate_q && step_q == '0) begin
      for (int index = 0; index < AZIMUTH_LEN_MAX; index++) begin
        rising_q[index] <= Log2AzimuthMax'(index) == index_mask_q ? wrap_rising :
            profile_q[index] < profile_q[(index+1)%AZIMUTH_LEN_MAX];
        excluded_q[index] <= Log2AzimuthMax'(index) == first_index_q ||
            Log2AzimuthMax'(index) == ((first_index_q - 1'b1) & index_mask_q) ||
            Log2AzimuthMax'(index) == ((first_index_q + 1'b1) & index_mask_q);
      end
      threshold_product_q <= threshold_product[ProductWidth-1:0];
    end
  end

  // Scale the largest value by the second-peak threshold
  // Both operands are unsigned, so each gets a zero sign bit for the signed Booth tree.
  hr_mul_tree #(
      .A_WIDTH(PowerWidth + 1),
      .B_WIDTH(9)
  ) u_threshold (
      .a      ({1'b0, first_power_q}),
      .b      ({1'b0, cfg_second_threshold}),
      .product(threshold_product)
  );

  // Mark the local peaks outside the first peak and its neighbours
  always_ff @(posedge clk) begin
    if (evaluate_q && step_q == StepWidth'(1)) begin
      for (int index = 0; index < AZIMUTH_LEN_MAX; index++) begin
        logic rising_into;
        rising_into = index == 0 ? rising_q[index_mask_q] : rising_q[index-1];
        candidate_q[index] <= Log2AzimuthMax'(index) <= index_mask_q && rising_into &&
            !rising_q[index] && !excluded_q[index];
      end
    end
  end

  // Pick the strongest candidate through a comparison tree
  // The left input always holds the lower indices, so it wins a tie. A bin next to a local peak
  // is never a local peak itself, so of each even bin and the odd bin above it at most one is a
  // candidate, and the first level picks the valid one without a comparison. The bound checker
  // asserts this. The levels after it are registered two at a time.
  for (genvar index = 0; index < AZIMUTH_LEN_MAX; index++) begin : g_leaf
    assign leaf[index] = '{
            valid: candidate_q[index],
            power: profile_q[index],
            index: Log2AzimuthMax'(index)
        };
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Nodes = AZIMUTH_LEN_MAX >> (level + 1);
    localparam bit Registered = (level > 0 && level % 2 == 0) || (level == Levels - 1);

    node_t level_in [2*Nodes];
    node_t picked   [Nodes];
    node_t level_out[Nodes];

    if (level == 0) begin : g_from_leaves
      assign level_in = leaf;
    end else begin : g_from_level
      assign level_in = g_level[level-1].level_out;
    end

    for (genvar node = 0; node < Nodes; node++) begin : g_node
      if (level == 0) begin : g_pair
        assign picked[node] = level_in[2*node].valid ? level_in[2*node] : level_in[2*node+1];
      end else begin : g_compare
        assign picked[node] = level_in[2*node].valid &&
            (!level_in[2*node+1].valid || level_in[2*node].power >= level_in[2*node+1].power) ?
            level_in[2*node] : level_in[2*node+1];
      end
    end

    if (Registered) begin : g_register
      always_ff @(posedge clk) begin
        level_out <= picked;
      end
    end else begin : g_pass
      assign level_out = picked;
    end
  end

  assign second = g_level[Levels-1].level_out[0];

  // Read the last bin, then the neighbours of both peaks, one per cycle
  always_comb begin
    if (step_q == '0) begin
      read_index = index_mask_q;
    end else begin
      unique case (step_q - StepWidth'(ReadStart))
        StepWidth'(0): read_index = (first_index_q - 1'b1) & index_mask_q;
        StepWidth'(1): read_index = (first_index_q + 1'b1) & index_mask_q;
        StepWidth'(2): read_index = (second.index - 1'b1) & index_mask_q;
        default:       read_index = (second.index + 1'b1) & index_mask_q;
      endcase
    end
  end

  assign read_power = profile_q[read_index];

  always_ff @(posedge clk) begin
    if (evaluate_q) begin
      if (step_q == StepWidth'(ReadStart)) begin
        first_below_q <= read_power;
      end
      if (step_q == StepWidth'(ReadStart + 1)) begin
        first_above_q <= read_power;
      end
      if (step_q == StepWidth'(ReadStart + 2)) begin
        second_below_q <= read_power;
      end
      if (step_q == StepWidth'(ReadStart + 3)) begin
        second_above_q <= read_power;
      end
    end
  end

  // Hand the peaks to the elevation stage
  // The second peak is kept when 256 P[a2] >= SECOND_THRESHOLD P[a1].
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (clear) begin
      job_valid_q <= 1'b0;
    end else if (job_load) begin
      job_valid_q <= 1'b1;
    end else if (job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      job_q.buffer <= buffer_q;
      job_q.keep_second         <= second.valid && cfg_second_threshold != '0 &&
          {second.power, 8'h00} >= threshold_product_q;
      job_q.first_index <= AzimuthWidth'(first_index_q);
      job_q.first_power.below <= first_below_q;
      job_q.first_power.centre <= first_power_q;
      job_q.first_power.above <= first_above_q;
      job_q.second_index <= AzimuthWidth'(second.index);
      job_q.second_power.below <= second_below_q;
      job_q.second_power.centre <= second.power;
      job_q.second_power.above <= second_above_q;
    end
  end

  assign job_valid = job_valid_q;
  assign job = job_q;

endmodule
