// Netlist reset check from an unknown state

`timescale 1ns / 10ps

module tb_reset_x;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 32;
  localparam int unsigned OutputsMax = 8192;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned control_unknown = 0;
  int unsigned data_outputs = 0;
  int unsigned data_unknown_bits = 0;
  bit          reported[OutputsMax];

  always #1.389 clk = !clk;

  // Name a control output the first time it is unknown
  task automatic check_control(input int unsigned index, input string name,
                               input logic [4095:0] value, input int unsigned width);
    if (unknown_bits(value, width) != 0 && !reported[index]) begin
      $display("reset_x: control output %s unknown at %0t", name, $time);
      reported[index] = 1'b1;
      control_unknown++;
    end
  endtask

  // Count and name the unknown bits of a data output
  task automatic count_data(input string name, input logic [4095:0] value,
                            input int unsigned width);
    int unsigned unknown;
    unknown = unknown_bits(value, width);
    data_outputs++;
    data_unknown_bits += unknown;
    if (unknown != 0) begin
      $display("reset_x: data output %s has %0d of %0d bits unknown", name, unknown, width);
    end
  endtask

  function automatic int unsigned unknown_bits(input logic [4095:0] value,
                                               input int unsigned width);
    int unsigned count = 0;
    for (int unsigned index = 0; index < width; index++) begin
      if ($isunknown(value[index])) begin
        count++;
      end
    end
    return count;
  endfunction

  // Inputs, outputs, the netlist instance, ControlOutputs and the tasks that visit the outputs
  `include "ports.svh"

  // Hold reset with every input low, then run idle and check each cycle
  initial begin
    $display("reset_x: %s, %0d cycles in reset, %0d checked after it", `HR_TOP_NAME,
             ResetCycles, CheckCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset_x: reset released at %0t", $time);
    repeat (CheckCycles) begin
      @(posedge clk);
      #0.1 check_controls();
    end
    count_data_outputs();
    $display("reset_x: %0d data outputs with %0d unknown bits, not checked", data_outputs,
             data_unknown_bits);
    if (ControlOutputs == 0) begin
      $display("FAIL reset_x: no control output found");
    end else if (control_unknown != 0) begin
      $display("FAIL reset_x: %0d of %0d control outputs unknown after reset", control_unknown,
               ControlOutputs);
    end else begin
      $display("PASS reset_x: %0d control outputs known for %0d cycles after reset",
               ControlOutputs, CheckCycles);
    end
    $finish(0);
  end

endmodule
