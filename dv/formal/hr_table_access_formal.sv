// Table access formal harness

module hr_table_access_formal
  import hr_pkg::*;
#(
    parameter int unsigned COUNTER_STEP_WIDTH = 8,
    localparam int unsigned NumCounters = 29,
    localparam int unsigned IrqBits = 10,
    localparam int unsigned TableCount = 5,
    localparam int unsigned ChannelWidth = $clog2(16 * TxMax)
) (
    input logic clk,

    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,

    // Sequencer, events and observation inputs of the register block
    input logic                                                  seq_abort_active,
    input logic                                                  seq_abort_done,
    input logic   [                 2:0]                         seq_ring_consumer,
    input logic   [FrameNumberWidth-1:0]                         seq_frame_number,
    input owner_e [                 1:0]                         seq_buffer_owner,
    input logic   [     NumContexts-1:0]                         seq_ctx_open,
    input logic   [      TableCount-1:0][                   1:0] seq_locked_banks,
    input logic   [                15:0]                         raw_incomplete,
    input logic   [         IrqBits-1:0]                         irq_set,
    input logic   [     NumCounters-1:0][COUNTER_STEP_WIDTH-1:0] counter_step,
    input logic   [         NumMmic-1:0][      ApbDataWidth-1:0] crc_log_read_data,
    input logic   [         NumMmic-1:0][                   3:0] crc_log_pointer,
    input logic   [         NumMmic-1:0][      ApbDataWidth-1:0] arrival_data,
    input logic   [         NumMmic-1:0][                   4:0] arrival_pointer,
    input logic   [         NumMmic-1:0][      ApbDataWidth-1:0] histogram_data,
    input logic   [         NumMmic-1:0][                   6:0] skid_high_water,

    // Doppler window, which answers on its own terms
    input logic                    doppler_ready,
    input logic                    doppler_rsp_valid,
    input logic [ApbDataWidth-1:0] doppler_rsp_data,

    // Conditioner lanes
    input logic                          flush,
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [   NumLanes-1:0] lane_in_valid,
    input lane_t       [   NumLanes-1:0] lane_in,
    input logic        [   NumLanes-1:0] lane_out_ready,

    // Angle engine lookups
    input logic                    cfg_bank_va_cal,
    input logic                    cfg_bank_antenna,
    input logic                    lookup_enable,
    input logic [ChannelWidth-1:0] lookup_channel
);

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Register block
  logic       [      TableCount-1:0]                                     table_req_valid;
  logic       [      TableCount-1:0]                                     table_req_ready;
  table_req_t                                                            table_req;
  logic       [      TableCount-1:0]                                     table_rsp_valid;
  logic       [      TableCount-1:0][ApbDataWidth-1:0]                   table_rsp_data;
  logic       [    ApbDataWidth-1:0]                                     prdata;
  logic                                                                  pready;
  logic                                                                  pslverr;
  logic                                                                  ctrl_enable;
  logic                                                                  abort_request;
  logic       [FrameNumberWidth-1:0]                                     expected_frame;
  logic       [                 7:0]                                     status_mask;
  logic       [   AxiAddrWidth-1:12]                                     cube_a_base;
  logic       [   AxiAddrWidth-1:12]                                     cube_b_base;
  logic       [   AxiAddrWidth-1:12]                                     spare_base;
  logic       [                15:0]                                     mem_write_weights;
  logic       [                15:0]                                     mem_read_weights;
  logic       [                 5:0]                                     mem_ingest_slots;
  logic       [                 4:0]                                     skew_shift;
  logic       [                 2:0]                                     ring_producer;
  logic       [     RingEntries-1:0][            15:0][ApbDataWidth-1:0] desc_words;
  logic                                                                  irq_frame_done;
  logic                                                                  irq_error;
  logic       [                 3:0]                                     log_read_index;

  hr_regs #(
      .COUNTER_STEP_WIDTH(COUNTER_STEP_WIDTH)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .ctrl_enable      (ctrl_enable),
      .abort_request    (abort_request),
      .expected_frame   (expected_frame),
      .status_mask      (status_mask),
      .cube_a_base      (cube_a_base),
      .cube_b_base      (cube_b_base),
      .spare_base       (spare_base),
      .mem_write_weights(mem_write_weights),
      .mem_read_weights (mem_read_weights),
      .mem_ingest_slots (mem_ingest_slots),
      .skew_shift       (skew_shift),
      .ring_producer    (ring_producer),
      .desc_words       (desc_words),
      .seq_abort_active (seq_abort_active),
      .seq_abort_done   (seq_abort_done),
      .seq_ring_consumer(seq_ring_consumer),
      .seq_frame_number (seq_frame_number),
      .seq_buffer_owner (seq_buffer_owner),
      .seq_ctx_open     (seq_ctx_open),
      .seq_locked_banks (seq_locked_banks),
      .raw_incomplete   (raw_incomplete),
      .irq_set          (irq_set),
      .irq_frame_done   (irq_frame_done),
      .irq_error        (irq_error),
      .counter_step     (counter_step),
      .log_read_index   (log_read_index),
      .crc_log_read_data(crc_log_read_data),
      .crc_log_pointer  (crc_log_pointer),
      .arrival_data     (arrival_data),
      .arrival_pointer  (arrival_pointer),
      .histogram_data   (histogram_data),
      .skid_high_water  (skid_high_water),
      .table_req_valid  (table_req_valid),
      .table_req_ready  (table_req_ready),
      .table_req        (table_req),
      .table_rsp_valid  (table_rsp_valid),
      .table_rsp_data   (table_rsp_data)
  );

  // Conditioner, owner of the range window and the RX calibration
  logic  [NumLanes-1:0]                   lane_in_ready;
  logic  [NumLanes-1:0]                   lane_out_valid;
  lane_t [NumLanes-1:0]                   lane_out;
  logic  [NumLanes-1:0]                   cal_saturation;
  logic  [NumLanes-1:0][ContextWidth-1:0] event_ctx;
  logic  [NumLanes-1:0]                   flag_event;
  logic  [NumLanes-1:0]                   flag_adc_event;

  hr_conditioner u_conditioner (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .ctx_info       (ctx_info),
      .lane_in_valid  (lane_in_valid),
      .lane_in_ready  (lane_in_ready),
      .lane_in        (lane_in),
      .lane_out_valid (lane_out_valid),
      .lane_out_ready (lane_out_ready),
      .lane_out       (lane_out),
      .cal_saturation (cal_saturation),
      .event_ctx      (event_ctx),
      .flag_event     (flag_event),
      .flag_adc_event (flag_adc_event),
      .table_req_valid(table_req_valid[TableRangeWindow] || table_req_valid[TableRxCal]),
      .table_req_ready(table_req_ready[TableRangeWindow]),
      .table_req      (table_req),
      .table_rsp_valid(table_rsp_valid[TableRangeWindow]),
      .table_rsp_data (table_rsp_data[TableRangeWindow])
  );

  assign table_req_ready[TableRxCal] = table_req_ready[TableRangeWindow];
  assign table_rsp_valid[TableRxCal] = table_rsp_valid[TableRangeWindow];
  assign table_rsp_data[TableRxCal]  = table_rsp_data[TableRangeWindow];

  // Angle tables, owner of the virtual-array calibration and the antenna table
  logic                      lookup_blocked;
  cal_t                      lookup_va_cal;
  logic                      lookup_antenna_enable;
  logic [  AzimuthWidth-1:0] lookup_antenna_column;
  logic [ElevationWidth-1:0] lookup_antenna_row;

  hr_angle_tables u_angle_tables (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_req_valid      (table_req_valid[TableVaCal] || table_req_valid[TableAntenna]),
      .table_req_ready      (table_req_ready[TableVaCal]),
      .table_req            (table_req),
      .table_rsp_valid      (table_rsp_valid[TableVaCal]),
      .table_rsp_data       (table_rsp_data[TableVaCal]),
      .cfg_bank_va_cal      (cfg_bank_va_cal),
      .cfg_bank_antenna     (cfg_bank_antenna),
      .lookup_enable        (lookup_enable),
      .lookup_channel       (lookup_channel),
      .lookup_blocked       (lookup_blocked),
      .lookup_va_cal        (lookup_va_cal),
      .lookup_antenna_enable(lookup_antenna_enable),
      .lookup_antenna_column(lookup_antenna_column),
      .lookup_antenna_row   (lookup_antenna_row)
  );

  assign table_req_ready[TableAntenna] = table_req_ready[TableVaCal];
  assign table_rsp_valid[TableAntenna] = table_rsp_valid[TableVaCal];
  assign table_rsp_data[TableAntenna] = table_rsp_data[TableVaCal];

  // Doppler window
  assign table_req_ready[TableDopplerWindow] = doppler_ready;
  assign table_rsp_valid[TableDopplerWindow] = doppler_rsp_valid;
  assign table_rsp_data[TableDopplerWindow] = doppler_rsp_data;

  // Find every request taken at once by the conditioner and the angle tables
  always_comb begin
    if (rst_n) begin
      assert (!table_req_valid[TableRangeWindow] || table_req_ready[TableRangeWindow]);
      assert (!table_req_valid[TableRxCal] || table_req_ready[TableRxCal]);
      assert (!table_req_valid[TableVaCal] || table_req_ready[TableVaCal]);
      assert (!table_req_valid[TableAntenna] || table_req_ready[TableAntenna]);
    end
  end

`ifdef HR_FORMAL_COVER
  // Reach a read and a write of each table, and a request three cycles after the one before
  logic [2:0] taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= {taken_q[1:0], (table_req_valid & table_req_ready) != '0};
    end
  end

  always_comb begin
    for (int table_id = 0; table_id < TableCount; table_id++) begin
      if (table_id != TableDopplerWindow) begin
        cover (rst_n && table_req_valid[table_id] && table_req.write);
        cover (rst_n && table_req_valid[table_id] && !table_req.write);
      end
    end
    cover (rst_n && table_req_valid != '0 && taken_q[2]);
  end
`endif

endmodule
