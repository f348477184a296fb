// RAM wrapper testbench top

module tb_ram (
    input  logic                                clk,
    input  logic [      tb_ram_pkg::Shapes-1:0] sp_enable,
    input  logic [      tb_ram_pkg::Shapes-1:0] sp_write_enable,
    input  logic [tb_ram_pkg::AddressWidth-1:0] sp_address      [tb_ram_pkg::Shapes],
    input  logic [    tb_ram_pkg::MaxWidth-1:0] sp_write_data   [tb_ram_pkg::Shapes],
    output logic [    tb_ram_pkg::MaxWidth-1:0] sp_read_data    [tb_ram_pkg::Shapes],
    input  logic [      tb_ram_pkg::Shapes-1:0] rf_write_enable,
    input  logic [tb_ram_pkg::AddressWidth-1:0] rf_write_address[tb_ram_pkg::Shapes],
    input  logic [    tb_ram_pkg::MaxWidth-1:0] rf_write_data   [tb_ram_pkg::Shapes],
    input  logic [      tb_ram_pkg::Shapes-1:0] rf_read_enable,
    input  logic [tb_ram_pkg::AddressWidth-1:0] rf_read_address [tb_ram_pkg::Shapes],
    output logic [    tb_ram_pkg::MaxWidth-1:0] rf_read_data    [tb_ram_pkg::Shapes],
    output logic [                        31:0] shape_width     [tb_ram_pkg::Shapes],
    output logic [                        31:0] shape_depth     [tb_ram_pkg::Shapes]
);

  import tb_ram_pkg::*;

  for (genvar shape = 0; shape < Shapes; shape++) begin : g_shape
    localparam int unsigned Width = ShapeWidth[shape];
    localparam int unsigned Depth = ShapeDepth[shape];

    logic [Width-1:0] sp_read_word;
    logic [Width-1:0] rf_read_word;

    assign shape_width[shape] = Width;
    assign shape_depth[shape] = Depth;

    hr_ram_sp #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_sp (
        .clk         (clk),
        .enable      (sp_enable[shape]),
        .write_enable(sp_write_enable[shape]),
        .address     (sp_address[shape][$clog2(Depth)-1:0]),
        .write_data  (sp_write_data[shape][Width-1:0]),
        .read_data   (sp_read_word)
    );

    hr_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_rf (
        .clk          (clk),
        .write_enable (rf_write_enable[shape]),
        .write_address(rf_write_address[shape][$clog2(Depth)-1:0]),
        .write_data   (rf_write_data[shape][Width-1:0]),
        .read_enable  (rf_read_enable[shape]),
        .read_address (rf_read_address[shape][$clog2(Depth)-1:0]),
        .read_data    (rf_read_word)
    );

    assign sp_read_data[shape] = MaxWidth'(sp_read_word);
    assign rf_read_data[shape] = MaxWidth'(rf_read_word);
  end

endmodule
