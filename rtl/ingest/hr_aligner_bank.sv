// Chirp aligner ring bank

module hr_aligner_bank
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned RANGE_LEN_MAX = hr_pkg::RangeLenMax,
    localparam int unsigned WordsPerRx    = RANGE_LEN_MAX / WordSamples,
    localparam int unsigned WordWidth     = $clog2(WordsPerRx),
    localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + WordWidth
) (
    input logic clk,

    // Writes of the bank's own port
    input logic                     port_bank_write,
    input logic [BankAddrWidth-1:0] port_bank_address,
    input logic [RingWordWidth-1:0] port_bank_data,

    // Reads of the lane, granted when no write is due
    input  logic                     lane_bank_read,
    input  logic [BankAddrWidth-1:0] lane_bank_address,
    output logic                     bank_lane_grant,
    output logic [RingWordWidth-1:0] bank_lane_data
);

  localparam int unsigned Depth = hr_pkg::RingSlots * hr_pkg::RxPerMmic * WordsPerRx;

  // Give the port every cycle it asks for
  // A port writes at most four words per eight beats, so the lane still gets half the cycles.
  assign bank_lane_grant = lane_bank_read && !port_bank_write;

  hr_ram_sp #(
      .WIDTH(RingWordWidth),
      .DEPTH(Depth)
  ) u_ram (
      .clk         (clk),
      .enable      (port_bank_write || lane_bank_read),
      .write_enable(port_bank_write),
      .address     (port_bank_write ? port_bank_address : lane_bank_address),
      .write_data  (port_bank_data),
      .read_data   (bank_lane_data)
  );

endmodule
