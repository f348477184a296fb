// Saturating statistics counters

module hr_regs_counters #(
    parameter int unsigned COUNTERS   = 29,
    parameter int unsigned STEP_WIDTH = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [COUNTERS-1:0][STEP_WIDTH-1:0] counter_step,
    output logic [COUNTERS-1:0][          31:0] counter_value
);

  localparam int unsigned CounterWidth = 32;

  logic [COUNTERS-1:0][  STEP_WIDTH-1:0] step_q;
  logic [COUNTERS-1:0][CounterWidth-1:0] value_q;

  // Register the steps so that the add starts at a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= counter_step;
    end
  end

  // Add each step and hold at the maximum
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [CounterWidth:0] sum;

    assign sum = {1'b0, value_q[index]} + (CounterWidth + 1)'(step_q[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        value_q[index] <= '0;
      end else if (step_q[index] != '0) begin
        value_q[index] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
      end
    end
  end

  assign counter_value = value_q;

endmodule
