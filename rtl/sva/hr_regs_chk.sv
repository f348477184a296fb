// Register block checker

module hr_regs_chk
  import hr_pkg::*;
#(
    parameter int unsigned TABLES   = 5,
    parameter int unsigned IRQ_BITS = 10,
    parameter int unsigned COUNTERS = 29
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        access,
    input logic                        access_error,
    input logic   [         2:0]       producer,
    input logic   [  TABLES-1:0]       table_req_valid,
    input table_e                      table_id,
    input logic   [         9:0]       table_index,
    input logic   [IRQ_BITS-1:0]       irq_set,
    input logic   [IRQ_BITS-1:0]       irq_status,
    input logic   [IRQ_BITS-1:0]       irq_enable,
    input logic                        irq_frame_done,
    input logic                        irq_error,
    input logic   [COUNTERS-1:0][31:0] counter_value,
    input logic                        window_hit,
    input logic                        pwrite
);

  // Hold every response and interrupt low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq_frame_done && !irq_error);

  // Answer a log or histogram read after one wait state, and refuse a write there at once
  a_window_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && window_hit && !access_error |=> !pready ##1 pready && !pslverr)
  else $error("log or histogram read not answered after one wait state");

  a_window_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && window_hit && pwrite |-> access_error)
  else $error("write to a log or histogram window accepted");

  // Answer only inside an access phase
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  // Leave state alone on a refused access
  a_refused_producer :
  assert property (@(posedge clk) disable iff (!rst_n) access && access_error |=> $stable(
      producer
  ));

  // Forward one table access at a time
  a_table_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(table_req_valid));

  a_table_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) table_req_valid != '0 |-> psel && penable && !pready);

  a_table_address :
  assert property (@(posedge clk) disable iff (!rst_n) table_req_valid != '0 |->
                   table_req_valid[table_id] && !(table_id == TableRxCal &&
                   table_index >= 10'd16));

  // Keep every event and register the interrupt lines
  for (genvar bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin : g_irq
    a_irq_set :
    assert property (@(posedge clk) disable iff (!rst_n) irq_set[bit_index] |=> irq_status[bit_index]);
  end

  a_irq_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_frame_done == $past(
      irq_status[0] && irq_enable[0]
  ));

  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_error == $past(
      |(irq_status[IRQ_BITS-1:1] & irq_enable[IRQ_BITS-1:1])
  ));

  // Count up only, holding at the maximum
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    a_counter_rises :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counter_value[index] >= $past(
        counter_value[index]
    ));

    a_counter_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
                     counter_value[index] == '1 |=> counter_value[index] == '1);
  end

endmodule
