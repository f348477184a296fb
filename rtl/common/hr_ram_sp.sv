// Single-port RAM wrapper

module hr_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

`ifdef HR_ASAP7_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = WIDTH * DEPTH > FlopLimitBits;

  localparam int unsigned Macros = 15;

  // Macro depth, width and footprint in um^2, in the order of the instance table below
  // The footprint includes the 2 um placement halo on every side, which favours fewer, larger
  // macros.
  localparam int unsigned MacroDepths[Macros] = '{
      256,
      2048,
      64,
      128,
      256,
      256,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned MacroWidths[Macros] = '{
      256,
      39,
      256,
      64,
      32,
      34,
      21,
      25,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };
  localparam int unsigned MacroAreas[Macros] = '{
      3278,
      4151,
      1892,
      530,
      569,
      595,
      145,
      171,
      186,
      1823,
      953,
      153,
      376,
      142,
      150
  };

  // Pick the tiling with the smallest footprint, then the fewest tiles
  function automatic int unsigned select_macro();
    int unsigned best = 0;
    int unsigned best_tiles = 0;
    int unsigned best_cost = 0;
    for (int unsigned index = 0; index < Macros; index++) begin
      int unsigned tiles;
      int unsigned cost;
      tiles = ((DEPTH + MacroDepths[index] - 1) / MacroDepths[index]) *
          ((WIDTH + MacroWidths[index] - 1) / MacroWidths[index]);
      cost = tiles * MacroAreas[index];
      if (index == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best = index;
        best_tiles = tiles;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned MacroIndex = select_macro();
  localparam int unsigned MacroDepth = MacroDepths[MacroIndex];
  localparam int unsigned MacroWidth = MacroWidths[MacroIndex];
  localparam int unsigned MacroAddressWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];

    // Read or write one word
    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        storage_q[address] <= write_data;
      end
      if (enable && !write_enable) begin
        read_data <= storage_q[address];
      end
    end
  end else begin : g_macros
`ifdef HR_ASAP7_MACROS
    logic [MacroAddressWidth-1:0] tile_address;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic read_pending_q;
    logic [Rows-1:0] tile_enable;
    logic [Columns-1:0][MacroWidth-1:0] tile_write_data;
    // The padding bits above WIDTH in the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][Columns-1:0][MacroWidth-1:0] tile_read_data;
    logic [PaddedWidth-1:0] macro_read_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WIDTH-1:0] hold_q;

    // Decode the tile row
    assign tile_address = MacroAddressWidth'(address);
    if (Rows > 1) begin : g_rows
      assign row = RowWidth'(address[$clog2(DEPTH)-1:MacroAddressWidth]);
    end else begin : g_single_row
      assign row = '0;
    end
    assign tile_write_data = PaddedWidth'(write_data);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      assign tile_enable[row_index] = enable && row == RowWidth'(row_index);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (MacroIndex)
          0: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          1: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          2: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          3: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          4: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          5: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          6: begin : g_macro
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          7: begin : g_macro
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          8: begin : g_macro
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          9: begin : g_macro
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          10: begin : g_macro
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          11: begin : g_macro
            fakeram_32x46 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          12: begin : g_macro
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          13: begin : g_macro
            fakeram_64x20 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
          default:
          begin : g_macro
            fakeram_64x22 u_macro (
                .clk(clk),
                .ce_in(tile_enable[row_index]),
                .we_in(write_enable),
                .addr_in(tile_address),
                .wd_in(tile_write_data[column]),
                .rd_out(tile_read_data[row_index][column])
            );
          end
        endcase
      end
    end

    // Track the last read for the output mux
    // These flops have no reset because the port list has none. Read data is undefined until
    // the first read, as in the behavioural model.
    always_ff @(posedge clk) begin
      read_pending_q <= enable && !write_enable;
      if (enable && !write_enable) begin
        read_row_q <= row;
      end
    end

    // Hold read data between reads
    // The macro output is not specified after a cycle without a read, so the last read word is
    // kept in flops and shown instead.
    assign macro_read_data = tile_read_data[read_row_q];

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        hold_q <= WIDTH'(macro_read_data);
      end
    end

    assign read_data = read_pending_q ? WIDTH'(macro_read_data) : hold_q;
`endif
  end

endmodule
