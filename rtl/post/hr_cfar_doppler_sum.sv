// CFAR Doppler training sums

module hr_cfar_doppler_sum
  import hr_pkg::*;
  import hr_cfar_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          clear,
    input  logic    [2:0] cfg_train_doppler_log2,
    input  logic          sum_valid,
    input  logic          sum_load,
    input  logic          sum_subtract,
    input  logic          sum_emit,
    input  column_t       sum_data,
    output logic          ca_valid,
    output column_t       ca_data
);

  logic [SumWidth-1:0] sum_q   [GroupBins];
  logic [SumWidth-1:0] sum_base[GroupBins];
  logic [SumWidth-1:0] term    [GroupBins];
  logic                emit_q;

  // Add or remove one column of the window
  // The sums are modulo 2**SumWidth, so a removal that lands before its matching addition
  // still leaves the exact window sum once all four updates of a bin are in.
  for (genvar bin = 0; bin < GroupBins; bin++) begin : g_bin
    assign sum_base[bin] = sum_load ? '0 : sum_q[bin];
    assign term[bin] = sum_subtract ? SumWidth'(0) - SumWidth'(sum_data[bin]) :
        SumWidth'(sum_data[bin]);

    always_ff @(posedge clk) begin
      if (sum_valid) begin
        sum_q[bin] <= sum_base[bin] + term[bin];
      end
    end

    // Divide by the training cell count
    assign ca_data[bin] = Log2Width'(sum_q[bin] >> (3'd1 + cfg_train_doppler_log2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_q <= 1'b0;
    end else begin
      emit_q <= sum_valid && sum_emit && !clear;
    end
  end

  assign ca_valid = emit_q;

endmodule
