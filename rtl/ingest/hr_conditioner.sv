// Sample conditioner

module hr_conditioner #(
    parameter int unsigned RANGE_LEN_MAX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input hr_pkg::ingest_ctx_t [hr_pkg::NumContexts-1:0] ctx_info,

    input  logic          [hr_pkg::NumLanes-1:0] lane_in_valid,
    output logic          [hr_pkg::NumLanes-1:0] lane_in_ready,
    input  hr_pkg::lane_t [hr_pkg::NumLanes-1:0] lane_in,

    output logic          [hr_pkg::NumLanes-1:0] lane_out_valid,
    input  logic          [hr_pkg::NumLanes-1:0] lane_out_ready,
    output hr_pkg::lane_t [hr_pkg::NumLanes-1:0] lane_out,

    output logic [hr_pkg::NumLanes-1:0] cal_saturation,
    output logic [hr_pkg::NumLanes-1:0][hr_pkg::ContextWidth-1:0] event_ctx,
    output logic [hr_pkg::NumLanes-1:0] flag_event,
    output logic [hr_pkg::NumLanes-1:0] flag_adc_event,

    input  logic                      table_req_valid,
    output logic                      table_req_ready,
    input  hr_pkg::table_req_t        table_req,
    output logic                      table_rsp_valid,
    output logic               [31:0] table_rsp_data
);

  import hr_pkg::*;

  localparam int unsigned WindowIndexWidth = $clog2(RANGE_LEN_MAX);

  logic       [NumContexts-1:0]       ctx_window_bank;
  logic       [NumContexts-1:0]       ctx_cal_bank;
  logic       [NumContexts-1:0]       ctx_intf_enable;
  logic       [NumContexts-1:0][ 7:0] ctx_intf_ratio;
  logic       [NumContexts-1:0][ 3:0] ctx_intf_tc;
  logic       [NumContexts-1:0][15:0] ctx_adc_level;
  logic       [NumContexts-1:0][15:0] ctx_est_init;

  // Table access state
  table_req_t                         access_q;
  logic       [   NumLanes-1:0]       access_pending_q;
  logic       [   NumLanes-1:0]       access_taken;
  logic       [   NumLanes-1:0]       access_pending_d;
  logic                               access_accept;
  logic                               read_wait_q;
  logic                               awake_q;
  logic                               rsp_valid_q;
  logic       [           31:0]       rsp_data_q;
  logic       [           15:0]       window_read_data [NumLanes];
  cal_t                               cal_read_data    [NumLanes];

  // Register the flush
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                               flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Pick the table banks and detector settings of each context
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_bank
    assign ctx_window_bank[ctx] = ctx_info[ctx].desc.bank_range_window;
    assign ctx_cal_bank[ctx]    = ctx_info[ctx].desc.bank_rx_cal;
    assign ctx_intf_enable[ctx] = ctx_info[ctx].desc.intf_enable;
    assign ctx_intf_ratio[ctx]  = ctx_info[ctx].desc.intf_ratio;
    assign ctx_intf_tc[ctx]     = ctx_info[ctx].desc.intf_tc;
    assign ctx_adc_level[ctx]   = ctx_info[ctx].desc.adc_level;
    assign ctx_est_init[ctx]    = ctx_info[ctx].desc.est_init;
  end

  // Accept one table access at a time, none in reset
  assign table_req_ready = awake_q && (access_pending_q == '0) && !read_wait_q;
  assign access_accept = table_req_valid && table_req_ready;
  assign access_pending_d = access_pending_q & ~access_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_pending_q <= '0;
      read_wait_q      <= 1'b0;
      rsp_valid_q      <= 1'b0;
      awake_q          <= 1'b0;
    end else begin
      awake_q <= 1'b1;
      access_pending_q <= access_pending_d;
      if (access_accept) begin
        // Writes go to the copies of both lanes, reads come from lane 0
        access_pending_q <= table_req.write ? '1 : NumLanes'(1);
      end
      read_wait_q <= access_taken[0] && !access_q.write;
      rsp_valid_q <= read_wait_q ||
          (access_q.write && (access_pending_q != '0) && (access_pending_d == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (access_accept) begin
      access_q <= table_req;
    end
  end

  // Return the entry of a read, zero for a write
  always_ff @(posedge clk) begin
    if (read_wait_q) begin
      if (access_q.table_id == TableRangeWindow) begin
        rsp_data_q <= {16'h0000, window_read_data[0]};
      end else begin
        rsp_data_q <= cal_read_data[0];
      end
    end else if (access_q.write && (access_pending_q != '0) && (access_pending_d == '0)) begin
      rsp_data_q <= '0;
    end
  end

  assign table_rsp_valid = rsp_valid_q;
  assign table_rsp_data  = rsp_data_q;

  // Run both lanes side by side
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    hr_conditioner_lane #(
        .RANGE_LEN_MAX(RANGE_LEN_MAX)
    ) u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .flush              (flush_q),
        .ctx_window_bank    (ctx_window_bank),
        .ctx_cal_bank       (ctx_cal_bank),
        .ctx_intf_enable    (ctx_intf_enable),
        .ctx_intf_ratio     (ctx_intf_ratio),
        .ctx_intf_tc        (ctx_intf_tc),
        .ctx_adc_level      (ctx_adc_level),
        .ctx_est_init       (ctx_est_init),
        .lane_in_valid      (lane_in_valid[lane]),
        .lane_in_ready      (lane_in_ready[lane]),
        .lane_in            (lane_in[lane]),
        .lane_out_valid     (lane_out_valid[lane]),
        .lane_out_ready     (lane_out_ready[lane]),
        .lane_out           (lane_out[lane]),
        .cal_saturation     (cal_saturation[lane]),
        .event_ctx          (event_ctx[lane]),
        .flag_event         (flag_event[lane]),
        .flag_adc_event     (flag_adc_event[lane]),
        .table_access_valid (access_pending_q[lane]),
        .table_access_taken (access_taken[lane]),
        .table_access_write (access_q.write),
        .table_access_window(access_q.table_id == TableRangeWindow),
        .table_access_bank  (access_q.bank),
        .table_access_index (access_q.index[WindowIndexWidth-1:0]),
        .table_access_data  (access_q.data),
        .window_read_data   (window_read_data[lane]),
        .cal_read_data      (cal_read_data[lane])
    );
  end

endmodule
