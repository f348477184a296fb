// Weighted round robin in beats

module hr_mem_port_wrr
  import hr_pkg::*;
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

  // The balance stays below MaxBurstBeats times the sum of both weights
  localparam int unsigned BalanceWidth = WeightWidth + BeatsWidth;

  logic [ WeightWidth-1:0]                  first_weight;
  logic [ WeightWidth-1:0]                  second_weight;
  logic [             1:0][WeightWidth-1:0] weight_q;
  logic                                     weight_change;
  logic [BalanceWidth-1:0]                  threshold;
  logic [BalanceWidth-1:0]                  balance_q;
  logic [BalanceWidth-1:0]                  balance_d;
  logic [BalanceWidth-1:0]                  first_cost;
  logic [BalanceWidth-1:0]                  second_cost;
  logic                                     contend;
  logic                                     second_turn;

  // Treat a zero weight as one
  assign first_weight = weight[0] == '0 ? WeightWidth'(1) : weight[0];
  assign second_weight = weight[1] == '0 ? WeightWidth'(1) : weight[1];

  // Pick a class
  // The balance is the lead of class 0 in weighted beats. Class 1 waits until that lead covers a
  // burst of the longest length, so its grant never takes the balance below zero and the
  // comparison needs no product.
  assign contend = request[0] && request[1];
  assign threshold = BalanceWidth'(first_weight) * BalanceWidth'(MaxBurstBeats);
  assign second_turn = balance_q >= threshold;

  always_comb begin
    grant = 2'b00;
    if (enable) begin
      if (!contend) begin
        grant = request;
      end else if (second_turn) begin
        grant = 2'b10;
      end else begin
        grant = 2'b01;
      end
    end
  end

  // Charge the granted burst
  // A class 0 burst adds the class 1 weight per beat and a class 1 burst takes the class 0 weight
  // per beat. Both costs are formed while the grant settles. A class granted alone is not
  // charged, so a class running alone builds neither lead nor debt.
  assign first_cost = BalanceWidth'(second_weight) * (BalanceWidth'(beats_minus_one[0]) + 1'b1);
  assign second_cost = BalanceWidth'(first_weight) * (BalanceWidth'(beats_minus_one[1]) + 1'b1);
  assign balance_d = second_turn ? balance_q - second_cost : balance_q + first_cost;

  // Clear the balance when a weight changes
  // A lead built under the old weights could hold off class 0 for many bursts under new ones.
  assign weight_change = weight != weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q  <= '0;
      balance_q <= '0;
    end else begin
      weight_q <= weight;
      if (weight_change) begin
        balance_q <= '0;
      end else if (enable && contend) begin
        balance_q <= balance_d;
      end
    end
  end

endmodule
