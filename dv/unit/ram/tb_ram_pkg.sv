// RAM test shapes

package tb_ram_pkg;

  localparam int unsigned Shapes = 16;
  localparam int unsigned MaxWidth = 288;
  localparam int unsigned AddressWidth = 16;

  // Shapes chosen so that every reachable macro is tiled at least once
  localparam int unsigned ShapeWidth[Shapes] = '{
      16,
      41,
      86,
      257,
      193,
      17,
      21,
      33,
      101,
      67,
      76,
      103,
      35,
      3,
      14,
      100
  };
  localparam int unsigned ShapeDepth[Shapes] = '{
      64,
      100,
      48,
      16,
      200,
      2048,
      200,
      200,
      48,
      64,
      64,
      200,
      200,
      1500,
      300,
      1000
  };

endpackage
