// FFT core checker

module hr_fft_sdf_chk #(
    parameter int unsigned LOG2_MAX = 10,
    parameter int unsigned TAG_WIDTH = 8,
    parameter int unsigned CONTEXTS = 1,
    parameter int unsigned LANES = 1,
    localparam int unsigned ContextBits = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  enable,
    input logic            [            3:0]                     cfg_log2_len,
    input logic            [   LOG2_MAX-1:0]                     cfg_scale,
    input logic                                                  in_valid,
    input logic                                                  in_ready,
    input logic                                                  in_first,
    input hr_pkg::cplx24_t [      LANES-1:0]                     in_data,
    input logic            [  TAG_WIDTH-1:0]                     in_tag,
    input logic            [ContextBits-1:0]                     in_context,
    input logic                                                  out_valid,
    input logic                                                  out_first,
    input logic                                                  out_last,
    input logic            [   LOG2_MAX-1:0]                     out_bin,
    input hr_pkg::cplx24_t [      LANES-1:0]                     out_data,
    input logic            [  TAG_WIDTH-1:0]                     out_tag,
    input logic            [      LANES-1:0][CONTEXTS-1:0][ 3:0] sat_event_count,
    input logic                                                  in_at_first,
    input logic                                                  input_valid_q,
    input logic            [   LOG2_MAX-1:0]                     in_position_q,
    input logic            [   LOG2_MAX+1:0]                     in_flight_q,
    input logic                                                  final_valid,
    input logic            [            3:0]                     length_log2_q,
    input logic            [   LOG2_MAX-1:0]                     stage_scale_q,
    input logic            [            2:0]                     tag_count_q,
    input logic            [      LANES-1:0][CONTEXTS-1:0][19:0] sat_residual
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePointerWidth = $clog2(QueueDepth);
  localparam int unsigned Log2Min = 4;
  localparam int unsigned TagDepth = 4;
  localparam int unsigned InFlightLimit = (1 << (LOG2_MAX + 1)) + 64;

  logic                                       handshake;
  logic                                       emit;
  logic [                  3:0]               accepted_log2;
  logic [         LOG2_MAX : 0]               expected_length;
  logic [        TAG_WIDTH-1:0]               expected_tag;
  logic [         LOG2_MAX : 0]               out_count_q;
  logic [                  3:0]               length_queue_q    [QueueDepth];
  logic [        TAG_WIDTH-1:0]               tag_queue_q       [QueueDepth];
  logic [QueuePointerWidth-1:0]               queue_write_q;
  logic [QueuePointerWidth-1:0]               queue_read_q;
  logic [  QueuePointerWidth:0]               queue_count_q;
  logic [            LANES-1:0][CONTEXTS-1:0] sat_residual_high;

  assign handshake = in_valid && in_ready && enable;
  assign emit = out_valid && enable;

  // Clamp the requested length as the core does
  always_comb begin
    if (cfg_log2_len < 4'(Log2Min)) begin
      accepted_log2 = 4'(Log2Min);
    end else if (cfg_log2_len > 4'(LOG2_MAX)) begin
      accepted_log2 = 4'(LOG2_MAX);
    end else begin
      accepted_log2 = cfg_log2_len;
    end
  end

  // Queue length and tag of every transform that entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
      out_count_q   <= '0;
    end else begin
      if (handshake && in_first) begin
        length_queue_q[queue_write_q] <= accepted_log2;
        tag_queue_q[queue_write_q] <= in_tag;
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (emit && out_last) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      if ((handshake && in_first) && !(emit && out_last)) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (!(handshake && in_first) && (emit && out_last)) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
      if (emit) begin
        out_count_q <= out_last ? '0 : out_count_q + 1'b1;
      end
    end
  end

  assign expected_length = (LOG2_MAX + 1)'(1) << length_queue_q[queue_read_q];
  assign expected_tag = tag_queue_q[queue_read_q];

  // Check the input and output handshakes with the shared stream checker
  // A first sample also holds its configuration, tag and context while it is refused.
  hr_stream_chk #(
      .WIDTH($bits({in_first, in_data}))
  ) u_in_stream_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (in_valid),
      .ready   (in_ready && enable),
      .data    ({in_first, in_data}),
      .withdraw(1'b0)
  );

  hr_stream_chk #(
      .WIDTH($bits({cfg_log2_len, cfg_scale, in_tag, in_context}))
  ) u_first_stream_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (in_valid && in_first),
      .ready   (in_ready && enable),
      .data    ({cfg_log2_len, cfg_scale, in_tag, in_context}),
      .withdraw(1'b0)
  );

  hr_stream_chk #(
      .WIDTH        ($bits({out_first, out_last, out_bin, out_data, out_tag, sat_event_count})),
      .RESET_VALID  (1'b1),
      .RESET_AT_EDGE(1'b1)
  ) u_out_stream_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (out_valid),
      .ready   (enable),
      .data    ({out_first, out_last, out_bin, out_data, out_tag, sat_event_count}),
      .withdraw(1'b0)
  );

  // Refuse input in reset and clear, from the second cycle of a clear taken at an edge
  // This checks in_ready alone, because the stream checker sees it only together with enable.
  property p_in_ready_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !in_ready;
  endproperty
  a_in_ready_reset :
  assert property (p_in_ready_reset)
  else $error("in_ready high in reset");

  // Mark exactly the first sample of each transform
  property p_in_first_marks_start;
    @(posedge clk) disable iff (!rst_n) handshake |-> in_first == in_at_first;
  endproperty
  a_in_first_marks_start :
  assert property (p_in_first_marks_start);

  // Take in a sample only on a handshake
  property p_accept_on_handshake;
    @(posedge clk) disable iff (!rst_n) enable |=> input_valid_q == $past(
        handshake
    );
  endproperty
  a_accept_on_handshake :
  assert property (p_accept_on_handshake);

  property p_position_on_handshake;
    @(posedge clk) disable iff (!rst_n) !handshake |=> $stable(
        in_position_q
    );
  endproperty
  a_position_on_handshake :
  assert property (p_position_on_handshake);

  // Keep the output idle and the event counts while the pipeline is stalled
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n) !enable |=> $stable(
        out_valid
    ) && $stable(
        sat_event_count
    );
  endproperty
  a_out_hold :
  assert property (p_out_hold);

  // Emit exactly the transform length between first and last
  property p_out_known;
    @(posedge clk) disable iff (!rst_n) emit |-> queue_count_q != '0;
  endproperty
  a_out_known :
  assert property (p_out_known);

  property p_out_first;
    @(posedge clk) disable iff (!rst_n) emit |-> out_first == (out_count_q == '0);
  endproperty
  a_out_first :
  assert property (p_out_first);

  property p_out_last;
    @(posedge clk) disable iff (!rst_n)
        emit |-> out_last == (out_count_q == expected_length - 1'b1);
  endproperty
  a_out_last :
  assert property (p_out_last);

  property p_out_bin_range;
    @(posedge clk) disable iff (!rst_n) emit |-> (LOG2_MAX + 1)'(out_bin) < expected_length;
  endproperty
  a_out_bin_range :
  assert property (p_out_bin_range);

  property p_out_tag;
    @(posedge clk) disable iff (!rst_n) emit |-> out_tag == expected_tag;
  endproperty
  a_out_tag :
  assert property (p_out_tag);

  // Emit nothing that never entered
  property p_no_phantom_output;
    @(posedge clk) disable iff (!rst_n) final_valid |-> in_flight_q != '0;
  endproperty
  a_no_phantom_output :
  assert property (p_no_phantom_output);

  property p_in_flight_bound;
    @(posedge clk) disable iff (!rst_n) 32'(in_flight_q) <= InFlightLimit;
  endproperty
  a_in_flight_bound :
  assert property (p_in_flight_bound);

  // Keep the configuration while a transform is in flight
  property p_config_stable;
    @(posedge clk) disable iff (!rst_n) in_flight_q != '0 |=> $stable(
        length_log2_q
    ) && $stable(
        stage_scale_q
    );
  endproperty
  a_config_stable :
  assert property (p_config_stable);

  // Never let the tag queue hold off input
  property p_tag_headroom;
    @(posedge clk) disable iff (!rst_n) 32'(tag_count_q) < TagDepth;
  endproperty
  a_tag_headroom :
  assert property (p_tag_headroom);

  // Keep the saturation backlog far from its limit
  for (genvar lane = 0; lane < LANES; lane++) begin : g_residual_lane
    for (genvar context_index = 0; context_index < CONTEXTS; context_index++) begin : g_residual
      assign sat_residual_high[lane][context_index] = sat_residual[lane][context_index][19:16] != '0;
    end
  end

  property p_sat_residual_headroom;
    @(posedge clk) disable iff (!rst_n) sat_residual_high == '0;
  endproperty
  a_sat_residual_headroom :
  assert property (p_sat_residual_headroom);

endmodule
