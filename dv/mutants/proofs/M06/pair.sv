// Doppler reader and feeder pair for the M06 proof

module hr_doppler_pair
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned SlotWidth = Log2DopplerMax - 3,
    localparam int unsigned BufferAddrWidth = Log2DopplerMax + 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           run_start,
    input  logic     [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic     [        TxWidth-1:0] cfg_tx_count,
    input  logic     [  VirtChanWidth-1:0] cfg_last_channel,
    input  logic     [GroupCountWidth-1:0] cfg_last_group,
    input  logic     [     OctetWidth-1:0] cfg_last_octet,
    input  logic     [      SlotWidth-1:0] cfg_slot_mask,
    input  logic     [  AxiAddrWidth-1:12] cfg_cube_base,
    output logic                           rd_cmd_valid,
    input  logic                           rd_cmd_ready,
    output rd_cmd_t                        rd_cmd,
    input  logic                           rd_beat_valid,
    output logic                           rd_beat_ready,
    input  rd_beat_t                       rd_beat,
    output logic                           frag_read_enable,
    output logic     [     ChirpWidth-1:0] frag_read_chirp,
    input  logic     [        NumMmic-1:0] frag_read_bits,
    output logic                           buffer_write_enable,
    output logic     [BufferAddrWidth-1:0] buffer_write_address,
    output logic     [   AxiDataWidth-1:0] buffer_write_data,
    output logic     [GroupCountWidth-1:0] reader_writer_groups_done,
    output logic                           buffer_read_enable,
    output logic     [BufferAddrWidth-1:0] buffer_read_address,
    input  logic     [   AxiDataWidth-1:0] buffer_read_data,
    input  logic                           window_feeder_blocked,
    output logic                           window_read_enable,
    output logic     [   DopplerWidth-1:0] window_read_index,
    output logic                           window_read_hold,
    input  logic     [    SampleWidth-1:0] window_feeder_value,
    output logic                           feed_valid,
    input  logic                           feed_ready,
    output feed_t                          feed_data
);

  logic [SlotWidth:0] reader_feeder_filled_count;
  logic [SlotWidth:0] feeder_reader_freed_count;

  // Connect the pair as the Doppler engine does
  hr_doppler_reader #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_reader (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .run_start                 (run_start),
      .cfg_log2_doppler          (cfg_log2_doppler),
      .cfg_tx_count              (cfg_tx_count),
      .cfg_last_channel          (cfg_last_channel),
      .cfg_last_group            (cfg_last_group),
      .cfg_slot_mask             (cfg_slot_mask),
      .cfg_cube_base             (cfg_cube_base),
      .feeder_reader_freed_count (feeder_reader_freed_count),
      .rd_cmd_valid              (rd_cmd_valid),
      .rd_cmd_ready              (rd_cmd_ready),
      .rd_cmd                    (rd_cmd),
      .rd_beat_valid             (rd_beat_valid),
      .rd_beat_ready             (rd_beat_ready),
      .rd_beat                   (rd_beat),
      .frag_read_enable          (frag_read_enable),
      .frag_read_chirp           (frag_read_chirp),
      .frag_read_bits            (frag_read_bits),
      .buffer_write_enable       (buffer_write_enable),
      .buffer_write_address      (buffer_write_address),
      .buffer_write_data         (buffer_write_data),
      .reader_feeder_filled_count(reader_feeder_filled_count),
      .reader_writer_groups_done (reader_writer_groups_done)
  );

  hr_doppler_feeder #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_feeder (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .run_start                 (run_start),
      .cfg_log2_doppler          (cfg_log2_doppler),
      .cfg_last_channel          (cfg_last_channel),
      .cfg_last_group            (cfg_last_group),
      .cfg_last_octet            (cfg_last_octet),
      .cfg_slot_mask             (cfg_slot_mask),
      .reader_feeder_filled_count(reader_feeder_filled_count),
      .feeder_reader_freed_count (feeder_reader_freed_count),
      .buffer_read_enable        (buffer_read_enable),
      .buffer_read_address       (buffer_read_address),
      .buffer_read_data          (buffer_read_data),
      .window_feeder_blocked     (window_feeder_blocked),
      .window_read_enable        (window_read_enable),
      .window_read_index         (window_read_index),
      .window_read_hold          (window_read_hold),
      .window_feeder_value       (window_feeder_value),
      .feed_valid                (feed_valid),
      .feed_ready                (feed_ready),
      .feed_data                 (feed_data)
  );

endmodule
