// CFAR log2 map banks

module hr_cfar_map
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned MAP_CELLS_MAX = 65536,
    localparam int unsigned BankDepth = MAP_CELLS_MAX / GroupBins,
    localparam int unsigned BankAddrWidth = $clog2(BankDepth)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic    [ Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic                        map_wr_valid,
    input  map_wr_t                     map_wr,
    output logic                        write_busy,
    input  logic                        read_enable,
    input  logic    [BankAddrWidth-1:0] read_address,
    output column_t                     read_data
);

  localparam int unsigned ShiftWidth = $clog2(MapAddrWidth);

  logic                        write_valid_s1_q;
  map_wr_t                     write_s1_q;
  logic                        write_valid_s2_q;
  logic    [    CellWidth-1:0] write_bank_s2_q;
  logic    [BankAddrWidth-1:0] write_address_s2_q;
  logic    [    Log2Width-1:0] write_value_s2_q;
  logic    [ MapAddrWidth-1:0] row;
  logic    [ MapAddrWidth-1:0] doppler_mask;
  logic    [BankAddrWidth-1:0] bank_address;
  logic    [   ShiftWidth-1:0] row_shift;

  // Register the incoming write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1_q <= 1'b0;
      write_valid_s2_q <= 1'b0;
    end else begin
      write_valid_s1_q <= map_wr_valid;
      write_valid_s2_q <= write_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (map_wr_valid) begin
      write_s1_q <= map_wr;
    end
  end

  // Split the cell address into bank and bank address
  // Bank b of group g holds bin 16 g + b at every Doppler bin, so a read of one bank address
  // returns a whole group column.
  assign row_shift = ShiftWidth'(cfg_log2_doppler);
  assign row = write_s1_q.address >> row_shift;
  assign doppler_mask = ~(MapAddrWidth'('1) << row_shift);
  assign bank_address = BankAddrWidth'(((row >> CellWidth) << row_shift) |
                                      (write_s1_q.address & doppler_mask));

  always_ff @(posedge clk) begin
    if (write_valid_s1_q) begin
      write_bank_s2_q    <= row[CellWidth-1:0];
      write_address_s2_q <= bank_address;
      write_value_s2_q   <= write_s1_q.value;
    end
  end

  assign write_busy = write_valid_s2_q;

  // Give the write priority over the column read
  for (genvar bank = 0; bank < GroupBins; bank++) begin : g_bank
    logic bank_write;

    assign bank_write = write_valid_s2_q && write_bank_s2_q == CellWidth'(bank);

    hr_ram_sp #(
        .WIDTH(Log2Width),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk         (clk),
        .enable      (bank_write || read_enable),
        .write_enable(bank_write),
        .address     (bank_write ? write_address_s2_q : read_address),
        .write_data  (write_value_s2_q),
        .read_data   (read_data[bank])
    );
  end

endmodule
