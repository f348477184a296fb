// Angle engine testbench wrapper

module tb_angle
  import hr_pkg::*;
#(
    parameter int unsigned AZIMUTH_LEN_MAX = 128,
    parameter int unsigned TX_MAX = 12
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     abort_active,
    input  logic [              3:0] tx_count,
    input  logic [              3:0] log2_doppler,
    input  logic [              3:0] log2_azimuth,
    input  logic [              6:0] az_scale,
    input  logic [              3:0] az_shift,
    input  logic [              3:0] el_scale,
    input  logic [              3:0] el_shift,
    input  logic [              7:0] second_threshold,
    input  logic [             31:0] reciprocal,
    input  logic                     bank_va_cal,
    input  logic                     bank_antenna,
    input  logic [             31:0] desc_fill,
    input  logic [AxiAddrWidth-1:12] cube_base,
    input  logic [AxiAddrWidth-1:12] spare_base,
    input  logic [      NumTags-1:0] tag_readable,
    input  logic                     det_valid,
    output logic                     det_ready,
    input  logic [     BinWidth-1:0] det_range_bin,
    input  logic [ DopplerWidth-1:0] det_doppler_bin,
    input  logic [     SnrWidth-1:0] det_snr,
    input  logic                     cfar_done,
    output logic                     rd_cmd_valid,
    input  logic                     rd_cmd_ready,
    output logic [ AxiAddrWidth-1:0] rd_cmd_address,
    output logic [  AxiLenWidth-1:0] rd_cmd_beats_minus_one,
    input  logic                     rd_beat_valid,
    output logic                     rd_beat_ready,
    input  logic [ AxiDataWidth-1:0] rd_beat_data,
    input  logic                     rd_beat_last,
    input  logic                     rd_beat_error,
    input  logic                     table_req_valid,
    output logic                     table_req_ready,
    input  logic [              2:0] table_req_table,
    input  logic                     table_req_bank,
    input  logic                     table_req_write,
    input  logic [              9:0] table_req_index,
    input  logic [             31:0] table_req_data,
    output logic                     table_rsp_valid,
    output logic [             31:0] table_rsp_data,
    output logic                     record_valid,
    input  logic                     record_ready,
    output logic [             15:0] record_range_bin,
    output logic [             15:0] record_doppler_bin,
    output logic [             15:0] record_azimuth,
    output logic [             15:0] record_elevation,
    output logic [             15:0] record_snr,
    output logic [             15:0] record_flags,
    output logic [             31:0] record_magnitude,
    output logic                     detections_end,
    output logic                     busy,
    output logic [              7:0] sat_event_count,
    output logic                     feed_issue
);

  desc_t      desc;
  detection_t det;
  rd_cmd_t    rd_cmd;
  rd_beat_t   rd_beat;
  table_req_t table_req;
  record_t    record;

  // Fill unrelated descriptor fields with noise
  always_comb begin
    desc                  = desc_t'({($bits(desc_t) + 31) / 32{desc_fill}});
    desc.tx_count         = tx_count;
    desc.log2_doppler     = log2_doppler;
    desc.log2_azimuth     = log2_azimuth;
    desc.az_scale         = az_scale;
    desc.az_shift         = az_shift;
    desc.el_scale         = el_scale;
    desc.el_shift         = el_shift;
    desc.second_threshold = second_threshold;
    desc.reciprocal       = reciprocal;
    desc.bank_va_cal      = bank_va_cal;
    desc.bank_antenna     = bank_antenna;
  end

  assign det.range_bin = det_range_bin;
  assign det.doppler_bin = det_doppler_bin;
  assign det.snr = det_snr;
  assign rd_beat.data = rd_beat_data;
  assign rd_beat.last = rd_beat_last;
  assign rd_beat.error = rd_beat_error;
  assign table_req.table_id = table_e'(table_req_table);
  assign table_req.bank = table_req_bank;
  assign table_req.write = table_req_write;
  assign table_req.index = table_req_index;
  assign table_req.data = table_req_data;

  hr_angle #(
      .AZIMUTH_LEN_MAX(AZIMUTH_LEN_MAX),
      .TX_MAX         (TX_MAX)
  ) u_angle (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .abort_active   (abort_active),
      .cfg            (desc),
      .cube_base      (cube_base),
      .spare_base     (spare_base),
      .tag_readable   (tag_readable),
      .det_valid      (det_valid),
      .det_ready      (det_ready),
      .det            (det),
      .cfar_done      (cfar_done),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd         (rd_cmd),
      .rd_beat_valid  (rd_beat_valid),
      .rd_beat_ready  (rd_beat_ready),
      .rd_beat        (rd_beat),
      .table_req_valid(table_req_valid),
      .table_req_ready(table_req_ready),
      .table_req      (table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_data (table_rsp_data),
      .record_valid   (record_valid),
      .record_ready   (record_ready),
      .record         (record),
      .detections_end (detections_end),
      .busy           (busy),
      .sat_event_count(sat_event_count)
  );

  // Show grid reads of the azimuth feed for the throughput measurement
  assign feed_issue = u_angle.azimuth_grid_read_enable;

  assign rd_cmd_address = rd_cmd.address;
  assign rd_cmd_beats_minus_one = rd_cmd.beats_minus_one;
  assign record_range_bin = record.range_bin;
  assign record_doppler_bin = record.doppler_bin;
  assign record_azimuth = record.azimuth;
  assign record_elevation = record.elevation;
  assign record_snr = record.snr;
  assign record_flags = record.flags;
  assign record_magnitude = record.magnitude;

endmodule
