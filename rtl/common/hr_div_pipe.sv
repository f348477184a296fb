// Pipelined restoring divider

module hr_div_pipe #(
    parameter int unsigned DIVIDEND_WIDTH = 32,
    parameter int unsigned DIVISOR_WIDTH  = 16,
    parameter int unsigned QUOTIENT_WIDTH = 16,
    parameter int unsigned TAG_WIDTH      = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      enable,
    input  logic                      in_valid,
    input  logic [DIVIDEND_WIDTH-1:0] dividend,
    input  logic [ DIVISOR_WIDTH-1:0] divisor,
    input  logic [     TAG_WIDTH-1:0] in_tag,
    output logic                      out_valid,
    output logic [QUOTIENT_WIDTH-1:0] quotient,
    output logic [     TAG_WIDTH-1:0] out_tag
);

  localparam int unsigned Steps = QUOTIENT_WIDTH;
  localparam int unsigned RemainderWidth = DIVISOR_WIDTH + 1;
  localparam int unsigned ExtendedWidth = DIVIDEND_WIDTH + QUOTIENT_WIDTH;
  localparam int unsigned HeadWidth =
      DIVIDEND_WIDTH > DIVISOR_WIDTH ? DIVIDEND_WIDTH : DIVISOR_WIDTH;

  logic [ExtendedWidth-1:0] dividend_extended;
  logic [HeadWidth-1:0] dividend_head;
  logic [HeadWidth-1:0] divisor_extended;

  // Stage registers, index 0 is the operand stage
  // The work word starts as the low dividend bits and takes one quotient bit in at the bottom
  // as each dividend bit leaves at the top, so it holds the quotient after the last step.
  logic [Steps:0] valid_q;
  logic [Steps:0][TAG_WIDTH-1:0] tag_q;
  logic [Steps:0] overflow_q;
  logic [Steps-1:0][DIVISOR_WIDTH-1:0] divisor_q;
  logic [Steps-1:0][DIVISOR_WIDTH-1:0] remainder_q;
  logic [Steps:0][QUOTIENT_WIDTH-1:0] work_q;
  logic [Steps-1:1][DIVISOR_WIDTH-1:0] remainder_d;
  logic [Steps:1][QUOTIENT_WIDTH-1:0] work_d;

  // Detect overflow and division by zero
  // The quotient fits QUOTIENT_WIDTH bits exactly when dividend >> QUOTIENT_WIDTH is below the
  // divisor, and that head is then the first partial remainder.
  assign dividend_extended = ExtendedWidth'(dividend);
  assign dividend_head = HeadWidth'(dividend_extended[ExtendedWidth-1:QUOTIENT_WIDTH]);
  assign divisor_extended = HeadWidth'(divisor);

  // Trial-subtract one dividend bit per stage
  // The remainder stays below the divisor, so the top bit of the difference is the borrow.
  always_comb begin
    for (int stage = 1; stage <= Steps; stage++) begin
      logic [RemainderWidth-1:0] shifted;
      logic [RemainderWidth-1:0] difference;
      logic fits;

      shifted = {remainder_q[stage-1], work_q[stage-1][QUOTIENT_WIDTH-1]};
      difference = shifted - RemainderWidth'(divisor_q[stage-1]);
      fits = !difference[RemainderWidth-1];
      if (stage < Steps) begin
        remainder_d[stage] = fits ? difference[DIVISOR_WIDTH-1:0] : shifted[DIVISOR_WIDTH-1:0];
      end
      work_d[stage] = QUOTIENT_WIDTH'({work_q[stage-1], fits});
    end
  end

  // Advance valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Steps-1:0], in_valid};
    end
  end

  // Advance the datapath
  always_ff @(posedge clk) begin
    if (enable) begin
      tag_q <= {tag_q[Steps-1:0], in_tag};
      overflow_q <= {overflow_q[Steps-1:0], dividend_head >= divisor_extended};
      divisor_q <= {divisor_q[Steps-2:0], divisor};
      remainder_q <= {remainder_d, DIVISOR_WIDTH'(dividend_head)};
      work_q <= {work_d, dividend_extended[QUOTIENT_WIDTH-1:0]};
    end
  end

  assign out_valid = valid_q[Steps];
  assign out_tag   = tag_q[Steps];
  assign quotient  = overflow_q[Steps] ? '1 : work_q[Steps];

endmodule
