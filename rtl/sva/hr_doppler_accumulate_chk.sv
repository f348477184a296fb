// Doppler accumulator read order checker

module hr_doppler_accumulate_chk #(
    parameter  int unsigned DOPPLER_LEN_MAX = 256,
    localparam int unsigned AddressWidth    = hr_doppler_pkg::PairWidth + $clog2(DOPPLER_LEN_MAX)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    enable,
    input logic                    read_s1,
    input logic [AddressWidth-1:0] address_s1,
    input logic                    valid_s2,
    input logic [AddressWidth-1:0] address_s2,
    input logic                    valid_s3,
    input logic [AddressWidth-1:0] address_s3,
    input logic                    valid_s4,
    input logic [AddressWidth-1:0] address_s4,
    input logic                    first_channel_s4,
    input logic                    flush_s4
);

  localparam int unsigned Cells = 8 * DOPPLER_LEN_MAX;

  logic [Cells-1:0] written_q;
  logic             pending;

  // Mark the odd-bin cells that a first channel has written since the last abort and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else if (enable && valid_s4) begin
      if (flush_s4) begin
        written_q[address_s4] <= 1'b0;
      end else if (first_channel_s4) begin
        written_q[address_s4] <= 1'b1;
      end
    end
  end

  // Spot a write of the read cell still in stages 2 to 4
  assign pending = (valid_s2 && address_s2 == address_s1) ||
      (valid_s3 && address_s3 == address_s1) || (valid_s4 && address_s4 == address_s1);

  // Read only written cells with no write of the same cell in flight
  // The M36 proof of the odd-bin write enable holds only for reads in this order.
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> written_q[address_s1] && !pending);

endmodule
