// Weighted round robin in beats

module hr_mem_port_wrr
  import hr_mem_port_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  logic [1:0]                     request,
    input  logic [1:0][BeatIndexWidth-1:0] beats_minus_one,
    input  logic [1:0][   WeightWidth-1:0] weight,
    output logic [1:0]                     grant
);

  // Class 0 credit reaches down to one burst of debt and class 1 credit up to a burst plus a weight
  localparam int unsigned CreditWidth = WeightWidth + 2;

  logic        [WeightWidth-1:0] first_weight;
  logic        [WeightWidth-1:0] second_weight;
  logic signed [CreditWidth-1:0] first_credit_q;
  logic signed [CreditWidth-1:0] first_plus;
  logic signed [CreditWidth-1:0] first_cost;
  logic signed [CreditWidth-1:0] first_credit_d;
  logic signed [CreditWidth-1:0] first_spent;
  logic signed [CreditWidth-1:0] first_spent_plus;
  logic        [CreditWidth-1:0] second_credit_q;
  logic        [CreditWidth-1:0] second_plus;
  logic        [CreditWidth-1:0] second_credit_d;
  logic        [CreditWidth-1:0] second_spent;
  logic        [CreditWidth-1:0] second_spent_plus;
  logic        [CreditWidth-1:0] second_length;
  logic                          contend;
  logic                          first_can;
  logic                          first_can_plus;
  logic                          second_can;
  logic                          second_can_plus;
  logic                          refill;
  logic                          first_ok;
  logic                          second_ok;

  // Treat a zero weight as one beat so that a refill always makes progress
  assign first_weight = weight[0] == '0 ? WeightWidth'(1) : weight[0];
  assign second_weight = weight[1] == '0 ? WeightWidth'(1) : weight[1];

  // Prepare the refilled credits from flops
  assign first_plus = first_credit_q + $signed(
      {{(CreditWidth - WeightWidth) {1'b0}}, first_weight}
  );
  assign second_plus = second_credit_q + CreditWidth'(second_weight);
  assign second_length = CreditWidth'(beats_minus_one[1]);

  // Refill both classes once neither can send
  // Class 0 sends while its credit is positive and carries any overshoot as debt. Class 1 sends
  // only a burst that fits its credit, so it never runs ahead of its weight. Every comparison is
  // made with and without the refill at once to keep the grant path short.
  assign contend = request[0] && request[1];
  assign first_can = first_credit_q > 0;
  assign first_can_plus = first_plus > 0;
  assign second_can = second_credit_q > second_length;
  assign second_can_plus = second_plus > second_length;
  assign refill = contend && !first_can && !second_can;
  assign first_ok = refill ? first_can_plus : first_can;
  assign second_ok = refill ? second_can_plus : second_can;

  // Pick a class
  always_comb begin
    grant = 2'b00;
    if (enable) begin
      if (!contend) begin
        grant = request;
      end else if (first_ok) begin
        grant = 2'b01;
      end else if (second_ok) begin
        grant = 2'b10;
      end
    end
  end

  // Charge the granted burst
  // A burst of n beats costs n, added here as the complement of n - 1. Credits move only while
  // both classes contend, so a class running alone builds neither credit nor debt.
  assign first_cost = $signed(~{{(CreditWidth - BeatIndexWidth) {1'b0}}, beats_minus_one[0]});

  assign first_spent = first_credit_q + first_cost;
  assign first_spent_plus = first_plus + first_cost;
  assign second_spent = second_credit_q + ~second_length;
  assign second_spent_plus = second_plus + ~second_length;

  always_comb begin
    if (grant[0]) begin
      first_credit_d = refill ? first_spent_plus : first_spent;
    end else begin
      first_credit_d = refill ? first_plus : first_credit_q;
    end
    if (grant[1]) begin
      second_credit_d = refill ? second_spent_plus : second_spent;
    end else begin
      second_credit_d = refill ? second_plus : second_credit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_credit_q  <= '0;
      second_credit_q <= '0;
    end else if (enable && contend) begin
      first_credit_q  <= first_credit_d;
      second_credit_q <= second_credit_d;
    end
  end

endmodule
