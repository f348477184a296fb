// Reset probe of the top-level testbench

module tb_reset_probe (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void tb_reset_reached();

  bit reached;
  bit checking;

  // Start with the checkers off, because in two-state simulation the synchronized reset can start
  // low and then has no negedge, so the flops of the units hold random values until the first edge
  initial begin
    reached  = 1'b0;
    checking = 1'b0;
    $assertoff;
  end

  // Note the reset when the flops of the units take it, at the negedge of rst_n or at the first
  // clock edge with rst_n low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && !reached) begin
      reached <= 1'b1;
      tb_reset_reached();
    end
  end

  // Turn the checkers on at the next edge. Verilator runs the checks of an edge before this block, so
  // they start at the edge after, where the state they sample and the one before it are both reset.
  always @(posedge clk) begin
    if (reached && !checking) begin
      checking <= 1'b1;
      $asserton;
    end
  end

endmodule

bind hr_top tb_reset_probe u_tb_reset_probe (
    .clk  (clk),
    .rst_n(rst_sync_n)
);
