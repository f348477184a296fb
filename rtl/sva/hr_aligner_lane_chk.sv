// Aligner lane readout checker

module hr_aligner_lane_chk
  import hr_pkg::*;
#(
    parameter  int unsigned NUM_MMIC    = hr_pkg::NumMmic,
    localparam int unsigned MmicPerLane = NUM_MMIC / NumLanes,
    localparam int unsigned SumWidth    = 32,
    localparam int unsigned CountWidth  = SampleIndexWidth + 1
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Contexts
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [NumContexts-1:0] ctx_open_pulse,

    // Fragment streams
    input logic       [NUM_MMIC-1:0] frag_valid,
    input logic       [NUM_MMIC-1:0] frag_ready,
    input frag_beat_t [NUM_MMIC-1:0] frag_beat,

    // Fragment map writes
    input logic                    map_write_valid,
    input logic [  ChirpWidth-1:0] map_write_chirp,
    input logic [     NumMmic-1:0] map_write_bits,
    input logic [ContextWidth-1:0] chirp_ctx,

    // Lanes
    input logic  [NumLanes-1:0] lane_valid,
    input logic  [NumLanes-1:0] lane_ready,
    input lane_t [NumLanes-1:0] lane_data
);

  typedef logic [SumWidth-1:0] sum_t;

  // Received bits of every context as the map records them
  logic received_q[NumContexts][ChirpsMax][NUM_MMIC];

  // Plain and position-weighted sums of the first fragment of each (chirp, MMIC) and RX
  // The weighted sum catches samples read out of order or twice as well as wrong values.
  sum_t payload_sum_q[NumContexts][ChirpsMax][NUM_MMIC][RxPerMmic];
  sum_t payload_weighted_q[NumContexts][ChirpsMax][NUM_MMIC][RxPerMmic];
  logic seen_q[NumContexts][ChirpsMax][NUM_MMIC];
  logic [NUM_MMIC-1:0] first_q;
  logic [NUM_MMIC-1:0][ContextWidth-1:0] frag_ctx_q;
  logic [NUM_MMIC-1:0][ChirpWidth-1:0] frag_chirp_q;
  logic [NUM_MMIC-1:0][CountWidth-1:0] position_q;
  sum_t running_sum_q[NUM_MMIC][RxPerMmic];
  sum_t running_weighted_q[NUM_MMIC][RxPerMmic];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q    <= '0;
      position_q <= '0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
          for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
            received_q[ctx][chirp][mmic] <= 1'b0;
            seen_q[ctx][chirp][mmic]     <= 1'b0;
          end
        end
      end
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (ctx_open_pulse[ctx] || discard) begin
          for (int chirp = 0; chirp < ChirpsMax; chirp++) begin
            for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
              received_q[ctx][chirp][mmic] <= 1'b0;
              seen_q[ctx][chirp][mmic]     <= 1'b0;
            end
          end
        end
      end
      if (map_write_valid && !discard) begin
        for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
          received_q[chirp_ctx][map_write_chirp][mmic] <= map_write_bits[mmic];
        end
      end

      // Add up the payload of each port's fragment
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        if (!discard && frag_valid[mmic] && frag_ready[mmic]) begin
          if (frag_beat[mmic].kind == BeatHeader) begin
            first_q[mmic] <= !seen_q[frag_beat[mmic].ctx][frag_beat[mmic].chirp][mmic];
            seen_q[frag_beat[mmic].ctx][frag_beat[mmic].chirp][mmic] <= 1'b1;
            frag_ctx_q[mmic] <= frag_beat[mmic].ctx;
            frag_chirp_q[mmic] <= frag_beat[mmic].chirp;
            position_q[mmic] <= '0;
            for (int rx = 0; rx < RxPerMmic; rx++) begin
              running_sum_q[mmic][rx]      <= '0;
              running_weighted_q[mmic][rx] <= '0;
            end
          end else if (frag_beat[mmic].kind == BeatPayload) begin
            position_q[mmic] <= position_q[mmic] + 1'b1;
            for (int rx = 0; rx < RxPerMmic; rx++) begin
              running_sum_q[mmic][rx] <= running_sum_q[mmic][rx] + frag_beat[mmic].data[rx*32+:32];
              running_weighted_q[mmic][rx] <= running_weighted_q[mmic][rx] +
                  frag_beat[mmic].data[rx*32+:32] * (sum_t'(position_q[mmic]) + 1'b1);
            end
          end else if (first_q[mmic]) begin
            for (int rx = 0; rx < RxPerMmic; rx++) begin
              payload_sum_q[frag_ctx_q[mmic]][frag_chirp_q[mmic]][mmic][rx] <= running_sum_q[mmic][rx];
              payload_weighted_q[frag_ctx_q[mmic]][frag_chirp_q[mmic]][mmic][rx] <=
                  running_weighted_q[mmic][rx];
            end
          end
        end
      end
    end
  end

  // Follow each lane through the chirps of a frame
  logic [NumLanes-1:0]                       item_fire;
  logic [NumLanes-1:0]                       last_valid_q;
  logic [NumLanes-1:0][    ContextWidth-1:0] last_ctx_q;
  logic [NumLanes-1:0][      ChirpWidth-1:0] last_chirp_q;
  logic [NumLanes-1:0][         RxWidth-1:0] last_rx_q;
  logic [NumLanes-1:0][SampleIndexWidth-1:0] last_index_q;
  logic [NumLanes-1:0][         RxWidth-1:0] channels_q;
  sum_t [NumLanes-1:0]                       lane_sum_q;
  sum_t [NumLanes-1:0]                       lane_weighted_q;
  logic [NumLanes-1:0][      CountWidth-1:0] lane_count_q;
  logic [NumLanes-1:0]                       new_chirp;
  logic [NumLanes-1:0]                       order_ok;
  logic [NumLanes-1:0]                       received_ok;
  logic [NumLanes-1:0]                       data_ok;
  logic [NumLanes-1:0]                       complete_ok;
  logic [NumLanes-1:0][         RxWidth-1:0] expected_channels;
  logic [NumLanes-1:0][       MmicWidth-1:0] item_mmic;
  sum_t [NumLanes-1:0]                       item_sum;
  sum_t [NumLanes-1:0]                       item_weighted;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      item_fire[lane] = lane_valid[lane] && lane_ready[lane];
      item_mmic[lane] = MmicWidth'(lane_data[lane].rx / RxWidth'(RxPerMmic));
      item_sum[lane] = lane_sum_q[lane] + lane_data[lane].sample;
      item_weighted[lane] = lane_weighted_q[lane] +
          lane_data[lane].sample * (sum_t'(lane_data[lane].index) + 1'b1);
      new_chirp[lane] = last_valid_q[lane] && (lane_data[lane].kind != LaneSample ||
          lane_data[lane].chirp != last_chirp_q[lane] || lane_data[lane].ctx != last_ctx_q[lane]);

      // Strictly rising chirp, RX and index within a frame
      order_ok[lane] = !last_valid_q[lane] || lane_data[lane].kind == LaneEndFrame ||
          (lane_data[lane].ctx == last_ctx_q[lane] && (lane_data[lane].chirp > last_chirp_q[lane] ||
          (lane_data[lane].kind == LaneSample && lane_data[lane].chirp == last_chirp_q[lane] &&
          {lane_data[lane].rx, lane_data[lane].index} > {last_rx_q[lane], last_index_q[lane]})));

      received_ok[lane] = lane_data[lane].kind != LaneSample ||
          received_q[lane_data[lane].ctx][lane_data[lane].chirp][item_mmic[lane]];

      data_ok[lane] = lane_data[lane].kind != LaneSample || !lane_data[lane].last ||
          (item_sum[lane] == payload_sum_q[lane_data[lane].ctx][lane_data[lane].chirp]
              [item_mmic[lane]][lane_data[lane].rx[1:0]] &&
          item_weighted[lane] == payload_weighted_q[lane_data[lane].ctx][lane_data[lane].chirp]
              [item_mmic[lane]][lane_data[lane].rx[1:0]] &&
          lane_count_q[lane] + 1'b1 ==
              CountWidth'(1) << ctx_info[lane_data[lane].ctx].desc.log2_samples);

      expected_channels[lane] = '0;
      for (int mmic = lane * MmicPerLane; mmic < (lane + 1) * MmicPerLane; mmic++) begin
        if (received_q[last_ctx_q[lane]][last_chirp_q[lane]][mmic]) begin
          expected_channels[lane] = expected_channels[lane] + RxWidth'(RxPerMmic);
        end
      end
      complete_ok[lane] = !new_chirp[lane] || channels_q[lane] == expected_channels[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q    <= '0;
      last_ctx_q      <= '0;
      last_chirp_q    <= '0;
      last_rx_q       <= '0;
      last_index_q    <= '0;
      channels_q      <= '0;
      lane_sum_q      <= '0;
      lane_weighted_q <= '0;
      lane_count_q    <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (discard) begin
          last_valid_q[lane]    <= 1'b0;
          channels_q[lane]      <= '0;
          lane_sum_q[lane]      <= '0;
          lane_weighted_q[lane] <= '0;
          lane_count_q[lane]    <= '0;
        end else if (item_fire[lane]) begin
          last_valid_q[lane] <= lane_data[lane].kind != LaneEndFrame;
          last_ctx_q[lane]   <= lane_data[lane].ctx;
          last_chirp_q[lane] <= lane_data[lane].chirp;
          last_rx_q[lane]    <= lane_data[lane].rx;
          last_index_q[lane] <= lane_data[lane].index;
          if (lane_data[lane].kind != LaneSample || lane_data[lane].last) begin
            lane_sum_q[lane]      <= '0;
            lane_weighted_q[lane] <= '0;
            lane_count_q[lane]    <= '0;
          end else begin
            lane_sum_q[lane]      <= item_sum[lane];
            lane_weighted_q[lane] <= item_weighted[lane];
            lane_count_q[lane]    <= lane_count_q[lane] + 1'b1;
          end
          if (new_chirp[lane] || !last_valid_q[lane]) begin
            channels_q[lane] <= RxWidth'(lane_data[lane].kind == LaneSample && lane_data[lane].last);
          end else if (lane_data[lane].last) begin
            channels_q[lane] <= channels_q[lane] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // Read each sample of a chirp once, in order, within its frame
    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     !(item_fire[lane]) || (order_ok[lane]));

    // Read out only fragments the map records as received
    a_lane_received :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     !(item_fire[lane]) || (received_ok[lane]));

    // Deliver every channel with exactly the samples of its fragment
    a_lane_data :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     !(item_fire[lane]) || (data_ok[lane]));

    // Read out every channel of every received fragment before the next chirp
    a_lane_complete :
    assert property (@(posedge clk) disable iff (!rst_n || discard)
                     !(item_fire[lane]) || (complete_ok[lane]));
  end

endmodule
