// Angle engine grid mapper

module hr_angle_grid
  import hr_pkg::*;
  import hr_angle_pkg::*;
#(
    parameter  int unsigned AZIMUTH_LEN_MAX = 128,
    localparam int unsigned Log2AzimuthMax  = $clog2(AZIMUTH_LEN_MAX),
    localparam int unsigned GridAddrWidth   = Log2AzimuthMax + 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   claim_valid,
    input  logic                                   claim_buffer,
    input  scaled_detection_t                      claim_detection,
    input  logic                                   acc_valid,
    input  logic                                   acc_buffer,
    input  logic                                   acc_enable,
    input  logic              [ElevationWidth-1:0] acc_row,
    input  logic              [Log2AzimuthMax-1:0] acc_column,
    input  iq16_t                                  acc_value,
    input  logic                                   acc_last,
    input  logic                                   feed_read_enable,
    input  logic                                   feed_read_buffer,
    input  logic              [ GridAddrWidth-1:0] feed_read_address,
    input  logic                                   feed_read_last,
    output iq16_t                                  feed_read_data   [GridLanes],
    output logic              [               1:0] grid_free,
    output logic              [               1:0] grid_full,
    output scaled_detection_t                      grid_detection   [        2],
    output logic              [               1:0] grid_halves      [        2],
    output logic                                   sat_event
);

  localparam int unsigned GridDepth = 2 * AZIMUTH_LEN_MAX;
  localparam int unsigned Buffers = 2;
  localparam int unsigned KeyWidth = 1 + ElevationWidth + Log2AzimuthMax;
  localparam logic signed [SampleWidth:0] SampleMax = {2'b00, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth:0] SampleMin = {2'b11, {(SampleWidth - 1) {1'b0}}};

  // Buffer state
  logic              [              1:0] free_q;
  logic              [              1:0] full_q;
  scaled_detection_t                     detection_q     [Buffers];
  logic              [              1:0] halves_q        [Buffers];
  logic                                  sweep_active_q;
  logic              [GridAddrWidth-1:0] sweep_address_q;

  // Accumulation, read stage
  logic              [     KeyWidth-1:0] key_r;
  logic                                  collide_r;
  logic                                  read_r;

  // Accumulation, data stage
  logic                                  write_d_q;
  logic                                  last_d_q;
  logic              [     KeyWidth-1:0] key_d_q;
  iq16_t                                 value_d_q;
  logic              [    LaneWidth-1:0] lane_d;

  // Accumulation, write stage and the two writes before it
  logic                                  write_w_q;
  logic                                  last_w_q;
  logic              [     KeyWidth-1:0] key_w_q;
  iq16_t                                 value_w_q;
  iq16_t                                 stored_w_q;
  iq16_t                                 base_w;
  iq16_t                                 sum_w;
  logic                                  sum_sat_re;
  logic                                  sum_sat_im;
  logic                                  sat_event_q;
  logic              [    LaneWidth-1:0] lane_w;
  logic                                  write_w1_q;
  logic              [     KeyWidth-1:0] key_w1_q;
  iq16_t                                 sum_w1_q;
  logic                                  write_w2_q;
  logic              [     KeyWidth-1:0] key_w2_q;
  iq16_t                                 sum_w2_q;

  // Clearing behind the feed
  logic                                  clear_q;
  logic                                  clear_buffer_q;
  logic                                  clear_last_q;
  logic              [GridAddrWidth-1:0] clear_address_q;
  logic                                  feed_buffer_q;

  iq16_t                                 read_data       [Buffers] [GridLanes];

  // Add with saturation per part, flagging a clamp in the top bit
  function automatic logic [SampleWidth:0] add_saturate(input logic signed [SampleWidth-1:0] a,
                                                        input logic signed [SampleWidth-1:0] b);
    logic signed [SampleWidth:0] sum;
    sum = (SampleWidth + 1)'(a) + (SampleWidth + 1)'(b);
    if (sum > SampleMax) begin
      return {1'b1, SampleMax[SampleWidth-1:0]};
    end
    if (sum < SampleMin) begin
      return {1'b1, SampleMin[SampleWidth-1:0]};
    end
    return {1'b0, sum[SampleWidth-1:0]};
  endfunction

  // Track claims, fills and clears of both buffers
  // Grid RAM contents are undefined after reset, so both buffers are swept to zero first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q          <= '0;
      full_q          <= '0;
      sweep_active_q  <= 1'b1;
      sweep_address_q <= '0;
    end else if (clear) begin
      free_q          <= '0;
      full_q          <= '0;
      sweep_active_q  <= 1'b1;
      sweep_address_q <= '0;
    end else begin
      if (sweep_active_q) begin
        sweep_address_q <= sweep_address_q + 1'b1;
        if (sweep_address_q == GridAddrWidth'(GridDepth - 1)) begin
          sweep_active_q <= 1'b0;
          free_q         <= '1;
        end
      end
      if (claim_valid) begin
        free_q[claim_buffer] <= 1'b0;
      end
      if (last_w_q) begin
        full_q[key_w_q[KeyWidth-1]] <= 1'b1;
      end
      if (clear_q && clear_last_q) begin
        full_q[clear_buffer_q] <= 1'b0;
        free_q[clear_buffer_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid) begin
      detection_q[claim_buffer] <= claim_detection;
    end
  end

  // Mark each half of the grid that an enabled channel reaches
  // Lane l holds row l in the first half and row l + 8 in the second. A half that no channel
  // reaches stays zero, so the feed can leave it out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halves_q <= '{default: '0};
    end else if (clear) begin
      halves_q <= '{default: '0};
    end else begin
      if (claim_valid) begin
        halves_q[claim_buffer] <= '0;
      end
      if (acc_valid && acc_enable) begin
        halves_q[acc_buffer][acc_row[ElevationWidth-1]] <= 1'b1;
      end
    end
  end

  assign grid_free = free_q;
  assign grid_full = full_q;
  assign grid_detection = detection_q;
  assign grid_halves = halves_q;

  // Read the grid point unless the write stage is storing it in this cycle
  // The write stage value reaches this channel by forwarding instead, which also keeps the RAM
  // from reading and writing one word in one cycle.
  assign key_r = {acc_buffer, acc_row, acc_column};
  assign collide_r = write_w_q && key_w_q == key_r;
  assign read_r = acc_valid && acc_enable && !collide_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_d_q  <= 1'b0;
      last_d_q   <= 1'b0;
      write_w_q  <= 1'b0;
      last_w_q   <= 1'b0;
      write_w1_q <= 1'b0;
      write_w2_q <= 1'b0;
    end else if (clear) begin
      write_d_q  <= 1'b0;
      last_d_q   <= 1'b0;
      write_w_q  <= 1'b0;
      last_w_q   <= 1'b0;
      write_w1_q <= 1'b0;
      write_w2_q <= 1'b0;
    end else begin
      write_d_q  <= acc_valid && acc_enable;
      last_d_q   <= acc_valid && acc_last;
      write_w_q  <= write_d_q;
      last_w_q   <= last_d_q;
      write_w1_q <= write_w_q;
      write_w2_q <= write_w1_q;
    end
  end

  always_ff @(posedge clk) begin
    key_d_q <= key_r;
    value_d_q <= acc_value;
    key_w_q <= key_d_q;
    value_w_q <= value_d_q;
    stored_w_q <= read_data[key_d_q[KeyWidth-1]][lane_d];
    key_w1_q <= key_w_q;
    sum_w1_q <= sum_w;
    key_w2_q <= key_w1_q;
    sum_w2_q <= sum_w1_q;
  end

  assign lane_d = key_d_q[Log2AzimuthMax+:LaneWidth];
  assign lane_w = key_w_q[Log2AzimuthMax+:LaneWidth];

  // Take the newest value of the grid point and add the channel
  always_comb begin
    if (write_w1_q && key_w1_q == key_w_q) begin
      base_w = sum_w1_q;
    end else if (write_w2_q && key_w2_q == key_w_q) begin
      base_w = sum_w2_q;
    end else begin
      base_w = stored_w_q;
    end
    {sum_sat_re, sum_w.i} = add_saturate(base_w.i, value_w_q.i);
    {sum_sat_im, sum_w.q} = add_saturate(base_w.q, value_w_q.q);
  end

  // Flag each clamped addition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event_q <= 1'b0;
    end else if (clear) begin
      sat_event_q <= 1'b0;
    end else begin
      sat_event_q <= write_w_q && (sum_sat_re || sum_sat_im);
    end
  end

  assign sat_event = sat_event_q;

  // Clear each word one cycle after the feed has read it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else if (clear) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= feed_read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_read_enable) begin
      clear_buffer_q  <= feed_read_buffer;
      clear_last_q    <= feed_read_last;
      clear_address_q <= feed_read_address;
      feed_buffer_q   <= feed_read_buffer;
    end
  end

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    for (genvar lane = 0; lane < GridLanes; lane++) begin : g_lane
      logic                      acc_read;
      logic                      acc_write;
      logic                      clear_write;
      logic                      write_enable;
      logic  [GridAddrWidth-1:0] write_address;
      logic  [GridAddrWidth-1:0] read_address;
      iq16_t                     write_data;

      assign acc_read = read_r && acc_buffer == 1'(buffer) &&
          acc_row[LaneWidth-1:0] == LaneWidth'(lane);
      assign acc_write = write_w_q && key_w_q[KeyWidth-1] == 1'(buffer) &&
          lane_w == LaneWidth'(lane);
      assign clear_write = clear_q && clear_buffer_q == 1'(buffer);
      assign write_enable = acc_write || clear_write || sweep_active_q;
      assign write_data = acc_write ? sum_w : '0;

      always_comb begin
        if (acc_write) begin
          write_address = {key_w_q[Log2AzimuthMax+ElevationWidth-1], key_w_q[Log2AzimuthMax-1:0]};
        end else if (clear_write) begin
          write_address = clear_address_q;
        end else begin
          write_address = sweep_address_q;
        end
        if (acc_read) begin
          read_address = {acc_row[ElevationWidth-1], acc_column};
        end else begin
          read_address = feed_read_address;
        end
      end

      hr_ram_1r1w #(
          .WIDTH($bits(iq16_t)),
          .DEPTH(GridDepth)
      ) u_ram (
          .clk          (clk),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data),
          .read_enable  (acc_read || (feed_read_enable && feed_read_buffer == 1'(buffer))),
          .read_address (read_address),
          .read_data    (read_data[buffer][lane])
      );
    end
  end

  for (genvar lane = 0; lane < GridLanes; lane++) begin : g_feed
    assign feed_read_data[lane] = read_data[feed_buffer_q][lane];
  end

endmodule
