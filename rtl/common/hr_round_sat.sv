// Convergent rounding with saturation

module hr_round_sat #(
    parameter int unsigned IN_WIDTH    = 24,
    parameter int unsigned OUT_WIDTH   = 16,
    parameter int unsigned SHIFT_WIDTH = 4
) (
    input  logic signed [   IN_WIDTH-1:0] value_in,
    input  logic        [SHIFT_WIDTH-1:0] shift,
    output logic signed [  OUT_WIDTH-1:0] value_out,
    output logic                          saturated
);

  localparam int unsigned ClampWidth = $clog2(IN_WIDTH + 1);

  logic        [ClampWidth-1:0] shift_clamped;
  logic        [  IN_WIDTH-1:0] below_mask;
  logic        [  IN_WIDTH-1:0] half_mask;
  logic        [  IN_WIDTH-1:0] sticky_mask;
  logic signed [  IN_WIDTH-1:0] quotient;
  logic                         half_bit;
  logic                         sticky_bit;
  logic                         round_up;
  logic signed [  IN_WIDTH-1:0] rounded;

  // Clamp the shift to the input width
  // Any larger shift rounds every input to zero, exactly as a shift by IN_WIDTH does.
  always_comb begin
    if (32'(shift) > IN_WIDTH) begin
      shift_clamped = ClampWidth'(IN_WIDTH);
    end else begin
      shift_clamped = ClampWidth'(shift);
    end
  end

  // Split off the discarded bits
  assign below_mask  = ~({IN_WIDTH{1'b1}} << shift_clamped);
  assign sticky_mask = below_mask >> 1;
  assign half_mask   = below_mask & ~sticky_mask;
  assign quotient    = value_in >>> shift_clamped;
  assign half_bit    = |(value_in & half_mask);
  assign sticky_bit  = |(value_in & sticky_mask);

  // Round half to even
  assign round_up    = half_bit && (sticky_bit || quotient[0]);
  assign rounded     = quotient + IN_WIDTH'(round_up);

  // Saturate to the output width
  if (OUT_WIDTH >= IN_WIDTH) begin : g_wide
    assign value_out = OUT_WIDTH'(rounded);
    assign saturated = 1'b0;
  end else begin : g_narrow
    logic overflow;

    assign overflow = rounded[IN_WIDTH-1:OUT_WIDTH-1] != {(IN_WIDTH - OUT_WIDTH + 1) {rounded[IN_WIDTH-1]}};

    always_comb begin
      if (!overflow) begin
        value_out = rounded[OUT_WIDTH-1:0];
      end else if (rounded[IN_WIDTH-1]) begin
        value_out = {1'b1, {(OUT_WIDTH - 1) {1'b0}}};
      end else begin
        value_out = {1'b0, {(OUT_WIDTH - 1) {1'b1}}};
      end
    end

    assign saturated = overflow;
  end

endmodule
