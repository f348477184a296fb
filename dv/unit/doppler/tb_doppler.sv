// Doppler engine testbench wrapper

module tb_doppler
  import hr_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned TX_MAX = 12,
    parameter int unsigned CORNER_HALF_BYTES = 262144
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     abort_active,
    input  logic [              3:0] tx_count,
    input  logic [              3:0] log2_doppler,
    input  logic [    KeptWidth-1:0] kept_bins,
    input  logic [              7:0] doppler_scale,
    input  logic [              3:0] doppler_shift,
    input  logic [              4:0] map_shift,
    input  logic                     bank_doppler_window,
    input  logic [             31:0] desc_fill,
    input  logic [AxiAddrWidth-1:12] cube_base,
    input  logic [     TagWidth-1:0] cube_tag,
    input  logic [AxiAddrWidth-1:12] spare_base,
    input  logic [      NumTags-1:0] tag_readable,
    output logic                     busy,
    output logic                     frame_done,
    output logic                     frag_read_enable,
    output logic [   ChirpWidth-1:0] frag_read_chirp,
    input  logic [      NumMmic-1:0] frag_read_bits,
    input  logic                     table_req_valid,
    output logic                     table_req_ready,
    input  logic [              2:0] table_req_table,
    input  logic                     table_req_bank,
    input  logic                     table_req_write,
    input  logic [              9:0] table_req_index,
    input  logic [             31:0] table_req_data,
    output logic                     table_rsp_valid,
    output logic [             31:0] table_rsp_data,
    output logic                     rd_cmd_valid,
    input  logic                     rd_cmd_ready,
    output logic [ AxiAddrWidth-1:0] rd_cmd_address,
    output logic [  AxiLenWidth-1:0] rd_cmd_beats_minus_one,
    input  logic                     rd_beat_valid,
    output logic                     rd_beat_ready,
    input  logic [ AxiDataWidth-1:0] rd_beat_data,
    input  logic                     rd_beat_last,
    input  logic                     rd_beat_error,
    output logic                     wr_cmd_valid,
    input  logic                     wr_cmd_ready,
    output logic [ AxiAddrWidth-1:0] wr_cmd_address,
    output logic [  AxiLenWidth-1:0] wr_cmd_beats_minus_one,
    output logic [     TagWidth-1:0] wr_cmd_tag,
    output logic                     wr_beat_valid,
    input  logic                     wr_beat_ready,
    output logic [ AxiDataWidth-1:0] wr_beat_data,
    output logic                     wr_beat_last,
    output logic                     tag_close_valid,
    output logic [     TagWidth-1:0] tag_close_tag,
    output logic                     map_wr_valid,
    output logic [ MapAddrWidth-1:0] map_wr_address,
    output logic [    Log2Width-1:0] map_wr_value,
    output logic                     map_clamp_event,
    output logic                     group_done_valid,
    output logic [   GroupWidth-1:0] group_done_group,
    output logic [              5:0] sat_event_count
);

  desc_t      desc;
  table_req_t table_req;
  rd_cmd_t    rd_cmd;
  rd_beat_t   rd_beat;
  wr_cmd_t    wr_cmd;
  wr_beat_t   wr_beat;
  map_wr_t    map_wr;

  // Fill unrelated descriptor fields with noise
  always_comb begin
    desc                     = desc_t'({($bits(desc_t) + 31) / 32{desc_fill}});
    desc.tx_count            = tx_count;
    desc.log2_doppler        = log2_doppler;
    desc.kept_bins           = kept_bins;
    desc.doppler_scale       = doppler_scale;
    desc.doppler_shift       = doppler_shift;
    desc.map_shift           = map_shift;
    desc.bank_doppler_window = bank_doppler_window;
  end

  assign table_req.table_id = table_e'(table_req_table);
  assign table_req.bank = table_req_bank;
  assign table_req.write = table_req_write;
  assign table_req.index = table_req_index;
  assign table_req.data = table_req_data;
  assign rd_beat.data = rd_beat_data;
  assign rd_beat.last = rd_beat_last;
  assign rd_beat.error = rd_beat_error;

  hr_doppler #(
      .DOPPLER_LEN_MAX  (DOPPLER_LEN_MAX),
      .TX_MAX           (TX_MAX),
      .CORNER_HALF_BYTES(CORNER_HALF_BYTES)
  ) u_doppler (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .abort_active    (abort_active),
      .desc            (desc),
      .cube_base       (cube_base),
      .cube_tag        (cube_tag),
      .spare_base      (spare_base),
      .tag_readable    (tag_readable),
      .busy            (busy),
      .frame_done      (frame_done),
      .frag_read_enable(frag_read_enable),
      .frag_read_chirp (frag_read_chirp),
      .frag_read_bits  (frag_read_bits),
      .table_req_valid (table_req_valid),
      .table_req_ready (table_req_ready),
      .table_req       (table_req),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp_data  (table_rsp_data),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd          (rd_cmd),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat_ready   (rd_beat_ready),
      .rd_beat         (rd_beat),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd          (wr_cmd),
      .wr_beat_valid   (wr_beat_valid),
      .wr_beat_ready   (wr_beat_ready),
      .wr_beat         (wr_beat),
      .tag_close_valid (tag_close_valid),
      .tag_close_tag   (tag_close_tag),
      .map_wr_valid    (map_wr_valid),
      .map_wr          (map_wr),
      .map_clamp_event (map_clamp_event),
      .group_done_valid(group_done_valid),
      .group_done_group(group_done_group),
      .sat_event_count (sat_event_count)
  );

  assign rd_cmd_address = rd_cmd.address;
  assign rd_cmd_beats_minus_one = rd_cmd.beats_minus_one;
  assign wr_cmd_address = wr_cmd.address;
  assign wr_cmd_beats_minus_one = wr_cmd.beats_minus_one;
  assign wr_cmd_tag = wr_cmd.tag;
  assign wr_beat_data = wr_beat.data;
  assign wr_beat_last = wr_beat.last;
  assign map_wr_address = map_wr.address;
  assign map_wr_value = map_wr.value;

endmodule
