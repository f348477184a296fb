// ASAP7 macro stand-ins for simulation

// Single-port macro behaviour
// Read data is scrambled after a write or an idle cycle, so a wrapper that relied on the macro
// holding its output would fail.
module tb_macro_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    output logic [        WIDTH-1:0] rd_out,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic                     we_in,
    input  logic [        WIDTH-1:0] wd_in,
    input  logic                     clk,
    input  logic                     ce_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Fill a word with random bits
  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH+31:0] word;
    word = '0;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | (WIDTH + 32)'($urandom);
    end
    return word[WIDTH-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= scramble();
    end
  end

endmodule

// Register file macro behaviour
// Read data is scrambled after an idle read cycle and when the word read is written in the
// same cycle.
module tb_macro_rf #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    output logic [        WIDTH-1:0] rdata_out,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    input  logic                     ren_in,
    input  logic                     rclk,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic                     wen_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     wclk
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Fill a word with random bits
  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH+31:0] word;
    word = '0;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | (WIDTH + 32)'($urandom);
    end
    return word[WIDTH-1:0];
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= scramble();
    end
  end

endmodule

// Name each platform macro after its shape
`define TB_SP_MACRO(name, depth, width) \
module name ( \
    output logic [width-1:0] rd_out, \
    input logic [$clog2(depth)-1:0] addr_in, \
    input logic we_in, \
    input logic [width-1:0] wd_in, \
    input logic clk, \
    input logic ce_in \
); \
  tb_macro_sp #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .rd_out (rd_out), \
      .addr_in(addr_in), \
      .we_in  (we_in), \
      .wd_in  (wd_in), \
      .clk    (clk), \
      .ce_in  (ce_in) \
  ); \
endmodule

`define TB_RF_MACRO(name, depth, width) \
module name ( \
    output logic [width-1:0] rdata_out, \
    input logic [$clog2(depth)-1:0] raddr_in, \
    input logic ren_in, \
    input logic rclk, \
    input logic [width-1:0] wdata_in, \
    input logic [$clog2(depth)-1:0] waddr_in, \
    input logic wen_in, \
    input logic [width-1:0] wmask_in, \
    input logic wclk \
); \
  tb_macro_rf #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .rdata_out(rdata_out), \
      .raddr_in (raddr_in), \
      .ren_in   (ren_in), \
      .rclk     (rclk), \
      .wdata_in (wdata_in), \
      .waddr_in (waddr_in), \
      .wen_in   (wen_in), \
      .wmask_in (wmask_in), \
      .wclk     (wclk) \
  ); \
endmodule

`TB_SP_MACRO(fakeram7_256x256, 256, 256)
`TB_SP_MACRO(fakeram7_2048x39, 2048, 39)
`TB_SP_MACRO(fakeram7_64x256, 64, 256)
`TB_SP_MACRO(fakeram7_128x64, 128, 64)
`TB_SP_MACRO(fakeram7_256x32, 256, 32)
`TB_SP_MACRO(fakeram7_256x34, 256, 34)
`TB_SP_MACRO(fakeram7_64x21, 64, 21)
`TB_SP_MACRO(fakeram7_64x25, 64, 25)
`TB_SP_MACRO(fakeram7_64x28, 64, 28)
`TB_SP_MACRO(fakeram_256x128, 256, 128)
`TB_SP_MACRO(fakeram_256x64, 256, 64)
`TB_SP_MACRO(fakeram_32x46, 32, 46)
`TB_SP_MACRO(fakeram_512x8, 512, 8)
`TB_SP_MACRO(fakeram_64x20, 64, 20)
`TB_SP_MACRO(fakeram_64x22, 64, 22)

`TB_RF_MACRO(fakeregfile_128x64, 128, 64)
`TB_RF_MACRO(fakeregfile_64x64, 64, 64)
`TB_RF_MACRO(fakeregfile_32x46, 32, 46)

`undef TB_SP_MACRO
`undef TB_RF_MACRO
