// CFAR testbench top

module hr_cfar_tb
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned MAP_CELLS_MAX   = 65536
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      abort_active,
    input  logic [  Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic [     KeptWidth-1:0] cfg_kept_bins,
    input  logic [               4:0] cfg_guard_range,
    input  logic [               4:0] cfg_train_range,
    input  logic [               5:0] cfg_rank,
    input  logic [               2:0] cfg_guard_doppler,
    input  logic [               2:0] cfg_train_doppler_log2,
    input  logic [              15:0] cfg_offset_range,
    input  logic [              15:0] cfg_offset_doppler,
    input  logic [ListCountWidth-1:0] cfg_list_capacity,
    input  logic                      map_wr_valid,
    input  logic [  MapAddrWidth-1:0] map_wr_address,
    input  logic [     Log2Width-1:0] map_wr_value,
    input  logic                      group_done_valid,
    input  logic [    GroupWidth-1:0] group_done_group,
    output logic                      det_valid,
    input  logic                      det_ready,
    output logic [      BinWidth-1:0] det_range_bin,
    output logic [  DopplerWidth-1:0] det_doppler_bin,
    output logic [      SnrWidth-1:0] det_snr,
    output logic [              31:0] detections_total,
    output logic [              31:0] detections_not_forwarded,
    output logic                      done,
    output logic                      busy,
    output logic                      map_read,
    output logic                      verdict_write,
    output logic [GroupCountWidth-1:0] reader_group,
    output logic [  DopplerWidth-1:0] reader_doppler
);

  desc_t      cfg;
  map_wr_t    map_wr;
  detection_t det;

  // Fill the descriptor fields that CFAR reads
  always_comb begin
    cfg                         = '0;
    cfg.log2_doppler            = cfg_log2_doppler;
    cfg.kept_bins               = cfg_kept_bins;
    cfg.cfar_guard_range        = cfg_guard_range;
    cfg.cfar_train_range        = cfg_train_range;
    cfg.cfar_rank               = cfg_rank;
    cfg.cfar_guard_doppler      = cfg_guard_doppler;
    cfg.cfar_train_doppler_log2 = cfg_train_doppler_log2;
    cfg.cfar_offset_range       = cfg_offset_range;
    cfg.cfar_offset_doppler     = cfg_offset_doppler;
    cfg.list_capacity           = cfg_list_capacity;
  end

  assign map_wr.address = map_wr_address;
  assign map_wr.value   = map_wr_value;

  hr_cfar #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX),
      .MAP_CELLS_MAX  (MAP_CELLS_MAX)
  ) u_cfar (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (start),
      .abort                   (abort_active),
      .cfg                     (cfg),
      .map_wr_valid            (map_wr_valid),
      .map_wr                  (map_wr),
      .group_done_valid        (group_done_valid),
      .group_done_group        (group_done_group),
      .det_valid               (det_valid),
      .det_ready               (det_ready),
      .det                     (det),
      .detections_total        (detections_total),
      .detections_not_forwarded(detections_not_forwarded),
      .done                    (done),
      .busy                    (busy)
  );

  assign det_range_bin   = det.range_bin;
  assign det_doppler_bin = det.doppler_bin;
  assign det_snr         = det.snr;

  // Show the map reads and verdict writes for the rate measurement
  assign map_read        = u_cfar.read_enable;
  assign verdict_write   = u_cfar.result_valid;
  assign reader_group    = u_cfar.u_reader.group_q;
  assign reader_doppler  = u_cfar.u_reader.doppler_q;

endmodule
