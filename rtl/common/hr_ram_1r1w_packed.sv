// One-read one-write RAM wrapper, several entries per word

module hr_ram_1r1w_packed #(
    parameter int unsigned WIDTH         = 16,
    parameter int unsigned DEPTH         = 512,
    parameter int unsigned PACK          = 4,
    // Take the position in the word from the top address bits instead of the bottom ones
    parameter bit          HIGH_POSITION = 1'b0
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned AddressWidth = $clog2(DEPTH);
  localparam int unsigned SelectWidth = $clog2(PACK);
  localparam int unsigned Words = DEPTH / PACK;
  localparam int unsigned WordAddressWidth = $clog2(Words);

  logic [WordAddressWidth-1:0]            write_word;
  logic [WordAddressWidth-1:0]            read_word;
  logic [     SelectWidth-1:0]            write_select;
  logic [     SelectWidth-1:0]            read_select;
  logic [     SelectWidth-1:0]            read_select_q;
  logic [            PACK-1:0][WIDTH-1:0] write_mask;
  logic [            PACK-1:0][WIDTH-1:0] read_entries;

  // Split the entry address into word and position
  if (HIGH_POSITION) begin : g_high
    assign write_word = write_address[WordAddressWidth-1:0];
    assign read_word = read_address[WordAddressWidth-1:0];
    assign write_select = write_address[AddressWidth-1:WordAddressWidth];
    assign read_select = read_address[AddressWidth-1:WordAddressWidth];
  end else begin : g_low
    assign write_word = write_address[AddressWidth-1:SelectWidth];
    assign read_word = read_address[AddressWidth-1:SelectWidth];
    assign write_select = write_address[SelectWidth-1:0];
    assign read_select = read_address[SelectWidth-1:0];
  end

  // Write one entry under the mask
  always_comb begin
    write_mask = '0;
    write_mask[write_select] = '1;
  end

  hr_ram_1r1w_mask #(
      .WIDTH(PACK * WIDTH),
      .DEPTH(Words)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_word),
      .write_data   ({PACK{write_data}}),
      .write_mask   (write_mask),
      .read_enable  (read_enable),
      .read_address (read_word),
      .read_data    (read_entries)
  );

  // Pick the entry of the last read
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_select_q <= read_select;
    end
  end

  assign read_data = read_entries[read_select_q];

endmodule
