// Report writer cover points

module hr_report_source_cover (
    input logic clk,
    input logic rst_n,
    input logic record_fire,
    input logic record_kept
);

  // A record past the list capacity
  c_list_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) record_fire && !record_kept);

endmodule
