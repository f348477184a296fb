// Brent-Kung adder

module hr_prefix_adder #(
    parameter int unsigned WIDTH = 43
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned Spans = WIDTH > 1 ? $clog2(WIDTH) : 1;
  localparam int unsigned Stages = 2 * Spans - 1;

  // Name the span and the bits combined in each stage
  // The first Spans stages build the prefixes of the bits at powers of two, the rest fill in the
  // bits between them.
  function automatic int unsigned stage_span(input int unsigned stage);
    return stage < Spans ? 1 << stage : 1 << (Stages - 1 - stage);
  endfunction

  function automatic logic [WIDTH-1:0] stage_mask(input int unsigned stage);
    logic [WIDTH-1:0] mask;
    int unsigned span;
    span = stage_span(stage);
    for (int unsigned index = 0; index < WIDTH; index++) begin
      if (stage < Spans) begin
        mask[index] = (index + 1) % (2 * span) == 0;
      end else begin
        mask[index] = (index + 1) % (2 * span) == span && index >= 2 * span;
      end
    end
    return mask;
  endfunction

  logic [WIDTH-1:0] generate_bits [Stages+1];
  logic [WIDTH-1:0] propagate_bits[Stages+1];

  // Form the bit generate and propagate terms
  assign generate_bits[0]  = a & b;
  assign propagate_bits[0] = a ^ b;

  // Combine groups stage by stage
  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam int unsigned Span = stage_span(stage);
    localparam logic [WIDTH-1:0] Mask = stage_mask(stage);

    assign generate_bits[stage+1] = generate_bits[stage]
        | propagate_bits[stage] & (generate_bits[stage] << Span) & Mask;
    assign propagate_bits[stage+1] = propagate_bits[stage]
        & (propagate_bits[stage] << Span | ~Mask);
  end

  // Add the carry into each bit
  assign sum = propagate_bits[0] ^ {generate_bits[Stages][WIDTH-2:0], 1'b0};

endmodule
