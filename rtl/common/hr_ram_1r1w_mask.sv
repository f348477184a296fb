// One-read one-write RAM wrapper with a bit write mask

module hr_ram_1r1w_mask #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

`ifdef HR_ASAP7_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = WIDTH * DEPTH > FlopLimitBits;

  localparam int unsigned Macros = 3;

  // Register file depth, width and footprint in um^2, in the order of the instance table below
  // The footprint includes the 2 um placement halo on every side, which favours fewer, larger
  // macros.
  localparam int unsigned MacroDepths[Macros] = '{128, 64, 32};
  localparam int unsigned MacroWidths[Macros] = '{64, 64, 46};
  localparam int unsigned MacroAreas[Macros] = '{465, 396, 210};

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

    // Write the masked bits and read independently
    always_ff @(posedge clk) begin
      if (write_enable) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (write_mask[bit_index]) begin
            storage_q[write_address][bit_index] <= write_data[bit_index];
          end
        end
      end
      if (read_enable) begin
        read_data <= storage_q[read_address];
      end
    end
  end else begin : g_macros
`ifdef HR_ASAP7_MACROS
    logic [MacroAddressWidth-1:0] tile_write_address;
    logic [MacroAddressWidth-1:0] tile_read_address;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic read_pending_q;
    logic [Rows-1:0] tile_write_enable;
    logic [Rows-1:0] tile_read_enable;
    logic [Columns-1:0][MacroWidth-1:0] tile_write_data;
    logic [Rows-1:0][Columns-1:0][MacroWidth-1:0] tile_write_mask;
    // The padding bits above WIDTH in the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Rows-1:0][Columns-1:0][MacroWidth-1:0] tile_read_data;
    logic [PaddedWidth-1:0] macro_read_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WIDTH-1:0] hold_q;

    // Decode the tile rows
    assign tile_write_address = MacroAddressWidth'(write_address);
    assign tile_read_address  = MacroAddressWidth'(read_address);
    if (Rows > 1) begin : g_rows
      assign write_row = RowWidth'(write_address[$clog2(DEPTH)-1:MacroAddressWidth]);
      assign read_row  = RowWidth'(read_address[$clog2(DEPTH)-1:MacroAddressWidth]);
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end
    assign tile_write_data = PaddedWidth'(write_data);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      assign tile_write_enable[row_index] = write_enable && write_row == RowWidth'(row_index);
      assign tile_read_enable[row_index] = read_enable && read_row == RowWidth'(row_index);

      // Gate the mask with the row's write enable
      // A mask bit often drives the same bit of every row, and a packed entry a whole field of
      // them. Gating it per row splits that fanout, which the pre-placement repair left unbuffered.
      assign tile_write_mask[row_index] = PaddedWidth'(write_mask) &
          {PaddedWidth{tile_write_enable[row_index]}};

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (MacroIndex)
          0: begin : g_macro
            fakeregfile_128x64 u_macro (
                .wclk(clk),
                .wen_in(tile_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write_data[column]),
                .wmask_in(tile_write_mask[row_index][column]),
                .rclk(clk),
                .ren_in(tile_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read_data[row_index][column])
            );
          end
          1: begin : g_macro
            fakeregfile_64x64 u_macro (
                .wclk(clk),
                .wen_in(tile_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write_data[column]),
                .wmask_in(tile_write_mask[row_index][column]),
                .rclk(clk),
                .ren_in(tile_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read_data[row_index][column])
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .wclk(clk),
                .wen_in(tile_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write_data[column]),
                .wmask_in(tile_write_mask[row_index][column]),
                .rclk(clk),
                .ren_in(tile_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read_data[row_index][column])
            );
          end
        endcase
      end
    end

    // Track the last read for the output mux
    // These flops have no reset because the port list has none. Read data is undefined until
    // the first read, as in the behavioural model.
    always_ff @(posedge clk) begin
      read_pending_q <= read_enable;
      if (read_enable) begin
        read_row_q <= read_row;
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
