// Conditioner interference detector

module hr_conditioner_detect #(
    parameter int unsigned PASS_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    input logic [hr_pkg::NumContexts-1:0]       ctx_enable,
    input logic [hr_pkg::NumContexts-1:0][ 7:0] ctx_ratio,
    input logic [hr_pkg::NumContexts-1:0][ 3:0] ctx_tc,
    input logic [hr_pkg::NumContexts-1:0][15:0] ctx_est_init,

    input logic                                     in_valid,
    input logic                                     in_sample,
    input logic                                     in_first,
    input logic                                     in_last,
    input logic          [hr_pkg::ContextWidth-1:0] in_ctx,
    input logic                                     in_adc,
    input hr_pkg::iq16_t                            in_x2,
    input logic          [          PASS_WIDTH-1:0] in_pass,

    output logic                           out_valid,
    output logic                           out_flag,
    output logic                           out_flag_adc,
    output hr_pkg::iq16_t                  out_x3,
    output logic          [PASS_WIDTH-1:0] out_pass
);

  import hr_pkg::*;

  localparam int unsigned TaperReach = 7;
  localparam int unsigned QueueDepth = TaperReach + 1;
  localparam int unsigned FillWidth = $clog2(QueueDepth + 1);
  localparam int unsigned DistanceWidth = $clog2(TaperReach + 2);
  localparam int unsigned EstimateWidth = 16;
  localparam int unsigned ScaledWidth = EstimateWidth + 4;
  localparam int unsigned MarginWidth = EstimateWidth + 8 + 1;
  localparam int unsigned TaperProductWidth = SampleWidth + 3;
  localparam int unsigned TaperFracBits = 3;

  // Item travelling ahead of the loop
  typedef struct packed {
    logic sample;
    logic first;
    logic last;
    logic [ContextWidth-1:0] ctx;
    logic adc;
    iq16_t x2;
    logic [PASS_WIDTH-1:0] pass;
  } item_t;

  // Taper queue entry
  typedef struct packed {
    logic sample;
    logic first;
    logic last;
    logic flag;
    logic adc;
    iq16_t x2;
    logic [PASS_WIDTH-1:0] pass;
  } entry_t;

  // Envelope stages
  logic                                valid_d1;
  item_t                               item_d1;
  logic        [    EstimateWidth-1:0] magnitude_re_d1;
  logic        [    EstimateWidth-1:0] magnitude_im_d1;
  logic                                valid_d2;
  item_t                               item_d2;
  logic        [    EstimateWidth-1:0] envelope_d2;
  logic        [    EstimateWidth-1:0] larger;
  logic        [    EstimateWidth-1:0] smaller;
  logic                                valid_d3;
  // The context of the loop stage is only read ahead of it
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                               item_d3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      ScaledWidth-1:0] envelope_scaled_d3;
  logic        [    EstimateWidth-1:0] envelope_high_d3;
  logic        [    EstimateWidth-1:0] envelope_low_d3;
  logic        [    EstimateWidth-1:0] low_mask_d3;
  logic        [                  7:0] ratio_d3;
  logic        [                  3:0] tc_d3;
  logic                                detect_d3;
  logic        [    EstimateWidth-1:0] low_mask;

  // Estimate loop
  logic        [    EstimateWidth-1:0] estimate_q;
  logic signed [      MarginWidth-1:0] burst_margin;
  logic                                burst;
  logic                                borrow;
  logic        [    EstimateWidth-1:0] estimate_update;
  logic                                flagged;
  logic                                load_init;

  // Taper queue
  entry_t                              queue_q            [QueueDepth];
  logic        [        FillWidth-1:0] fill_q;
  entry_t                              push_entry;
  logic                                push;
  logic                                pop;
  logic        [        FillWidth-1:0] push_index;
  logic        [       QueueDepth-1:0] end_at;
  logic        [       QueueDepth-1:0] same_channel;
  logic                                end_in_queue;
  logic        [    DistanceWidth-1:0] ahead;
  logic        [    DistanceWidth-1:0] behind;
  logic        [    DistanceWidth-1:0] behind_q;
  logic        [    DistanceWidth-1:0] distance;

  // Taper stages
  logic                                valid_t1;
  // First and last are spent at the queue head
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                              entry_t1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    DistanceWidth-1:0] distance_t1;
  logic                                valid_t2;
  iq16_t                               x2_t2;
  logic                                flag_t2;
  logic                                flag_adc_t2;
  logic        [       PASS_WIDTH-1:0] pass_t2;
  logic                                zero_t2;
  logic                                taper_t2;
  logic signed [TaperProductWidth-1:0] product_re_t2;
  logic signed [TaperProductWidth-1:0] product_im_t2;
  iq16_t                               tapered;
  logic                                valid_t3;
  logic                                flag_t3;
  logic                                flag_adc_t3;
  logic        [       PASS_WIDTH-1:0] pass_t3;
  iq16_t                               x3_t3;

  // Advance the fixed stages together with the lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
      valid_d3 <= 1'b0;
      valid_t1 <= 1'b0;
      valid_t2 <= 1'b0;
      valid_t3 <= 1'b0;
    end else if (flush) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
      valid_d3 <= 1'b0;
      valid_t1 <= 1'b0;
      valid_t2 <= 1'b0;
      valid_t3 <= 1'b0;
    end else if (enable) begin
      valid_d1 <= in_valid;
      valid_d2 <= valid_d1;
      valid_d3 <= valid_d2;
      valid_t1 <= pop;
      valid_t2 <= valid_t1;
      valid_t3 <= valid_t2;
    end
  end

  // Take the magnitude of both parts
  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      item_d1.sample <= in_sample;
      item_d1.first <= in_first;
      item_d1.last <= in_last;
      item_d1.ctx <= in_ctx;
      item_d1.adc <= in_adc;
      item_d1.x2 <= in_x2;
      item_d1.pass <= in_pass;
      magnitude_re_d1 <= in_x2.i[SampleWidth-1] ? EstimateWidth'(-in_x2.i) : EstimateWidth'(in_x2.i);
      magnitude_im_d1 <= in_x2.q[SampleWidth-1] ? EstimateWidth'(-in_x2.q) : EstimateWidth'(in_x2.q);
    end
  end

  // Form the envelope, which stays below 49,153
  assign larger  = magnitude_re_d1 > magnitude_im_d1 ? magnitude_re_d1 : magnitude_im_d1;
  assign smaller = magnitude_re_d1 > magnitude_im_d1 ? magnitude_im_d1 : magnitude_re_d1;

  always_ff @(posedge clk) begin
    if (enable && valid_d1) begin
      item_d2     <= item_d1;
      envelope_d2 <= larger + (smaller >> 1);
    end
  end

  // Split the envelope at the time constant ahead of the loop
  assign low_mask = ~(EstimateWidth'('1) << ctx_tc[item_d2.ctx]);

  always_ff @(posedge clk) begin
    if (enable && valid_d2) begin
      item_d3            <= item_d2;
      envelope_scaled_d3 <= {envelope_d2, 4'b0000};
      envelope_high_d3   <= envelope_d2 >> ctx_tc[item_d2.ctx];
      envelope_low_d3    <= envelope_d2 & low_mask;
      low_mask_d3        <= low_mask;
      ratio_d3           <= ctx_ratio[item_d2.ctx];
      tc_d3              <= ctx_tc[item_d2.ctx];
      detect_d3          <= ctx_enable[item_d2.ctx];
    end
  end

  // Close the estimate loop in one cycle
  // The compare is one signed sum of the product terms and the scaled envelope, and the update
  // est + ((env - est) >> tc) is rewritten as est - (est >> tc) + (env >> tc) - borrow, with the
  // borrow taken from the bits below tc, so neither path chains a subtract, a shift and an add.
  assign burst_margin = MarginWidth'(estimate_q) * MarginWidth'(ratio_d3) -
      MarginWidth'(envelope_scaled_d3);
  assign burst = burst_margin[MarginWidth-1];
  assign borrow = envelope_low_d3 < (estimate_q & low_mask_d3);
  assign estimate_update = estimate_q + ~(estimate_q >> tc_d3) + envelope_high_d3 +
      EstimateWidth'(!borrow);
  assign flagged = detect_d3 && item_d3.sample && (item_d3.adc || burst);

  // Restart the estimate as the first sample of a channel enters the loop
  assign load_init = valid_d2 && item_d2.sample && item_d2.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
    end else if (enable) begin
      if (load_init) begin
        estimate_q <= ctx_est_init[item_d2.ctx];
      end else if (valid_d3 && item_d3.sample && !flagged) begin
        estimate_q <= estimate_update;
      end
    end
  end

  // Hold samples until the flags of the next seven of their channel are known
  assign push = enable && valid_d3 && !flush;

  always_comb begin
    push_entry.sample = item_d3.sample;
    push_entry.first  = item_d3.first;
    push_entry.last   = item_d3.last;
    push_entry.flag   = flagged;
    push_entry.adc    = flagged && item_d3.adc;
    push_entry.x2     = item_d3.x2;
    push_entry.pass   = item_d3.pass;
  end

  // Mark where a channel ends, after its last sample or at a marker
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      end_at[slot] = (FillWidth'(slot) < fill_q) && (queue_q[slot].last || !queue_q[slot].sample);
    end
  end

  assign end_in_queue = end_at != '0;
  assign pop = enable && !flush && (fill_q != '0) &&
      ((fill_q == FillWidth'(QueueDepth)) || end_in_queue);
  assign push_index = fill_q - FillWidth'(pop);

  // Find the nearest flag ahead of the head within its channel
  always_comb begin
    logic open_run;
    open_run = 1'b1;
    same_channel[0] = 1'b1;
    for (int slot = 1; slot < QueueDepth; slot++) begin
      open_run = open_run && !end_at[slot-1] && (FillWidth'(slot) < fill_q);
      same_channel[slot] = open_run;
    end
    ahead = DistanceWidth'(TaperReach + 1);
    for (int slot = QueueDepth - 1; slot >= 1; slot--) begin
      if (same_channel[slot] && queue_q[slot].flag) begin
        ahead = DistanceWidth'(slot);
      end
    end
  end

  // Take the distance behind from the samples already passed
  assign behind = queue_q[0].first ? DistanceWidth'(TaperReach + 1) : behind_q;

  always_comb begin
    if (queue_q[0].flag) begin
      distance = '0;
    end else if (ahead < behind) begin
      distance = ahead;
    end else begin
      distance = behind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q   <= '0;
      behind_q <= DistanceWidth'(TaperReach + 1);
    end else if (flush) begin
      fill_q   <= '0;
      behind_q <= DistanceWidth'(TaperReach + 1);
    end else begin
      fill_q <= fill_q + FillWidth'(push) - FillWidth'(pop);
      if (pop && queue_q[0].sample) begin
        if (queue_q[0].flag) begin
          behind_q <= DistanceWidth'(1);
        end else if (behind <= DistanceWidth'(TaperReach)) begin
          behind_q <= behind + 1'b1;
        end else begin
          behind_q <= behind;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (push && (push_index == FillWidth'(slot))) begin
        queue_q[slot] <= push_entry;
      end else if (pop && (slot < QueueDepth - 1)) begin
        queue_q[slot] <= queue_q[(slot+1)%QueueDepth];
      end
    end
  end

  // Register the head with its distance
  always_ff @(posedge clk) begin
    if (pop) begin
      entry_t1    <= queue_q[0];
      distance_t1 <= distance;
    end
  end

  // Scale by the distance, x2 * 4096 d over 2**15 being x2 * d over 8
  always_ff @(posedge clk) begin
    if (enable && valid_t1) begin
      x2_t2         <= entry_t1.x2;
      flag_t2       <= entry_t1.flag;
      flag_adc_t2   <= entry_t1.adc;
      pass_t2       <= entry_t1.pass;
      zero_t2       <= entry_t1.sample && (distance_t1 == '0);
      taper_t2      <= entry_t1.sample && (distance_t1 <= DistanceWidth'(TaperReach));
      product_re_t2 <= entry_t1.x2.i * $signed({1'b0, distance_t1[2:0]});
      product_im_t2 <= entry_t1.x2.q * $signed({1'b0, distance_t1[2:0]});
    end
  end

  // The tapered value is smaller than x2, so the rounding never saturates
  /* verilator lint_off PINCONNECTEMPTY */
  hr_round_sat #(
      .IN_WIDTH   (TaperProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(2)
  ) u_taper_round_re (
      .value_in (product_re_t2),
      .shift    (2'(TaperFracBits)),
      .value_out(tapered.i),
      .saturated()
  );

  hr_round_sat #(
      .IN_WIDTH   (TaperProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(2)
  ) u_taper_round_im (
      .value_in (product_im_t2),
      .shift    (2'(TaperFracBits)),
      .value_out(tapered.q),
      .saturated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Zero flagged samples and pick the tapered or untouched value
  always_ff @(posedge clk) begin
    if (enable && valid_t2) begin
      flag_t3     <= flag_t2;
      flag_adc_t3 <= flag_adc_t2;
      pass_t3     <= pass_t2;
      if (zero_t2) begin
        x3_t3 <= '0;
      end else if (taper_t2) begin
        x3_t3 <= tapered;
      end else begin
        x3_t3 <= x2_t2;
      end
    end
  end

  assign out_valid    = valid_t3;
  assign out_flag     = flag_t3;
  assign out_flag_adc = flag_adc_t3;
  assign out_x3       = x3_t3;
  assign out_pass     = pass_t3;

endmodule
