// Radix-2^2 SDF FFT core

module hr_fft_sdf #(
    parameter int unsigned LOG2_MAX = 10,
    parameter int unsigned TAG_WIDTH = 8,
    parameter int unsigned CONTEXTS = 1,
    parameter int unsigned LANES = 1,
    localparam int unsigned ContextBits = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 clear,
    input  logic                                                 enable,
    input  logic            [            3:0]                    cfg_log2_len,
    input  logic            [   LOG2_MAX-1:0]                    cfg_scale,
    input  logic                                                 in_valid,
    output logic                                                 in_ready,
    // The core finds transform starts by counting, and the bound checker holds in_first to them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                 in_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hr_pkg::cplx24_t [      LANES-1:0]                    in_data,
    input  logic            [  TAG_WIDTH-1:0]                    in_tag,
    input  logic            [ContextBits-1:0]                    in_context,
    output logic                                                 out_valid,
    output logic                                                 out_first,
    output logic                                                 out_last,
    output logic            [   LOG2_MAX-1:0]                    out_bin,
    output hr_pkg::cplx24_t [      LANES-1:0]                    out_data,
    output logic            [  TAG_WIDTH-1:0]                    out_tag,
    output logic            [      LANES-1:0][CONTEXTS-1:0][3:0] sat_event_count
);

  localparam int unsigned Log2Min = 4;
  localparam int unsigned LoneFirst = LOG2_MAX % 2;
  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagPointerWidth = $clog2(TagDepth);
  localparam int unsigned InFlightWidth = LOG2_MAX + 2;
  localparam int unsigned SatSumWidth = $clog2(3 * LOG2_MAX + 1);
  localparam int unsigned SatResidualWidth = 20;
  localparam logic [3:0] SatCountMax = 4'd15;

  // Active configuration
  logic ready_q;
  logic [3:0] length_log2_q;
  logic [LOG2_MAX-1:0] stage_scale_q;
  logic [LOG2_MAX-1:0] scale_q;
  logic [LOG2_MAX-1:0] scale_mask_q;
  logic [LOG2_MAX-1:0] stage_active_q;
  logic [LOG2_MAX-1:0] stage_first_q;
  logic [LOG2_MAX-1:0] position_step_q;
  logic [LOG2_MAX-1:0] position_last_q;

  // Requested configuration
  logic [3:0] length_log2_request;
  logic [3:0] unused_stages_request;
  logic [LOG2_MAX-1:0] stage_scale_request;
  logic [LOG2_MAX-1:0] scale_mask_request;
  logic [LOG2_MAX-1:0] stage_active_request;
  logic [LOG2_MAX-1:0] stage_first_request;
  logic [LOG2_MAX-1:0] position_step_request;
  logic config_differs;

  // Input side
  logic [LOG2_MAX-1:0] in_position_q;
  logic in_at_first;
  logic input_accept;
  logic config_load;
  logic input_valid_q;
  hr_pkg::cplx24_t [LANES-1:0] input_data_q;
  logic [InFlightWidth-1:0] in_flight_q;
  logic pipeline_busy;

  // Tag queue
  logic [TAG_WIDTH-1:0] tag_store_q[TagDepth];
  logic [TagPointerWidth-1:0] tag_write_pointer_q;
  logic [TagPointerWidth-1:0] tag_read_pointer_q;
  logic [TagPointerWidth:0] tag_count_q;
  logic tag_full;
  logic tag_push;
  logic tag_pop;

  // Stage chain, entry p feeds stage p + 1
  logic [LOG2_MAX:0] link_valid;
  hr_pkg::cplx24_t [LANES-1:0] link_data[LOG2_MAX+1];
  logic [LANES-1:0] twiddle_sat[LOG2_MAX];
  logic [LANES-1:0][1:0] stage_sat_count[LOG2_MAX];
  logic [ContextBits-1:0] stage_context[LOG2_MAX];
  logic [ContextBits-1:0] twiddle_context[LOG2_MAX];

  // Output side
  logic final_valid;
  logic [LOG2_MAX-1:0] out_position_q;
  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  logic [LOG2_MAX-1:0] out_bin_q;
  hr_pkg::cplx24_t [LANES-1:0] out_data_q;
  logic [TAG_WIDTH-1:0] out_tag_q;
  logic [LANES-1:0][CONTEXTS-1:0][SatResidualWidth-1:0] sat_residual_q;
  logic [LANES-1:0][CONTEXTS-1:0][3:0] sat_event_count_q;

  // Clamp the requested length and align the schedule to the chain end
  always_comb begin
    if (cfg_log2_len < 4'(Log2Min)) begin
      length_log2_request = 4'(Log2Min);
    end else if (cfg_log2_len > 4'(LOG2_MAX)) begin
      length_log2_request = 4'(LOG2_MAX);
    end else begin
      length_log2_request = cfg_log2_len;
    end
    unused_stages_request = 4'(LOG2_MAX) - length_log2_request;
    stage_scale_request   = cfg_scale << unused_stages_request;
    position_step_request = LOG2_MAX'(1) << unused_stages_request;
    for (int index = 0; index < LOG2_MAX; index++) begin
      stage_active_request[index] = (4'(index) >= unused_stages_request);
      stage_first_request[index]  = (4'(index) == unused_stages_request);
      scale_mask_request[index]   = (4'(index) < length_log2_request);
    end
  end

  // Compare the schedule ahead of its alignment shift, in the bits the length
  // uses, to keep the shifter off the path to in_ready
  assign config_differs = (length_log2_request != length_log2_q) ||
      (((cfg_scale ^ scale_q) & scale_mask_q) != '0);
  assign pipeline_busy = (in_flight_q != '0);
  assign tag_full = (tag_count_q == (TagPointerWidth + 1)'(TagDepth));
  assign in_at_first = (in_position_q == '0);

  // Hold off a first sample only for a drain or a full tag queue
  assign in_ready = ready_q && !(in_at_first && ((config_differs && pipeline_busy) || tag_full));
  assign input_accept = in_valid && in_ready && enable;
  assign config_load = input_accept && in_at_first;

  // Leave reset before accepting samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (clear) begin
      ready_q <= 1'b0;
    end else if (enable) begin
      ready_q <= 1'b1;
    end
  end

  // Load the configuration with the first sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_log2_q   <= 4'(LOG2_MAX);
      stage_scale_q   <= '0;
      scale_q         <= '0;
      scale_mask_q    <= '1;
      stage_active_q  <= '1;
      stage_first_q   <= LOG2_MAX'(1);
      position_step_q <= LOG2_MAX'(1);
      position_last_q <= '1;
    end else if (clear) begin
      length_log2_q   <= 4'(LOG2_MAX);
      stage_scale_q   <= '0;
      scale_q         <= '0;
      scale_mask_q    <= '1;
      stage_active_q  <= '1;
      stage_first_q   <= LOG2_MAX'(1);
      position_step_q <= LOG2_MAX'(1);
      position_last_q <= '1;
    end else if (config_load) begin
      length_log2_q   <= length_log2_request;
      stage_scale_q   <= stage_scale_request;
      scale_q         <= cfg_scale;
      scale_mask_q    <= scale_mask_request;
      stage_active_q  <= stage_active_request;
      stage_first_q   <= stage_first_request;
      position_step_q <= position_step_request;
      position_last_q <= '0 - position_step_request;
    end
  end

  // Count input positions and samples in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_position_q <= '0;
      input_valid_q <= 1'b0;
      in_flight_q   <= '0;
    end else if (clear) begin
      in_position_q <= '0;
      input_valid_q <= 1'b0;
      in_flight_q   <= '0;
    end else if (enable) begin
      if (input_accept) begin
        in_position_q <= in_position_q + position_step_q;
        if (config_load) begin
          in_position_q <= position_step_request;
        end
      end
      input_valid_q <= input_accept;
      if (input_accept && !final_valid) begin
        in_flight_q <= in_flight_q + 1'b1;
      end else if (final_valid && !input_accept) begin
        in_flight_q <= in_flight_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_accept) begin
      input_data_q <= in_data;
    end
  end

  // Queue tags from first sample to last output
  assign tag_push = config_load;
  assign tag_pop  = final_valid && (out_position_q == position_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_pointer_q <= '0;
      tag_read_pointer_q  <= '0;
      tag_count_q         <= '0;
    end else if (clear) begin
      tag_write_pointer_q <= '0;
      tag_read_pointer_q  <= '0;
      tag_count_q         <= '0;
    end else if (enable) begin
      if (tag_push) begin
        tag_write_pointer_q <= tag_write_pointer_q + 1'b1;
      end
      if (tag_pop) begin
        tag_read_pointer_q <= tag_read_pointer_q + 1'b1;
      end
      if (tag_push && !tag_pop) begin
        tag_count_q <= tag_count_q + 1'b1;
      end else if (tag_pop && !tag_push) begin
        tag_count_q <= tag_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && tag_push) begin
      tag_store_q[tag_write_pointer_q] <= in_tag;
    end
  end

  // Keep the context of each transform when there are several
  if (CONTEXTS > 1) begin : g_context_queue
    logic [ContextBits-1:0] context_store_q[TagDepth];

    always_ff @(posedge clk) begin
      if (enable && tag_push) begin
        context_store_q[tag_write_pointer_q] <= in_context;
      end
    end
  end else begin : g_context_unused
    // A single context needs no queue
    logic unused_context;
    assign unused_context = ^in_context;
  end

  // Build the stage chain
  // Stage pairs end at the last stage. With an odd LOG2_MAX the first stage is
  // a lone radix-2 stage, and with an even one the first stage in use acts as
  // the lone stage whenever the length exponent is odd.
  assign link_valid[0] = 1'b0;
  assign link_data[0]  = '0;

  for (genvar stage = 1; stage <= LOG2_MAX; stage++) begin : g_stage
    localparam bit LoneStage = (LoneFirst == 1) && (stage == 1);
    localparam bit PairFirst = !LoneStage && (((stage - LoneFirst) % 2) == 1);
    localparam bit HasTwiddle = !PairFirst && (stage < LOG2_MAX);

    logic                        stage_in_valid;
    hr_pkg::cplx24_t [LANES-1:0] stage_in_data;
    logic                        stage_out_valid;
    hr_pkg::cplx24_t [LANES-1:0] stage_out_data;

    // Inject samples at the first stage in use
    assign stage_in_valid = (stage_first_q[stage-1] && input_valid_q) || link_valid[stage-1];
    assign stage_in_data  = stage_first_q[stage-1] ? input_data_q : link_data[stage-1];

    hr_fft_stage #(
        .DELAY (1 << (LOG2_MAX - stage)),
        .LANES (LANES),
        .ROTATE(PairFirst)
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .enable       (enable),
        .cfg_active   (stage_active_q[stage-1]),
        .cfg_scale    (stage_scale_q[stage-1]),
        .cfg_rotate   (PairFirst && stage_active_q[stage-1]),
        .in_valid     (stage_in_valid),
        .in_data      (stage_in_data),
        .out_valid    (stage_out_valid),
        .out_data     (stage_out_data),
        .out_sat_count(stage_sat_count[stage-1])
    );

    // Follow the transform at the stage output when events go to several contexts
    if (CONTEXTS > 1) begin : g_stage_context
      logic [TagPointerWidth-1:0] stage_transform;

      hr_fft_transform_count #(
          .LOG2_MAX     (LOG2_MAX),
          .POINTER_WIDTH(TagPointerWidth)
      ) u_stage_count (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .enable       (enable),
          .position_step(position_step_q),
          .position_last(position_last_q),
          .out_valid    (stage_out_valid),
          .transform    (stage_transform)
      );

      assign stage_context[stage-1] = g_context_queue.context_store_q[stage_transform];
    end else begin : g_one_context
      assign stage_context[stage-1] = '0;
    end

    if (HasTwiddle) begin : g_twiddle
      logic [ContextBits-1:0] twiddle_out_context;

      hr_fft_twiddle #(
          .QUARTER_LOG2 (LOG2_MAX - stage),
          .LANES        (LANES),
          .CONTEXT_WIDTH(ContextBits)
      ) u_twiddle (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear      (clear),
          .enable     (enable),
          .cfg_lone   (LoneStage || stage_first_q[stage-1]),
          .in_valid   (stage_out_valid),
          .in_data    (stage_out_data),
          .in_context (stage_context[stage-1]),
          .out_valid  (link_valid[stage]),
          .out_data   (link_data[stage]),
          .out_context(twiddle_out_context),
          .out_sat    (twiddle_sat[stage-1])
      );

      assign twiddle_context[stage-1] = (CONTEXTS > 1) ? twiddle_out_context : '0;
    end else begin : g_direct
      assign link_valid[stage]        = stage_out_valid;
      assign link_data[stage]         = stage_out_data;
      assign twiddle_sat[stage-1]     = '0;
      assign twiddle_context[stage-1] = '0;
    end
  end

  assign final_valid = link_valid[LOG2_MAX];

  // Number and tag the outputs in emission order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_position_q <= '0;
      out_valid_q    <= 1'b0;
      out_first_q    <= 1'b0;
      out_last_q     <= 1'b0;
    end else if (clear) begin
      out_position_q <= '0;
      out_valid_q    <= 1'b0;
      out_first_q    <= 1'b0;
      out_last_q     <= 1'b0;
    end else if (enable) begin
      out_valid_q <= final_valid;
      if (final_valid) begin
        out_position_q <= out_position_q + position_step_q;
        out_first_q    <= (out_position_q == '0);
        out_last_q     <= (out_position_q == position_last_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && final_valid) begin
      out_data_q <= link_data[LOG2_MAX];
      out_tag_q  <= tag_store_q[tag_read_pointer_q];
      for (int bit_index = 0; bit_index < LOG2_MAX; bit_index++) begin
        out_bin_q[bit_index] <= out_position_q[LOG2_MAX-1-bit_index];
      end
    end
  end

  // Sum saturation events per lane and context
  // Each event goes to the context of the transform that raised it. A
  // butterfly stage can raise two events in one cycle and a twiddle stage
  // one. Any excess over 15 is carried to later cycles, so the total per
  // transform stays exact.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sat_lane
    logic [CONTEXTS-1:0][     SatSumWidth-1:0] sat_sum;
    logic [CONTEXTS-1:0][     SatSumWidth-1:0] sat_sum_q;
    logic [CONTEXTS-1:0][SatResidualWidth-1:0] sat_pending;

    always_comb begin
      sat_sum = '0;
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        for (int index = 0; index < LOG2_MAX; index++) begin
          if (stage_context[index] == ContextBits'(context_index)) begin
            sat_sum[context_index] = sat_sum[context_index] +
                SatSumWidth'(stage_sat_count[index][lane]);
          end
          if (twiddle_context[index] == ContextBits'(context_index)) begin
            sat_sum[context_index] = sat_sum[context_index] +
                SatSumWidth'(twiddle_sat[index][lane]);
          end
        end
      end
    end

    for (genvar context_index = 0; context_index < CONTEXTS; context_index++) begin : g_context
      assign sat_pending[context_index] = sat_residual_q[lane][context_index] +
          SatResidualWidth'(sat_sum_q[context_index]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sat_sum_q[context_index] <= '0;
          sat_residual_q[lane][context_index] <= '0;
          sat_event_count_q[lane][context_index] <= '0;
        end else if (clear) begin
          sat_sum_q[context_index] <= '0;
          sat_residual_q[lane][context_index] <= '0;
          sat_event_count_q[lane][context_index] <= '0;
        end else if (enable) begin
          sat_sum_q[context_index] <= sat_sum[context_index];
          if (sat_pending[context_index] > SatResidualWidth'(SatCountMax)) begin
            sat_event_count_q[lane][context_index] <= SatCountMax;
            sat_residual_q[lane][context_index] <= sat_pending[context_index] -
                SatResidualWidth'(SatCountMax);
          end else begin
            sat_event_count_q[lane][context_index] <= sat_pending[context_index][3:0];
            sat_residual_q[lane][context_index] <= '0;
          end
        end
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_first = out_first_q;
  assign out_last = out_last_q;
  assign out_bin = out_bin_q;
  assign out_data = out_data_q;
  assign out_tag = out_tag_q;
  assign sat_event_count = sat_event_count_q;

endmodule
