// Radix-2 SDF butterfly stage

module hr_fft_stage #(
    parameter int unsigned DELAY  = 1,
    parameter int unsigned LANES  = 1,
    parameter bit          ROTATE = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             enable,
    input  logic                             cfg_active,
    input  logic                             cfg_scale,
    input  logic                             cfg_rotate,
    input  logic                             in_valid,
    input  hr_pkg::cplx24_t [LANES-1:0]      in_data,
    output logic                             out_valid,
    output hr_pkg::cplx24_t [LANES-1:0]      out_data,
    output logic            [LANES-1:0][1:0] out_sat_count
);

  localparam int unsigned Width = hr_pkg::FftDataWidth;
  localparam int unsigned CountWidth = $clog2(2 * DELAY);
  localparam int unsigned PendingWidth = $clog2(DELAY + 1);
  localparam logic [PendingWidth-1:0] RotateLimit = PendingWidth'(DELAY / 2);
  localparam logic signed [Width-1:0] DataMax = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic signed [Width-1:0] DataMin = {1'b1, {(Width - 1) {1'b0}}};

  logic            [  CountWidth-1:0]      count_q;
  logic            [PendingWidth-1:0]      pending_q;
  logic                                    in_accept;
  logic                                    butterfly_phase;
  logic                                    butterfly_accept;
  logic                                    difference_pop;
  logic                                    rotate_now;
  logic                                    delay_head_valid;
  hr_pkg::cplx24_t [       LANES-1:0]      delay_head;
  hr_pkg::cplx24_t [       LANES-1:0]      delay_push_data;
  logic                                    out_valid_q;
  hr_pkg::cplx24_t [       LANES-1:0]      out_data_q;
  logic            [       LANES-1:0][1:0] out_sat_count_q;

  // Halve with ties to even when scaling, then clamp to the data width
  function automatic logic [Width:0] scale_saturate(input logic signed [Width:0] value,
                                                    input logic halve);
    logic signed [Width:0] halved;
    logic signed [Width:0] rounded;
    logic clamp;
    if (halve) begin
      halved  = value >>> 1;
      rounded = halved + (Width + 1)'(value[0] && value[1]);
    end else begin
      rounded = value;
    end
    clamp = (rounded[Width] != rounded[Width-1]);
    if (clamp) begin
      return {1'b1, rounded[Width] ? DataMin : DataMax};
    end
    return {1'b0, rounded[Width-1:0]};
  endfunction

  assign in_accept = in_valid && cfg_active;
  assign butterfly_phase = count_q[CountWidth-1];
  assign butterfly_accept = in_accept && butterfly_phase;

  // Send a difference out in every cycle that one is pending, with or without
  // input. The line is a FIFO rather than a fixed delay, so a stage flushes
  // itself when its input pauses and picks up the next block where it left off.
  assign difference_pop = !butterfly_phase && (pending_q != '0) && delay_head_valid;
  assign rotate_now = ROTATE && cfg_rotate && (pending_q <= RotateLimit);

  // Count inputs and pending differences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      pending_q <= '0;
    end else if (clear) begin
      count_q   <= '0;
      pending_q <= '0;
    end else if (enable) begin
      if (in_accept) begin
        count_q <= count_q + 1'b1;
      end
      if (butterfly_accept) begin
        pending_q <= pending_q + 1'b1;
      end else if (difference_pop) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  hr_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(LANES * 2 * Width)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .enable    (enable),
      .push      (in_accept),
      .push_data (delay_push_data),
      .pop       (butterfly_accept || difference_pop),
      .head_valid(delay_head_valid),
      .head_data (delay_head)
  );

  // Register the stage valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (enable) begin
      out_valid_q <= butterfly_accept || difference_pop;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hr_pkg::cplx24_t sum_value;
    hr_pkg::cplx24_t difference_value;
    hr_pkg::cplx24_t rotated_value;
    logic            sum_sat;
    logic            difference_sat;
    logic            rotate_sat;

    // Add and subtract with the delayed sample
    always_comb begin
      logic [Width:0] re_sum;
      logic [Width:0] im_sum;
      logic [Width:0] re_difference;
      logic [Width:0] im_difference;
      re_sum = scale_saturate((Width + 1)'(delay_head[lane].re) + (Width + 1)'(in_data[lane].re),
                              cfg_scale);
      im_sum = scale_saturate((Width + 1)'(delay_head[lane].im) + (Width + 1)'(in_data[lane].im),
                              cfg_scale);
      re_difference = scale_saturate((Width + 1)'(delay_head[lane].re) -
                                     (Width + 1)'(in_data[lane].re), cfg_scale);
      im_difference = scale_saturate((Width + 1)'(delay_head[lane].im) -
                                     (Width + 1)'(in_data[lane].im), cfg_scale);
      sum_value.re = re_sum[Width-1:0];
      sum_value.im = im_sum[Width-1:0];
      sum_sat = re_sum[Width] || im_sum[Width];
      difference_value.re = re_difference[Width-1:0];
      difference_value.im = im_difference[Width-1:0];
      difference_sat = re_difference[Width] || im_difference[Width];
    end

    // Rotate by -j on the way out
    // The rotation of a stage pair is applied here, to the last quarter of the
    // first stage output, because that stretch only ever leaves from the line.
    always_comb begin
      rotate_sat = (delay_head[lane].re == DataMin);
      rotated_value.re = delay_head[lane].im;
      rotated_value.im = rotate_sat ? DataMax : -delay_head[lane].re;
    end

    assign delay_push_data[lane] = butterfly_phase ? difference_value : in_data[lane];

    // Register the lane output
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_sat_count_q[lane] <= '0;
      end else if (clear) begin
        out_sat_count_q[lane] <= '0;
      end else if (enable) begin
        if (butterfly_accept) begin
          out_sat_count_q[lane] <= {sum_sat && difference_sat, sum_sat ^ difference_sat};
        end else begin
          out_sat_count_q[lane] <= {1'b0, difference_pop && rotate_now && rotate_sat};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        if (butterfly_accept) begin
          out_data_q[lane] <= sum_value;
        end else if (difference_pop) begin
          out_data_q[lane] <= rotate_now ? rotated_value : delay_head[lane];
        end
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_data = out_data_q;
  assign out_sat_count = out_sat_count_q;

endmodule
