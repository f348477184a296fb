// Report writer testbench top

module hr_report_tb
  import hr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic                        abort_active,
    input  logic [    AxiAddrWidth-1:5] cfg_list_address,
    input  logic [  ListCountWidth-1:0] cfg_capacity,
    input  logic [         TxWidth-1:0] cfg_tx_count,
    input  logic [    Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic [FrameNumberWidth-1:0] cfg_frame_number,
    input  logic [                31:0] cfg_desc_tag,
    input  logic                        record_valid,
    output logic                        record_ready,
    input  logic [               127:0] record_bits,
    input  logic                        detections_end,
    input  logic [                31:0] cfar_detections,
    input  logic [                31:0] cfar_not_forwarded,
    input  logic [                 3:0] frame_status,
    input  logic [                31:0] missing_fragments,
    input  logic [                31:0] ingest_saturation,
    input  logic [                31:0] post_saturation,
    input  logic [       StatsBits-1:0] stats_block,
    output logic                        frag_read_enable,
    output logic [                 6:0] frag_read_address,
    input  logic [                31:0] frag_read_data,
    input  logic                        other_writes_done,
    input  logic                        report_tag_readable,
    input  logic                        report_tag_answered,
    output logic                        tag_close_valid,
    output logic [        TagWidth-1:0] tag_close_tag,
    output logic                        wr_cmd_valid,
    input  logic                        wr_cmd_ready,
    output logic [    AxiAddrWidth-1:0] wr_cmd_address,
    output logic [     AxiLenWidth-1:0] wr_cmd_beats_minus_one,
    output logic [        TagWidth-1:0] wr_cmd_tag,
    output logic                        wr_beat_valid,
    input  logic                        wr_beat_ready,
    output logic [    AxiDataWidth-1:0] wr_beat_data,
    output logic                        wr_beat_last,
    output logic [                31:0] records_written,
    output logic [                31:0] records_dropped,
    output logic                        frame_done,
    output logic                        busy
);

  wr_cmd_t  wr_cmd;
  wr_beat_t wr_beat;

  hr_report u_report (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .abort_active       (abort_active),
      .cfg_list_address   (cfg_list_address),
      .cfg_capacity       (cfg_capacity),
      .cfg_tx_count       (cfg_tx_count),
      .cfg_log2_doppler   (cfg_log2_doppler),
      .cfg_frame_number   (cfg_frame_number),
      .cfg_desc_tag       (cfg_desc_tag),
      .record_valid       (record_valid),
      .record_ready       (record_ready),
      .record             (record_t'(record_bits)),
      .detections_end     (detections_end),
      .cfar_detections    (cfar_detections),
      .cfar_not_forwarded (cfar_not_forwarded),
      .frame_status       (frame_status),
      .missing_fragments  (missing_fragments),
      .ingest_saturation  (ingest_saturation),
      .post_saturation    (post_saturation),
      .stats_block        (stats_block),
      .frag_read_enable   (frag_read_enable),
      .frag_read_address  (frag_read_address),
      .frag_read_data     (frag_read_data),
      .other_writes_done  (other_writes_done),
      .report_tag_readable(report_tag_readable),
      .report_tag_answered(report_tag_answered),
      .tag_close_valid    (tag_close_valid),
      .tag_close_tag      (tag_close_tag),
      .wr_cmd_valid       (wr_cmd_valid),
      .wr_cmd_ready       (wr_cmd_ready),
      .wr_cmd             (wr_cmd),
      .wr_beat_valid      (wr_beat_valid),
      .wr_beat_ready      (wr_beat_ready),
      .wr_beat            (wr_beat),
      .records_written    (records_written),
      .records_dropped    (records_dropped),
      .frame_done         (frame_done),
      .busy               (busy)
  );

  assign wr_cmd_address         = wr_cmd.address;
  assign wr_cmd_beats_minus_one = wr_cmd.beats_minus_one;
  assign wr_cmd_tag             = wr_cmd.tag;
  assign wr_beat_data           = wr_beat.data;
  assign wr_beat_last           = wr_beat.last;

endmodule
