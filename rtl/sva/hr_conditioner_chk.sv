// Conditioner checker

module hr_conditioner_chk (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               flush,
    input hr_pkg::ingest_ctx_t [hr_pkg::NumContexts-1:0]      ctx_info,
    input logic                [   hr_pkg::NumLanes-1:0]      lane_in_valid,
    input logic                [   hr_pkg::NumLanes-1:0]      lane_in_ready,
    input logic                [   hr_pkg::NumLanes-1:0]      lane_out_valid,
    input logic                [   hr_pkg::NumLanes-1:0]      lane_out_ready,
    input logic                [   hr_pkg::NumLanes-1:0]      access_pending_q,
    input logic                                               table_req_valid,
    input logic                                               table_req_ready,
    input logic                                               table_rsp_valid,
    input logic                [   hr_pkg::NumLanes-1:0]      flag_event,
    input logic                [   hr_pkg::NumLanes-1:0]      flag_adc_event,
    input logic                [   hr_pkg::NumLanes-1:0]      skid_push,
    input hr_pkg::lane_t       [   hr_pkg::NumLanes-1:0]      skid_item,
    input logic                [   hr_pkg::NumLanes-1:0]      detect_push,
    input logic                [   hr_pkg::NumLanes-1:0]      detect_pop,
    input logic                [   hr_pkg::NumLanes-1:0][3:0] detect_fill
);

  import hr_pkg::*;

  // Samples a lane can hold: fourteen stages, the taper queue and a two-entry skid
  localparam int unsigned TaperQueueDepth = 8;
  localparam int unsigned LaneCapacity = 14 + TaperQueueDepth + 2;
  localparam int unsigned FlightWidth = 8;

  logic [FlightWidth-1:0] in_flight_q         [NumLanes];
  logic [   NumLanes-1:0] flushed_q;
  logic                   table_outstanding_q;

  // Count items inside each lane and table accesses awaiting a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        in_flight_q[lane] <= '0;
      end
      flushed_q           <= '0;
      table_outstanding_q <= 1'b0;
    end else begin
      // A flush drops what the lane holds, except the items already in its output skid
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (flush) begin
          in_flight_q[lane] <= '0;
          flushed_q[lane]   <= 1'b1;
        end else if (flushed_q[lane]) begin
          flushed_q[lane] <= lane_out_valid[lane];
          in_flight_q[lane] <= in_flight_q[lane] +
              FlightWidth'(lane_in_valid[lane] && lane_in_ready[lane]);
        end else begin
          in_flight_q[lane] <= in_flight_q[lane] +
              FlightWidth'(lane_in_valid[lane] && lane_in_ready[lane]) -
              FlightWidth'(lane_out_valid[lane] && lane_out_ready[lane]);
        end
      end
      if (table_req_valid && table_req_ready) begin
        table_outstanding_q <= 1'b1;
      end else if (table_rsp_valid) begin
        table_outstanding_q <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // Never lose or invent a sample
    a_capacity :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight_q[lane] <= FlightWidth'(LaneCapacity));
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_out_valid[lane] && !flushed_q[lane] && !flush |-> in_flight_q[lane] != '0);

    // Keep the input closed while a table access waits for the RAM port
    a_table_blocks_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        access_pending_q[lane] |-> !lane_in_ready[lane]);

    // Raise detector events only for a sample leaving the lane, an ADC event only with a flag
    a_flag_with_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        flag_event[lane] |-> skid_push[lane] && skid_item[lane].kind == LaneSample);
    a_adc_with_flag :
    assert property (@(posedge clk) disable iff (!rst_n) flag_adc_event[lane] |-> flag_event[lane]);

    // Flag only where the detector of the context is enabled, and zero every flagged sample
    a_flag_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        flag_event[lane] |-> ctx_info[skid_item[lane].ctx].desc.intf_enable);
    a_flag_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        flag_event[lane] |-> skid_item[lane].sample == '0);

    // Keep the taper queue within its depth, so that a full queue always releases its head
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n) detect_fill[lane] <= 4'(TaperQueueDepth));
    a_queue_full_pops :
    assert property (@(posedge clk) disable iff (!rst_n)
        detect_push[lane] && detect_fill[lane] == 4'(TaperQueueDepth) |-> detect_pop[lane]);
  end

  // Answer every table access exactly once and take one at a time
  a_table_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp_valid |-> table_outstanding_q);
  a_table_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_outstanding_q && !table_rsp_valid |-> !table_req_ready);

  a_table_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !table_rsp_valid);

endmodule
