// FFT transform counter

module hr_fft_transform_count #(
    parameter int unsigned LOG2_MAX = 10,
    parameter int unsigned POINTER_WIDTH = 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     enable,
    input  logic [     LOG2_MAX-1:0] position_step,
    input  logic [     LOG2_MAX-1:0] position_last,
    input  logic                     out_valid,
    output logic [POINTER_WIDTH-1:0] transform
);

  logic [LOG2_MAX-1:0] position_q;
  logic [POINTER_WIDTH-1:0] transform_q;

  // Step through the outputs and move on after the last of each transform
  // The step changes only with the pipeline empty, when every position is back at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q  <= '0;
      transform_q <= '0;
    end else if (clear) begin
      position_q  <= '0;
      transform_q <= '0;
    end else if (enable && out_valid) begin
      position_q <= position_q + position_step;
      if (position_q == position_last) begin
        transform_q <= transform_q + 1'b1;
      end
    end
  end

  assign transform = transform_q;

endmodule
