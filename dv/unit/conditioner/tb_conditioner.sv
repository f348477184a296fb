// Conditioner testbench top

module tb_conditioner (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [1:0] ctx_window_bank,
    input logic [1:0] ctx_cal_bank,
    input logic [1:0][3:0] ctx_log2_samples,
    input logic [1:0] ctx_intf_enable,
    input logic [1:0][7:0] ctx_intf_ratio,
    input logic [1:0][3:0] ctx_intf_tc,
    input logic [1:0][15:0] ctx_adc_level,
    input logic [1:0][15:0] ctx_est_init,

    input  logic [1:0]       in_valid,
    output logic [1:0]       in_ready,
    input  logic [1:0][ 1:0] in_kind,
    input  logic [1:0]       in_ctx,
    input  logic [1:0][ 9:0] in_chirp,
    input  logic [1:0][ 3:0] in_slot_pos,
    input  logic [1:0][ 7:0] in_doppler_index,
    input  logic [1:0][ 3:0] in_rx,
    input  logic [1:0][ 9:0] in_index,
    input  logic [1:0]       in_first,
    input  logic [1:0]       in_last,
    input  logic [1:0][31:0] in_dc_mean,
    input  logic [1:0][31:0] in_sample,

    output logic [1:0]       out_valid,
    input  logic [1:0]       out_ready,
    output logic [1:0][ 1:0] out_kind,
    output logic [1:0]       out_ctx,
    output logic [1:0][ 9:0] out_chirp,
    output logic [1:0][ 3:0] out_slot_pos,
    output logic [1:0][ 7:0] out_doppler_index,
    output logic [1:0][ 3:0] out_rx,
    output logic [1:0][ 9:0] out_index,
    output logic [1:0]       out_first,
    output logic [1:0]       out_last,
    output logic [1:0][31:0] out_sample,

    output logic [1:0] cal_saturation,
    output logic [1:0] event_ctx,
    output logic [1:0] flag_event,
    output logic [1:0] flag_adc_event,

    input  logic        table_req_valid,
    output logic        table_req_ready,
    input  logic [ 2:0] table_req_id,
    input  logic        table_req_bank,
    input  logic        table_req_write,
    input  logic [ 9:0] table_req_index,
    input  logic [31:0] table_req_data,
    output logic        table_rsp_valid,
    output logic [31:0] table_rsp_data,

    output logic [4:0] cover_events
);

  import hr_pkg::*;

  ingest_ctx_t [NumContexts-1:0] ctx_info;
  lane_t       [   NumLanes-1:0] lane_in;
  lane_t       [   NumLanes-1:0] lane_out;
  table_req_t                    table_req;

  // Fill the context fields the conditioner reads
  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      ctx_info[ctx]                        = '0;
      ctx_info[ctx].desc.bank_range_window = ctx_window_bank[ctx];
      ctx_info[ctx].desc.bank_rx_cal       = ctx_cal_bank[ctx];
      ctx_info[ctx].desc.log2_samples      = ctx_log2_samples[ctx];
      ctx_info[ctx].desc.intf_enable       = ctx_intf_enable[ctx];
      ctx_info[ctx].desc.intf_ratio        = ctx_intf_ratio[ctx];
      ctx_info[ctx].desc.intf_tc           = ctx_intf_tc[ctx];
      ctx_info[ctx].desc.adc_level         = ctx_adc_level[ctx];
      ctx_info[ctx].desc.est_init          = ctx_est_init[ctx];
    end
  end

  // Pack and unpack the lane streams
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_in[lane].kind          = lane_kind_e'(in_kind[lane]);
      lane_in[lane].ctx           = in_ctx[lane];
      lane_in[lane].chirp         = in_chirp[lane];
      lane_in[lane].slot_pos      = in_slot_pos[lane];
      lane_in[lane].doppler_index = in_doppler_index[lane];
      lane_in[lane].rx            = in_rx[lane];
      lane_in[lane].index         = in_index[lane];
      lane_in[lane].first         = in_first[lane];
      lane_in[lane].last          = in_last[lane];
      lane_in[lane].capture       = 1'b0;
      lane_in[lane].dc_mean       = in_dc_mean[lane];
      lane_in[lane].sample        = in_sample[lane];
      out_kind[lane]              = lane_out[lane].kind;
      out_ctx[lane]               = lane_out[lane].ctx;
      out_chirp[lane]             = lane_out[lane].chirp;
      out_slot_pos[lane]          = lane_out[lane].slot_pos;
      out_doppler_index[lane]     = lane_out[lane].doppler_index;
      out_rx[lane]                = lane_out[lane].rx;
      out_index[lane]             = lane_out[lane].index;
      out_first[lane]             = lane_out[lane].first;
      out_last[lane]              = lane_out[lane].last;
      out_sample[lane]            = lane_out[lane].sample;
    end
  end

  assign table_req.table_id = table_e'(table_req_id);
  assign table_req.bank     = table_req_bank;
  assign table_req.write    = table_req_write;
  assign table_req.index    = table_req_index;
  assign table_req.data     = table_req_data;

  hr_conditioner #(
      .RANGE_LEN_MAX(1024)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .ctx_info       (ctx_info),
      .lane_in_valid  (in_valid),
      .lane_in_ready  (in_ready),
      .lane_in        (lane_in),
      .lane_out_valid (out_valid),
      .lane_out_ready (out_ready),
      .lane_out       (lane_out),
      .cal_saturation (cal_saturation),
      .event_ctx      (event_ctx),
      .flag_event     (flag_event),
      .flag_adc_event (flag_adc_event),
      .table_req_valid(table_req_valid),
      .table_req_ready(table_req_ready),
      .table_req      (table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_data (table_rsp_data)
  );

  // Flag the cases the testbench must reach
  assign cover_events[0] = u_dut.access_pending_q[0] && !u_dut.access_taken[0];
  assign cover_events[1] = u_dut.access_taken[1] && !u_dut.g_lane[1].u_lane.enable &&
      u_dut.g_lane[1].u_lane.valid_s1;
  assign cover_events[2] = u_dut.access_taken[0] && !u_dut.g_lane[0].u_lane.enable &&
      !u_dut.g_lane[0].u_lane.valid_s1 && !u_dut.access_q.write;
  assign cover_events[3] = u_dut.g_lane[0].u_lane.u_detect.fill_q == 4'd8 &&
      u_dut.g_lane[0].u_lane.u_detect.push;
  assign cover_events[4] = u_dut.g_lane[1].u_lane.u_detect.pop &&
      u_dut.g_lane[1].u_lane.u_detect.end_in_queue &&
      u_dut.g_lane[1].u_lane.u_detect.fill_q != 4'd8;

endmodule
