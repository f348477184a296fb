// Rank select over a masked window

module hr_cfar_rank #(
    parameter int unsigned COUNT = 64,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned TAG_WIDTH = 8,
    localparam int unsigned RankWidth = $clog2(COUNT + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 in_valid,
    input  logic [    WIDTH-1:0] in_value [COUNT],
    input  logic [    COUNT-1:0] in_active,
    input  logic [RankWidth-1:0] in_rank,
    input  logic [TAG_WIDTH-1:0] in_tag,
    output logic                 out_valid,
    output logic [    WIDTH-1:0] out_value,
    output logic [TAG_WIDTH-1:0] out_tag
);

  // Count the set bits with a balanced adder tree
  function automatic logic [RankWidth-1:0] count_ones(input logic [COUNT-1:0] bits);
    logic [RankWidth-1:0] level[COUNT];
    int unsigned width;
    for (int index = 0; index < COUNT; index++) begin
      level[index] = RankWidth'(bits[index]);
    end
    width = COUNT;
    while (width > 1) begin
      for (int index = 0; index < COUNT / 2; index++) begin
        if (index < int'(width / 2)) begin
          level[index] = level[2*index] + level[2*index+1];
        end
      end
      if (width % 2 == 1) begin
        level[width/2] = level[width-1];
      end
      width = (width + 1) / 2;
    end
    return level[0];
  endfunction

  // Resolve one bit per stage, most significant first
  // Stage s keeps the candidates that still match the selected prefix and the rank among
  // them. A candidate needs only the bits below the one resolved, so each stage carries
  // one bit less of every value.
  for (genvar stage = 0; stage <= WIDTH; stage++) begin : g_stage
    localparam int unsigned Bits = WIDTH - stage;

    logic                 valid_q;
    logic [TAG_WIDTH-1:0] tag_q;

    if (stage == 0) begin : g_input
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= in_valid && !clear;
        end
      end

      always_ff @(posedge clk) begin
        if (in_valid) begin
          tag_q <= in_tag;
        end
      end
    end else begin : g_step
      logic [    COUNT-1:0] bit_set;
      logic [    COUNT-1:0] zeros;
      logic [RankWidth-1:0] zero_count;
      logic                 take_zero;
      logic [    stage-1:0] result_q;

      // Count the remaining candidates with a zero in this bit
      for (genvar index = 0; index < COUNT; index++) begin : g_bit
        assign bit_set[index] = g_stage[stage-1].g_carry.value_q[index][Bits];
      end

      assign zeros = g_stage[stage-1].g_carry.active_q & ~bit_set;
      assign zero_count = count_ones(zeros);
      assign take_zero = g_stage[stage-1].g_carry.rank_q <= zero_count;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= g_stage[stage-1].valid_q && !clear;
        end
      end

      always_ff @(posedge clk) begin
        if (g_stage[stage-1].valid_q) begin
          tag_q <= g_stage[stage-1].tag_q;
        end
      end

      // Append the resolved bit
      if (stage == 1) begin : g_first
        always_ff @(posedge clk) begin
          if (g_stage[stage-1].valid_q) begin
            result_q <= !take_zero;
          end
        end
      end else begin : g_next
        always_ff @(posedge clk) begin
          if (g_stage[stage-1].valid_q) begin
            result_q <= {g_stage[stage-1].g_step.result_q, !take_zero};
          end
        end
      end
    end

    // Carry the candidates and the unresolved bits
    if (Bits > 0) begin : g_carry
      logic [     Bits-1:0] value_q  [COUNT];
      logic [    COUNT-1:0] active_q;
      logic [RankWidth-1:0] rank_q;

      if (stage == 0) begin : g_load
        always_ff @(posedge clk) begin
          if (in_valid) begin
            value_q  <= in_value;
            active_q <= in_active;
            rank_q   <= in_rank;
          end
        end
      end else begin : g_keep
        always_ff @(posedge clk) begin
          if (g_stage[stage-1].valid_q) begin
            for (int index = 0; index < COUNT; index++) begin
              value_q[index] <= g_stage[stage-1].g_carry.value_q[index][Bits-1:0];
            end
            active_q <= g_stage[stage].g_step.take_zero ? g_stage[stage].g_step.zeros :
                g_stage[stage-1].g_carry.active_q & g_stage[stage].g_step.bit_set;
            rank_q <= g_stage[stage].g_step.take_zero ? g_stage[stage-1].g_carry.rank_q :
                g_stage[stage-1].g_carry.rank_q - g_stage[stage].g_step.zero_count;
          end
        end
      end
    end
  end

  assign out_valid = g_stage[WIDTH].valid_q;
  assign out_value = g_stage[WIDTH].g_step.result_q;
  assign out_tag   = g_stage[WIDTH].tag_q;

endmodule
