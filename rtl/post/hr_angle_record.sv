// Angle engine interpolation and records

module hr_angle_record
  import hr_pkg::*;
  import hr_angle_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic       [Log2LenWidth-1:0] cfg_log2_azimuth,
    input  logic                          item_valid,
    output logic                          item_ready,
    input  peak_item_t                    item,
    output logic                          record_valid,
    input  logic                          record_ready,
    output record_t                       record,
    output logic                          detection_done,
    output logic                          sat_event
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);
  localparam int unsigned NumWidth = PowerWidth + 1;
  localparam int unsigned TwiceWidth = PowerWidth + 2;
  localparam int unsigned BinFieldWidth = 16;
  localparam logic [QuotientWidth-1:0] FractionMax = QuotientWidth'(127);
  localparam int unsigned UnscaleWidth = PowerWidth + 1;

  // Fields that travel beside the division
  typedef struct packed {
    detection_t                detection;
    logic                      second;
    logic                      keep_second;
    logic                      last;
    logic [PowerWidth-1:0]     magnitude;
    logic [AzimuthWidth-1:0]   azimuth_index;
    logic [ElevationWidth-1:0] elevation_index;
    logic                      azimuth_negative;
    logic                      azimuth_flat;
    logic                      elevation_negative;
    logic                      elevation_flat;
  } pending_t;

  // Parabola terms of one peak
  typedef struct packed {
    logic signed [NumWidth-1:0]   num;
    logic signed [TwiceWidth-1:0] twice_centre_below;
    logic [PowerWidth-1:0]        above;
  } terms_t;

  logic                            awake_q;
  logic        [   CountWidth-1:0] in_flight_q;
  logic                            accept;
  logic                            valid_r1_q;
  peak_item_t                      item_r1_q;
  logic                            valid_r2_q;
  pending_t                        pending_r2_q;
  terms_t                          azimuth_r2_q;
  terms_t                          elevation_r2_q;
  logic                            valid_r3_q;
  logic                            valid_r4_q;
  pending_t                        pending_r3_q;
  logic        [DividendWidth-1:0] azimuth_dividend_r3_q;
  logic        [ DivisorWidth-1:0] azimuth_divisor_r3_q;
  logic        [DividendWidth-1:0] elevation_dividend_r3_q;
  logic        [ DivisorWidth-1:0] elevation_divisor_r3_q;
  logic                            divided_valid;
  pending_t                        divided;
  logic                            quotient_valid;
  logic                            quotient_elevation;
  logic        [QuotientWidth-1:0] divider_quotient;
  logic        [QuotientWidth-1:0] azimuth_quotient_q;
  record_t                         record_out;
  logic                            pop_last;

  // Magnitude with the block exponent undone
  logic signed [ExponentWidth-1:0] exponent_r2_q;
  logic        [   PowerWidth-1:0] magnitude_r2;
  logic                            magnitude_clamp_r2;
  logic                            sat_event_q;

  // The rounded power never exceeds its input, so the rounding cannot saturate and its top bit
  // stays clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            rounding_saturated;
  logic        [ UnscaleWidth-1:0] magnitude_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // The output FIFO always has room by the admission count, which the bound checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            push_ready;
  logic        [   CountWidth-1:0] out_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form num = Pp - Pm and 2 P0 - Pm
  function automatic terms_t parabola_terms(input peak_power_t power);
    terms_t terms;
    terms.num = NumWidth'(power.above) - NumWidth'(power.below);
    terms.twice_centre_below = {1'b0, power.centre, 1'b0} - TwiceWidth'(power.below);
    terms.above = power.above;
    return terms;
  endfunction

  // Take |num|
  function automatic logic [NumWidth-1:0] absolute(input logic signed [NumWidth-1:0] value);
    return value < 0 ? NumWidth'(-value) : NumWidth'(value);
  endfunction

  // Report a bin index signed, i - L for i >= L / 2
  function automatic logic [BinFieldWidth-1:0] signed_bin(
      input logic [AzimuthWidth-1:0] index, input logic [Log2LenWidth-1:0] log2_length);
    logic [BinFieldWidth-1:0] length;
    length = BinFieldWidth'(1) << log2_length;
    if ((BinFieldWidth'(index) & (length >> 1)) != '0) begin
      return BinFieldWidth'(index) - length;
    end
    return BinFieldWidth'(index);
  endfunction

  // Clamp the quotient to 127 and give it the sign of num
  function automatic logic [BinFieldWidth-1:0] fraction(input logic [QuotientWidth-1:0] quotient,
                                                        input logic negative, input logic flat);
    logic [BinFieldWidth-1:0] magnitude;
    magnitude = flat ? '0 : BinFieldWidth'(quotient > FractionMax ? FractionMax : quotient);
    return negative ? -magnitude : magnitude;
  endfunction

  // Admit an item only with room for its record, and never two in a row
  // Nothing downstream of the admission stalls, so the divider runs freely. Each item takes it for
  // two cycles, the azimuth fraction first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else if (clear) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign item_ready = awake_q && in_flight_q < CountWidth'(OutDepth) && !valid_r1_q;
  assign accept = item_valid && item_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      valid_r1_q  <= 1'b0;
      valid_r2_q  <= 1'b0;
      valid_r3_q  <= 1'b0;
      valid_r4_q  <= 1'b0;
    end else if (clear) begin
      in_flight_q <= '0;
      valid_r1_q  <= 1'b0;
      valid_r2_q  <= 1'b0;
      valid_r3_q  <= 1'b0;
      valid_r4_q  <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + CountWidth'(accept) - CountWidth'(record_valid && record_ready);
      valid_r1_q  <= accept;
      valid_r2_q  <= valid_r1_q;
      valid_r3_q  <= valid_r2_q;
      valid_r4_q  <= valid_r3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      item_r1_q <= item;
    end
    if (valid_r1_q) begin
      pending_r2_q                 <= '0;
      pending_r2_q.detection       <= item_r1_q.detection.detection;
      exponent_r2_q                <= item_r1_q.detection.exponent;
      pending_r2_q.second          <= item_r1_q.second;
      pending_r2_q.keep_second     <= item_r1_q.keep_second;
      pending_r2_q.last            <= item_r1_q.last;
      pending_r2_q.magnitude       <= item_r1_q.azimuth_power.centre;
      pending_r2_q.azimuth_index   <= item_r1_q.azimuth_index;
      pending_r2_q.elevation_index <= item_r1_q.elevation_index;
      azimuth_r2_q                 <= parabola_terms(item_r1_q.azimuth_power);
      elevation_r2_q               <= parabola_terms(item_r1_q.elevation_power);
    end
  end

  // Undo the block exponent on the power field
  // A power of the scaled detection is 4**s times that of the gathered values, so it is rounded
  // by 2 s bits, or multiplied by 4 and clamped for the one right shift. The rounding is signed,
  // so it keeps the sign bit on its output too, or a power of 2**31 or more at s = 0 would clamp.
  hr_round_sat #(
      .IN_WIDTH   (UnscaleWidth),
      .OUT_WIDTH  (UnscaleWidth),
      .SHIFT_WIDTH(ExponentWidth)
  ) u_unscale (
      .value_in ({1'b0, pending_r2_q.magnitude}),
      .shift    ({exponent_r2_q[ExponentWidth-2:0], 1'b0}),
      .value_out(magnitude_rounded),
      .saturated(rounding_saturated)
  );

  assign magnitude_clamp_r2 = exponent_r2_q < 0 &&
      pending_r2_q.magnitude[PowerWidth-1:PowerWidth-2] != '0;

  always_comb begin
    if (exponent_r2_q >= 0) begin
      magnitude_r2 = magnitude_rounded[PowerWidth-1:0];
    end else if (magnitude_clamp_r2) begin
      magnitude_r2 = '1;
    end else begin
      magnitude_r2 = {pending_r2_q.magnitude[PowerWidth-3:0], 2'b00};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event_q <= 1'b0;
    end else if (clear) begin
      sat_event_q <= 1'b0;
    end else begin
      sat_event_q <= valid_r2_q && magnitude_clamp_r2;
    end
  end

  assign sat_event = sat_event_q;

  // Form 256 |num| and den = 2 (2 P0 - Pm - Pp)
  // A peak is never below its neighbours, so den is never negative.
  always_ff @(posedge clk) begin
    if (valid_r2_q) begin
      logic signed [TwiceWidth-1:0] azimuth_half_den;
      logic signed [TwiceWidth-1:0] elevation_half_den;
      azimuth_half_den   = azimuth_r2_q.twice_centre_below - TwiceWidth'(azimuth_r2_q.above);
      elevation_half_den = elevation_r2_q.twice_centre_below - TwiceWidth'(elevation_r2_q.above);
      azimuth_dividend_r3_q <= DividendWidth'(absolute(azimuth_r2_q.num)) << 8;
      elevation_dividend_r3_q <= DividendWidth'(absolute(elevation_r2_q.num)) << 8;
      azimuth_divisor_r3_q <= DivisorWidth'({azimuth_half_den, 1'b0});
      elevation_divisor_r3_q <= DivisorWidth'({elevation_half_den, 1'b0});
      pending_r3_q <= pending_r2_q;
      pending_r3_q.magnitude <= magnitude_r2;
      pending_r3_q.azimuth_negative <= azimuth_r2_q.num < 0;
      pending_r3_q.azimuth_flat <= azimuth_half_den == '0;
      pending_r3_q.elevation_negative <= elevation_r2_q.num < 0;
      pending_r3_q.elevation_flat <= elevation_half_den == '0;
    end
  end

  // Divide the azimuth fraction, then the elevation fraction
  // The operands of stage r3 hold for two cycles, because items are admitted two cycles apart.
  hr_div_pipe #(
      .DIVIDEND_WIDTH(DividendWidth),
      .DIVISOR_WIDTH (DivisorWidth),
      .QUOTIENT_WIDTH(QuotientWidth),
      .TAG_WIDTH     ($bits(pending_t) + 1)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .enable   (1'b1),
      .in_valid (valid_r3_q || valid_r4_q),
      .dividend (valid_r4_q ? elevation_dividend_r3_q : azimuth_dividend_r3_q),
      .divisor  (valid_r4_q ? elevation_divisor_r3_q : azimuth_divisor_r3_q),
      .in_tag   ({valid_r4_q, pending_r3_q}),
      .out_valid(quotient_valid),
      .quotient (divider_quotient),
      .out_tag  ({quotient_elevation, divided})
  );

  always_ff @(posedge clk) begin
    if (quotient_valid && !quotient_elevation) begin
      azimuth_quotient_q <= divider_quotient;
    end
  end

  assign divided_valid = quotient_valid && quotient_elevation;

  // Assemble the record
  always_comb begin
    record_out.range_bin = 16'(divided.detection.range_bin);
    record_out.doppler_bin = 16'(divided.detection.doppler_bin);
    record_out.azimuth = (signed_bin(divided.azimuth_index, cfg_log2_azimuth) << 8) +
        fraction(azimuth_quotient_q, divided.azimuth_negative, divided.azimuth_flat);
    record_out.elevation =
        (signed_bin(AzimuthWidth'(divided.elevation_index), Log2LenWidth'(ElevationLog2)) << 8) +
        fraction(divider_quotient, divided.elevation_negative, divided.elevation_flat);
    record_out.snr = divided.detection.snr;
    record_out.flags = {14'h0000, divided.keep_second, divided.second};
    record_out.magnitude = divided.magnitude;
  end

  hr_fifo #(
      .WIDTH($bits(record_t) + 1),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(divided_valid),
      .push_ready(push_ready),
      .push_data ({record_out, divided.last}),
      .pop_valid (record_valid),
      .pop_ready (record_ready),
      .pop_data  ({record, pop_last}),
      .fill_count(out_fill)
  );

  assign detection_done = record_valid && record_ready && pop_last;

endmodule
