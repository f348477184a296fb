// Packed RAM checker

module hr_ram_packed_chk #(
    parameter int unsigned WORD_ADDRESS_WIDTH = 7
) (
    input logic                          clk,
    input logic                          write_enable,
    input logic [WORD_ADDRESS_WIDTH-1:0] write_word,
    input logic                          read_enable,
    input logic [WORD_ADDRESS_WIDTH-1:0] read_word
);

  // Never read the word written in the same cycle
  // The register file returns undefined data then, while the behavioural model does not.
  property p_no_word_collision;
    @(posedge clk) write_enable && read_enable |-> write_word != read_word;
  endproperty
  a_no_word_collision :
  assert property (p_no_word_collision);

endmodule
