// Ingress checker testbench top

module hr_ingress_tb
  import hr_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [      StampWidth-1:0] cycle_stamp,
    input  logic [     StreamWidth-1:0] s_axis_tdata,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,
    input  logic                        s_axis_tlast,
    input  logic                        ctx0_open,
    input  logic [FrameNumberWidth-1:0] ctx0_frame_number,
    input  logic [        ChirpWidth:0] ctx0_trigger_count,
    input  logic [         TxWidth-1:0] ctx0_tx_count,
    input  logic [    Log2LenWidth-1:0] ctx0_log2_doppler,
    input  logic [    Log2LenWidth-1:0] ctx0_log2_samples,
    input  logic [   TxMax*TxWidth-1:0] ctx0_tx_sequence,
    input  logic                        ctx1_open,
    input  logic [FrameNumberWidth-1:0] ctx1_frame_number,
    input  logic [        ChirpWidth:0] ctx1_trigger_count,
    input  logic [         TxWidth-1:0] ctx1_tx_count,
    input  logic [    Log2LenWidth-1:0] ctx1_log2_doppler,
    input  logic [    Log2LenWidth-1:0] ctx1_log2_samples,
    input  logic [   TxMax*TxWidth-1:0] ctx1_tx_sequence,
    input  logic [     NumContexts-1:0] ctx_open_pulse,
    input  logic [                 7:0] status_mask,
    input  logic                        discard,
    output logic                        frag_valid,
    input  logic                        frag_ready,
    output logic [                 1:0] frag_kind,
    output logic [    ContextWidth-1:0] frag_ctx,
    output logic [      ChirpWidth-1:0] frag_chirp,
    output logic                        frag_good,
    output logic [     StreamWidth-1:0] frag_data,
    output logic [      StampWidth-1:0] frag_stamp,
    output logic [      StampWidth-1:0] oldest_stamp,
    output logic                        bad_header_pulse,
    output logic                        late_duplicate_pulse,
    output logic                        sequence_gap_pulse,
    output logic                        length_error_pulse,
    output logic                        crc_error_pulse,
    output logic [FrameNumberWidth-1:0] log_frame_number,
    output logic [      ChirpWidth-1:0] log_chirp,
    output logic                        event_charged,
    output logic [    ContextWidth-1:0] event_ctx,
    input  logic [                 3:0] log_read_index,
    output logic [                31:0] crc_log_read_data,
    output logic [                 3:0] crc_log_pointer,
    output logic [                 6:0] skid_high_water,
    output logic [                 6:0] fifo_fill_count,
    output logic                        header_in_checks
);

  ingest_ctx_t [NumContexts-1:0] ctx_info;
  frag_beat_t                    frag_beat;

  // Assemble the contexts
  always_comb begin
    ctx_info                      = '0;
    ctx_info[0].open              = ctx0_open;
    ctx_info[0].frame_number      = ctx0_frame_number;
    ctx_info[0].trigger_count     = ctx0_trigger_count;
    ctx_info[0].desc.tx_count     = ctx0_tx_count;
    ctx_info[0].desc.log2_doppler = ctx0_log2_doppler;
    ctx_info[0].desc.log2_samples = ctx0_log2_samples;
    ctx_info[0].desc.tx_sequence  = ctx0_tx_sequence;
    ctx_info[1].open              = ctx1_open;
    ctx_info[1].frame_number      = ctx1_frame_number;
    ctx_info[1].trigger_count     = ctx1_trigger_count;
    ctx_info[1].desc.tx_count     = ctx1_tx_count;
    ctx_info[1].desc.log2_doppler = ctx1_log2_doppler;
    ctx_info[1].desc.log2_samples = ctx1_log2_samples;
    ctx_info[1].desc.tx_sequence  = ctx1_tx_sequence;
  end

  hr_ingress #(
      .PORT_INDEX(PORT_INDEX)
  ) u_ingress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cycle_stamp         (cycle_stamp),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .s_axis_tlast        (s_axis_tlast),
      .ctx_info            (ctx_info),
      .ctx_open_pulse      (ctx_open_pulse),
      .status_mask         (status_mask),
      .discard             (discard),
      .frag_valid          (frag_valid),
      .frag_ready          (frag_ready),
      .frag_beat           (frag_beat),
      .oldest_stamp_q      (oldest_stamp),
      .bad_header_pulse    (bad_header_pulse),
      .late_duplicate_pulse(late_duplicate_pulse),
      .sequence_gap_pulse  (sequence_gap_pulse),
      .length_error_pulse  (length_error_pulse),
      .crc_error_pulse     (crc_error_pulse),
      .event_charged       (event_charged),
      .event_ctx           (event_ctx),
      .log_read_index      (log_read_index),
      .crc_log_read_data   (crc_log_read_data),
      .crc_log_pointer     (crc_log_pointer),
      .skid_high_water     (skid_high_water)
  );

  // Show the fields each event pulse was raised for
  assign log_frame_number = u_ingress.log_frame_number;
  assign log_chirp = u_ingress.log_chirp;

  // Flatten the output beat
  assign frag_kind = frag_beat.kind;
  assign frag_ctx = frag_beat.ctx;
  assign frag_chirp = frag_beat.chirp;
  assign frag_good = frag_beat.good;
  assign frag_data = frag_beat.data;
  assign frag_stamp = frag_beat.stamp;

  // Expose the FIFO fill for the skid checks
  assign fifo_fill_count = u_ingress.fifo_fill_count;

  // Show a header between its first check and its decision
  assign header_in_checks = (u_ingress.valid_s2_q && u_ingress.word_s2_q.header) ||
      (u_ingress.valid_s3_q && u_ingress.word_s3_q.header) ||
      (u_ingress.valid_s4_q && u_ingress.word_s4_q.header);

endmodule
