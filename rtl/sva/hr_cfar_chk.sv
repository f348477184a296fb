// CFAR checker

module hr_cfar_chk
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned BUNDLE_LANES = 5,
    parameter int unsigned PRE_LANES = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    // Waive the C++ word warning on abort, which only touches generated model names
    /* verilator lint_off SYMRSVDWORD */
    input logic                       abort,
    /* verilator lint_on SYMRSVDWORD */
    input logic                       busy,
    input logic                       done,
    input logic                       map_wr_valid,
    input logic [   MapAddrWidth-1:0] map_wr_address,
    input logic                       group_done_valid,
    input logic [     GroupWidth-1:0] group_done_group,
    input logic                       det_valid,
    input logic                       det_ready,
    input logic [       BinWidth-1:0] det_range_bin,
    input logic [   DopplerWidth-1:0] det_doppler_bin,
    input logic [   Log2LenWidth-1:0] log2_doppler,
    input logic [GroupCountWidth-1:0] groups,
    input logic [GroupCountWidth-1:0] groups_done,
    input logic [ ListCountWidth-1:0] capacity,
    input logic                       write_busy,
    input logic                       read_enable,
    input logic [   BUNDLE_LANES-1:0] bundle_push,
    input logic [   BUNDLE_LANES-1:0] bundle_push_ready,
    input logic [   BUNDLE_LANES-1:0] bundle_pop_valid,
    input logic                       bundle_pop,
    input logic [      PRE_LANES-1:0] pre_push,
    input logic [      PRE_LANES-1:0] pre_push_ready,
    input logic [      PRE_LANES-1:0] pre_pop_valid,
    input logic                       pre_pop,
    input logic                       ca_push,
    input logic                       ca_push_ready,
    input logic                       ca_valid,
    input logic                       ca_pop,
    input logic                       result_valid,
    input logic [      SlotWidth-1:0] result_slot,
    input logic [      SlotWidth-1:0] emit_slot,
    input logic [      PairCells-1:0] emit_forward,
    input logic [      PairCells-1:0] emit_push_ready,
    input logic [GroupCountWidth-1:0] emit_group,
    input logic [GroupCountWidth-1:0] emit_written,
    input logic                       reader_active,
    input logic                       engine_active
);

  localparam int unsigned AbortBusyCycles = 8;

  logic                    det_fire;
  logic                    seen_q;
  logic [    BinWidth-1:0] last_range_q;
  logic [DopplerWidth-1:0] last_doppler_q;
  logic [ListCountWidth:0] sent_q;
  logic [MapAddrWidth-1:0] write_group;

  assign det_fire = det_valid && det_ready;

  // Follow the detections of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q         <= 1'b0;
      last_range_q   <= '0;
      last_doppler_q <= '0;
      sent_q         <= '0;
    end else if (start) begin
      seen_q <= 1'b0;
      sent_q <= '0;
    end else if (det_fire) begin
      seen_q         <= 1'b1;
      last_range_q   <= det_range_bin;
      last_doppler_q <= det_doppler_bin;
      sent_q         <= sent_q + 1'b1;
    end
  end

  // Leave in map order, within the capacity
  a_det_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_fire && seen_q |-> {det_range_bin, det_doppler_bin} > {last_range_q, last_doppler_q});

  a_det_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) det_fire |-> sent_q < {1'b0, capacity});

  a_det_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_fire |-> (det_range_bin >> CellWidth) < BinWidth'(groups) &&
      det_doppler_bin <= DopplerWidth'((9'd1 << log2_doppler) - 9'd1));

  // Start only when idle, finish only when every part is idle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> !reader_active && !engine_active && !det_valid);

  // Forward nothing during an abort and go idle within the bound
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !det_valid);

  a_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      abort
  ) |-> ##[0:AbortBusyCycles] !busy);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort && !busy |-> !reader_active && !engine_active ##1 !busy);

  // Take group completions in order and never write a finished group
  assign write_group = (map_wr_address >> log2_doppler) >> CellWidth;

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_done_valid && busy |-> GroupCountWidth'(group_done_group) == groups_done);

  a_write_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_wr_valid && busy |-> write_group >= MapAddrWidth'(groups_done));

  // Keep map reads off a cycle that writes the banks
  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> !write_busy);

  // Never overflow or underflow the lanes
  a_bundle_push :
  assert property (@(posedge clk) disable iff (!rst_n) (bundle_push & ~bundle_push_ready) == '0);

  a_bundle_pop :
  assert property (@(posedge clk) disable iff (!rst_n) bundle_pop |-> &bundle_pop_valid);

  a_pre_push :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_push & ~pre_push_ready) == '0);

  a_pre_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pre_pop |-> &pre_pop_valid);

  a_ca_push :
  assert property (@(posedge clk) disable iff (!rst_n) ca_push |-> ca_push_ready);

  a_ca_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ca_pop |-> ca_valid);

  a_out_push :
  assert property (@(posedge clk) disable iff (!rst_n) (emit_forward & ~emit_push_ready) == '0);

  // Never write the result slot that is being read out
  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && emit_written > emit_group && emit_group < groups |->
      result_slot != emit_slot);

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> result_slot < SlotWidth'(ResultSlots));

endmodule
