// Two-entry skid buffer

module hr_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             in_fire;
  logic             out_free;
  logic             out_valid_q;
  logic             out_valid_d;
  logic             out_load;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic             skid_load;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;

  assign in_fire  = in_valid && in_ready_q;
  assign out_free = !out_valid_q || out_ready;

  // Steer the next beat into the output or the skid register
  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    out_load     = 1'b0;
    skid_load    = 1'b0;
    if (out_free) begin
      out_valid_d  = skid_valid_q || in_fire;
      skid_valid_d = 1'b0;
      out_load     = skid_valid_q || in_fire;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
      skid_load    = 1'b1;
    end
  end

  // Hold control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else if (clear) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  // Load data registers
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
