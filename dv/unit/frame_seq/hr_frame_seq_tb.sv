// Frame sequencer testbench top

module hr_frame_seq_tb
  import hr_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX    = 1024,
    parameter int unsigned KEPT_BINS_MAX    = 512,
    parameter int unsigned DOPPLER_LEN_MAX  = 256,
    parameter int unsigned TX_MAX           = 12,
    parameter int unsigned AZIMUTH_LEN_MAX  = 128,
    parameter int unsigned MAP_CELLS_MAX    = 65536,
    parameter int unsigned LIST_RECORDS_MAX = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [3:0] pstrb,
    output logic [ApbDataWidth-1:0] prdata,
    output logic pready,
    output logic pslverr,
    input logic frame_start,
    input logic chirp_trigger,
    output logic seq_chirp_trigger,
    output logic irq_frame_done,
    output logic irq_error,

    // Register outputs that the sequencer takes
    output logic ctrl_enable,
    output logic abort_request,
    output logic [FrameNumberWidth-1:0] expected_frame,
    output logic [2:0] ring_producer,
    output logic [RingEntries*16*32-1:0] desc_words,
    output logic [AxiAddrWidth-1:12] cube_a_base,
    output logic [AxiAddrWidth-1:12] cube_b_base,
    output logic [AxiAddrWidth-1:12] spare_base,

    // Sequencer outputs
    output logic [2:0] ring_consumer,
    output logic [FrameNumberWidth-1:0] frame_number,
    output logic abort_active,
    output logic abort_next,
    output logic abort_done,
    output logic [3:0] buffer_owner,
    output logic [9:0] locked_banks,
    output logic frame_done_pulse,
    output logic frame_skipped_pulse,
    output logic desc_refused_pulse,
    output logic abort_done_pulse,
    output logic [1:0] ctx_open,
    output logic [1:0] ctx_open_pulse,
    output logic [FrameNumberWidth-1:0] ctx0_frame_number,
    output logic [FrameNumberWidth-1:0] ctx1_frame_number,
    output logic [ChirpWidth:0] ctx0_trigger_count,
    output logic [ChirpWidth:0] ctx1_trigger_count,
    output logic [AxiAddrWidth-1:12] ctx0_cube_base,
    output logic [AxiAddrWidth-1:12] ctx1_cube_base,
    output logic [TagWidth-1:0] ctx0_cube_tag,
    output logic [TagWidth-1:0] ctx1_cube_tag,
    input logic eof_valid,
    input logic eof_ctx,
    input logic [NumTags-1:0] tag_readable,
    input logic mem_idle,
    input logic units_idle,
    output logic [NumTags-1:0] tag_open,
    output logic post_start,
    output logic post_busy,
    output logic [AxiAddrWidth-1:12] post_cube_base,
    output logic [TagWidth-1:0] post_cube_tag,
    output logic [AxiAddrWidth-1:12] post_spare_base,
    output logic [FrameNumberWidth-1:0] post_frame_number,
    output logic [15:0] post_desc_tag,
    input logic doppler_done,
    input logic report_done,

    // One descriptor at a time, 0 and 1 for the contexts and 2 for post
    input logic [1:0] desc_select,
    output logic [TxWidth-1:0] sel_tx_count,
    output logic [Log2LenWidth-1:0] sel_log2_doppler,
    output logic [Log2LenWidth-1:0] sel_log2_samples,
    output logic [KeptWidth-1:0] sel_kept_bins,
    output logic sel_repeat_last,
    output logic sel_bank_range_window,
    output logic sel_bank_rx_cal,
    output logic sel_bank_doppler_window,
    output logic sel_bank_va_cal,
    output logic sel_bank_antenna,
    output logic [TxMax*TxWidth-1:0] sel_tx_sequence,
    output logic [10-1:0] sel_range_scale,
    output logic [4-1:0] sel_range_shift,
    output logic [8-1:0] sel_doppler_scale,
    output logic [4-1:0] sel_doppler_shift,
    output logic [5-1:0] sel_map_shift,
    output logic [AxiAddrWidth-5-1:0] sel_list_address,
    output logic [ListCountWidth-1:0] sel_list_capacity,
    output logic [AxiAddrWidth-12-1:0] sel_raw_address,
    output logic [ChirpWidth-1:0] sel_raw_first,
    output logic [5-1:0] sel_raw_count,
    output logic [20-1:0] sel_chirp_timeout,
    output logic [24-1:0] sel_frame_timeout,
    output logic [8-1:0] sel_intf_ratio,
    output logic [4-1:0] sel_intf_tc,
    output logic sel_intf_enable,
    output logic [16-1:0] sel_adc_level,
    output logic [16-1:0] sel_est_init,
    output logic [5-1:0] sel_cfar_guard_range,
    output logic [5-1:0] sel_cfar_train_range,
    output logic [6-1:0] sel_cfar_rank,
    output logic [3-1:0] sel_cfar_guard_doppler,
    output logic [3-1:0] sel_cfar_train_doppler_log2,
    output logic [16-1:0] sel_cfar_offset_range,
    output logic [16-1:0] sel_cfar_offset_doppler,
    output logic [Log2LenWidth-1:0] sel_log2_azimuth,
    output logic [7-1:0] sel_az_scale,
    output logic [4-1:0] sel_az_shift,
    output logic [4-1:0] sel_el_scale,
    output logic [4-1:0] sel_el_shift,
    output logic [8-1:0] sel_second_threshold,
    output logic [32-1:0] sel_reciprocal,
    output logic [16-1:0] sel_tag
);

  localparam int unsigned NumCounters = 29;
  localparam int unsigned CounterFramesDone = 23;
  localparam int unsigned CounterFramesSkipped = 24;
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqFrameSkipped = 1;
  localparam int unsigned IrqDescRefused = 2;
  localparam int unsigned IrqAbortDone = 8;

  logic [RingEntries-1:0][15:0][ApbDataWidth-1:0] words;
  logic [7:0] status_mask;
  logic [15:0] write_weights;
  logic [15:0] read_weights;
  logic [5:0] ingest_slots;
  logic [4:0] skew_shift;
  owner_e [1:0] owner;
  logic [4:0][1:0] locked;
  logic [9:0] irq_set;
  logic [NumCounters-1:0][7:0] counter_step;
  logic [4:0] table_req_valid;
  logic [4:0] table_rsp_valid_q;
  table_req_t table_req;
  ingest_ctx_t [NumContexts-1:0] ctx_info;
  desc_t post_desc;
  desc_t selected;

  // Route the sequencer events to the interrupt and counter registers
  always_comb begin
    irq_set = '0;
    irq_set[IrqFrameDone] = frame_done_pulse;
    irq_set[IrqFrameSkipped] = frame_skipped_pulse;
    irq_set[IrqDescRefused] = desc_refused_pulse;
    irq_set[IrqAbortDone] = abort_done_pulse;
    counter_step = '0;
    counter_step[CounterFramesDone] = 8'(frame_done_pulse);
    counter_step[CounterFramesSkipped] = 8'(frame_skipped_pulse) + 8'(desc_refused_pulse);
  end

  // Answer table reads one cycle after the request with a zero entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rsp_valid_q <= '0;
    end else begin
      table_rsp_valid_q <= table_req.write ? '0 : table_req_valid;
    end
  end

  hr_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (3'b000),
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
      .mem_write_weights(write_weights),
      .mem_read_weights (read_weights),
      .mem_ingest_slots (ingest_slots),
      .skew_shift       (skew_shift),
      .ring_producer    (ring_producer),
      .desc_words       (words),
      .seq_abort_active (abort_active),
      .seq_abort_done   (abort_done),
      .seq_ring_consumer(ring_consumer),
      .seq_frame_number (frame_number),
      .seq_buffer_owner (owner),
      .seq_ctx_open     (ctx_open),
      .seq_locked_banks (locked),
      .raw_incomplete   (16'h0000),
      .irq_set          (irq_set),
      .irq_frame_done   (irq_frame_done),
      .irq_error        (irq_error),
      .counter_step     (counter_step),
      .log_read_index   (),
      .crc_log_read_data('0),
      .crc_log_pointer  ('0),
      .arrival_data     ('0),
      .arrival_pointer  ('0),
      .histogram_data   ('0),
      .skid_high_water  ('0),
      .table_req_valid  (table_req_valid),
      .table_req_ready  (5'b11111),
      .table_req        (table_req),
      .table_rsp_valid  (table_rsp_valid_q),
      .table_rsp_data   ('0)
  );

  hr_frame_seq #(
      .RANGE_LEN_MAX   (RANGE_LEN_MAX),
      .KEPT_BINS_MAX   (KEPT_BINS_MAX),
      .DOPPLER_LEN_MAX (DOPPLER_LEN_MAX),
      .TX_MAX          (TX_MAX),
      .AZIMUTH_LEN_MAX (AZIMUTH_LEN_MAX),
      .MAP_CELLS_MAX   (MAP_CELLS_MAX),
      .LIST_RECORDS_MAX(LIST_RECORDS_MAX)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_start        (frame_start),
      .chirp_trigger      (chirp_trigger),
      .seq_chirp_trigger  (seq_chirp_trigger),
      .ctrl_enable        (ctrl_enable),
      .abort_request      (abort_request),
      .expected_frame     (expected_frame),
      .ring_producer      (ring_producer),
      .desc_words         (words),
      .cube_a_base        (cube_a_base),
      .cube_b_base        (cube_b_base),
      .spare_base         (spare_base),
      .ring_consumer      (ring_consumer),
      .frame_number       (frame_number),
      .abort_active       (abort_active),
      .abort_next         (abort_next),
      .abort_done         (abort_done),
      .buffer_owner       (owner),
      .locked_banks       (locked),
      .frame_done_pulse   (frame_done_pulse),
      .frame_skipped_pulse(frame_skipped_pulse),
      .desc_refused_pulse (desc_refused_pulse),
      .abort_done_pulse   (abort_done_pulse),
      .ctx_info           (ctx_info),
      .ctx_open_pulse     (ctx_open_pulse),
      .eof_valid          (eof_valid),
      .eof_ctx            (eof_ctx),
      .tag_readable       (tag_readable),
      .mem_idle           (mem_idle),
      .units_idle         (units_idle),
      .tag_open           (tag_open),
      .post_start         (post_start),
      .post_busy          (post_busy),
      .post_desc          (post_desc),
      .post_cube_base     (post_cube_base),
      .post_cube_tag      (post_cube_tag),
      .post_spare_base    (post_spare_base),
      .post_frame_number  (post_frame_number),
      .post_desc_tag      (post_desc_tag),
      .doppler_done       (doppler_done),
      .report_done        (report_done)
  );

  // Flatten the sequencer view
  assign desc_words = words;
  assign buffer_owner = owner;
  assign locked_banks = locked;
  assign ctx_open = {ctx_info[1].open, ctx_info[0].open};
  assign ctx0_frame_number = ctx_info[0].frame_number;
  assign ctx1_frame_number = ctx_info[1].frame_number;
  assign ctx0_trigger_count = ctx_info[0].trigger_count;
  assign ctx1_trigger_count = ctx_info[1].trigger_count;
  assign ctx0_cube_base = ctx_info[0].cube_base;
  assign ctx1_cube_base = ctx_info[1].cube_base;
  assign ctx0_cube_tag = ctx_info[0].cube_tag;
  assign ctx1_cube_tag = ctx_info[1].cube_tag;

  // Show the selected descriptor field by field
  always_comb begin
    unique case (desc_select)
      2'd0: selected = ctx_info[0].desc;
      2'd1: selected = ctx_info[1].desc;
      default: selected = post_desc;
    endcase
  end

  assign sel_tx_count = selected.tx_count;
  assign sel_log2_doppler = selected.log2_doppler;
  assign sel_log2_samples = selected.log2_samples;
  assign sel_kept_bins = selected.kept_bins;
  assign sel_repeat_last = selected.repeat_last;
  assign sel_bank_range_window = selected.bank_range_window;
  assign sel_bank_rx_cal = selected.bank_rx_cal;
  assign sel_bank_doppler_window = selected.bank_doppler_window;
  assign sel_bank_va_cal = selected.bank_va_cal;
  assign sel_bank_antenna = selected.bank_antenna;
  assign sel_tx_sequence = selected.tx_sequence;
  assign sel_range_scale = selected.range_scale;
  assign sel_range_shift = selected.range_shift;
  assign sel_doppler_scale = selected.doppler_scale;
  assign sel_doppler_shift = selected.doppler_shift;
  assign sel_map_shift = selected.map_shift;
  assign sel_list_address = selected.list_address;
  assign sel_list_capacity = selected.list_capacity;
  assign sel_raw_address = selected.raw_address;
  assign sel_raw_first = selected.raw_first;
  assign sel_raw_count = selected.raw_count;
  assign sel_chirp_timeout = selected.chirp_timeout;
  assign sel_frame_timeout = selected.frame_timeout;
  assign sel_intf_ratio = selected.intf_ratio;
  assign sel_intf_tc = selected.intf_tc;
  assign sel_intf_enable = selected.intf_enable;
  assign sel_adc_level = selected.adc_level;
  assign sel_est_init = selected.est_init;
  assign sel_cfar_guard_range = selected.cfar_guard_range;
  assign sel_cfar_train_range = selected.cfar_train_range;
  assign sel_cfar_rank = selected.cfar_rank;
  assign sel_cfar_guard_doppler = selected.cfar_guard_doppler;
  assign sel_cfar_train_doppler_log2 = selected.cfar_train_doppler_log2;
  assign sel_cfar_offset_range = selected.cfar_offset_range;
  assign sel_cfar_offset_doppler = selected.cfar_offset_doppler;
  assign sel_log2_azimuth = selected.log2_azimuth;
  assign sel_az_scale = selected.az_scale;
  assign sel_az_shift = selected.az_shift;
  assign sel_el_scale = selected.el_scale;
  assign sel_el_shift = selected.el_shift;
  assign sel_second_threshold = selected.second_threshold;
  assign sel_reciprocal = selected.reciprocal;
  assign sel_tag = selected.tag;

endmodule
