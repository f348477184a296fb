// Raw capture lane

module hr_cube_writer_raw_lane
  import hr_pkg::*;
  import hr_cube_writer_raw_pkg::*;
#(
    parameter  int unsigned LANE           = 0,
    localparam int unsigned EntryFillWidth = $clog2(RawEntryDepth + 1),
    localparam int unsigned BeatFillWidth  = $clog2(RawDataDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input ingest_ctx_t [NumContexts-1:0]                  ctx_info,
    input logic        [NumContexts-1:0][RawCaptures-1:0] ctx_truncated,

    // Readout lane tap
    input logic  tap_valid,
    input lane_t tap,

    // Lane queues for the issue stage, bursts with their beats and zero rows apart
    output logic                            data_valid,
    input  logic                            data_pop,
    output raw_entry_t                      data_entry,
    output logic       [EntryFillWidth-1:0] data_fill,
    output logic                            zero_valid,
    input  logic                            zero_pop,
    output raw_entry_t                      zero_entry,
    output logic       [EntryFillWidth-1:0] zero_fill,
    output logic                            beat_valid,
    input  logic                            beat_pop,
    output logic       [  AxiDataWidth-1:0] beat_data,
    output logic       [ BeatFillWidth-1:0] beat_fill,

    // Captures ended early, for the chirp left behind and for the chirp of the item
    output logic                       finish_truncate,
    output logic [   ContextWidth-1:0] finish_truncate_ctx,
    output logic [RawCaptureWidth-1:0] finish_truncate_capture,
    output logic                       item_truncate,
    output logic [   ContextWidth-1:0] item_truncate_ctx,
    output logic [RawCaptureWidth-1:0] item_truncate_capture
);

  localparam int unsigned BeatSamples = AxiDataWidth / 32;
  localparam int unsigned PositionWidth = $clog2(BeatSamples);
  localparam int unsigned BurstOffsetWidth = $clog2(RawBurstSamples);
  localparam int unsigned RowSelectWidth = $clog2(RxPerLane);
  localparam int unsigned OffsetWidth = RowSelectWidth + SampleIndexWidth;
  localparam int unsigned RegionWidth = RawCaptureWidth + $clog2(NumRx) + SampleIndexWidth + 2;

  // Item taken from the tap
  logic                               valid_s1;
  // The DC mean, first and last flags are not needed for the raw rows
  /* verilator lint_off UNUSEDSIGNAL */
  lane_t                              item_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               active;
  logic                               is_sample;
  logic                               is_eof;
  logic       [  RawCaptureWidth-1:0] capture;
  logic       [      OffsetWidth-1:0] offset;
  logic       [     Log2LenWidth-1:0] log2_samples;
  logic       [      RegionWidth-1:0] region_offset;
  // A lane region starts on a burst boundary
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     AxiAddrWidth-1:0] region_base;
  /* verilator lint_on UNUSEDSIGNAL */

  // Chirp in capture on this lane
  logic                               chirp_valid_q;
  logic       [     ContextWidth-1:0] chirp_ctx_q;
  logic       [       ChirpWidth-1:0] chirp_number_q;
  logic       [  RawCaptureWidth-1:0] chirp_capture_q;
  logic       [     Log2LenWidth-1:0] chirp_log2_q;
  logic       [RawBurstAddrWidth-1:0] chirp_base_q;
  logic       [                  1:0] chirp_seen_q;
  logic                               in_chirp;
  logic                               start;
  logic                               finish;

  // Bursts and beats
  logic                               burst_open_q;
  logic                               burst_first;
  logic                               burst_room;
  logic                               burst_take;
  logic                               write_sample;
  logic       [                 31:0] held_q          [BeatSamples-1];
  logic                               beat_push;
  logic       [     AxiDataWidth-1:0] beat_push_data;
  logic                               zero_needed;
  logic                               zero_push;
  logic                               data_push;
  logic                               eof_push;
  raw_entry_t                         data_push_entry;
  raw_entry_t                         zero_push_entry;
  // Room is reserved ahead of every push, so the queues never refuse one
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               beat_push_ready;
  logic                               data_push_ready;
  logic                               zero_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the tap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= tap_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid) begin
      item_s1 <= tap;
    end
  end

  // Place the item in the lane's rows of its capture
  assign active = valid_s1 && !flush;
  assign is_sample = item_s1.kind == LaneSample;
  assign is_eof = item_s1.kind == LaneEndFrame;
  assign capture = RawCaptureWidth'(item_s1.chirp - ctx_info[item_s1.ctx].desc.raw_first);
  assign log2_samples = ctx_info[item_s1.ctx].desc.log2_samples;
  assign offset = (OffsetWidth'(item_s1.rx[RowSelectWidth-1:0]) << log2_samples) |
      OffsetWidth'(item_s1.index);
  assign region_offset = RegionWidth'({capture, 1'(LANE), 3'b000}) << (log2_samples + 4'd2);
  assign region_base = {ctx_info[item_s1.ctx].desc.raw_address, 12'h000} +
      AxiAddrWidth'(region_offset);

  // Follow the chirp in capture and leave it at the first item of another one
  assign in_chirp = chirp_valid_q && is_sample && (item_s1.chirp == chirp_number_q) &&
      (item_s1.ctx == chirp_ctx_q);
  assign finish = active && chirp_valid_q && !in_chirp;
  assign start = active && item_s1.capture && !is_eof && !in_chirp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_valid_q <= 1'b0;
    end else if (flush) begin
      chirp_valid_q <= 1'b0;
    end else if (start) begin
      chirp_valid_q <= 1'b1;
    end else if (finish) begin
      chirp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      chirp_ctx_q     <= item_s1.ctx;
      chirp_number_q  <= item_s1.chirp;
      chirp_capture_q <= capture;
      chirp_log2_q    <= log2_samples;
      chirp_base_q    <= region_base[AxiAddrWidth-1:RawBurstAddrLsb];
      chirp_seen_q    <= is_sample ? 2'(1 << item_s1.rx[RowSelectWidth-1]) : 2'b00;
    end else if (active && in_chirp) begin
      chirp_seen_q[item_s1.rx[RowSelectWidth-1]] <= 1'b1;
    end
  end

  // Reserve a whole burst at its first sample, or end the capture of the chirp
  assign burst_first = active && is_sample && item_s1.capture &&
      (offset[BurstOffsetWidth-1:0] == '0);
  assign burst_room = (beat_fill <= BeatFillWidth'(RawDataDepth - RawBurstBeats)) &&
      (data_fill < EntryFillWidth'(RawEntryLimit));
  assign burst_take = burst_first && !ctx_truncated[item_s1.ctx][capture] && burst_room;

  assign item_truncate = burst_first && !ctx_truncated[item_s1.ctx][capture] && !burst_room;
  assign item_truncate_ctx = item_s1.ctx;
  assign item_truncate_capture = capture;

  assign write_sample = burst_take ||
      (active && is_sample && burst_open_q && (offset[BurstOffsetWidth-1:0] != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
    end else if (flush) begin
      burst_open_q <= 1'b0;
    end else if (burst_first) begin
      burst_open_q <= burst_take;
    end else if (write_sample && (offset[BurstOffsetWidth-1:0] == '1)) begin
      burst_open_q <= 1'b0;
    end
  end

  // Gather eight samples into a beat, sample 0 in the low word
  always_ff @(posedge clk) begin
    for (int position = 0; position < BeatSamples - 1; position++) begin
      if (write_sample && (offset[PositionWidth-1:0] == PositionWidth'(position))) begin
        held_q[position] <= item_s1.sample;
      end
    end
  end

  assign beat_push = write_sample && (offset[PositionWidth-1:0] == '1);

  always_comb begin
    for (int position = 0; position < BeatSamples - 1; position++) begin
      beat_push_data[32*position+:32] = held_q[position];
    end
    beat_push_data[AxiDataWidth-32+:32] = item_s1.sample;
  end

  hr_fifo #(
      .WIDTH(AxiDataWidth),
      .DEPTH(RawDataDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(beat_push),
      .push_ready(beat_push_ready),
      .push_data (beat_push_data),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_data),
      .fill_count(beat_fill)
  );

  // Queue a burst after its last sample, and the zero rows of a chirp once the lane has left it
  // A frame end enters both queues, so that it follows every burst and zero row of its frame.
  assign data_push = write_sample && (offset[BurstOffsetWidth-1:0] == '1);
  assign zero_needed = finish && !ctx_truncated[chirp_ctx_q][chirp_capture_q] &&
      (chirp_seen_q != 2'b11);
  assign zero_push = zero_needed && (zero_fill < EntryFillWidth'(RawEntryLimit));
  assign eof_push = active && is_eof;

  assign finish_truncate = zero_needed && !zero_push;
  assign finish_truncate_ctx = chirp_ctx_q;
  assign finish_truncate_capture = chirp_capture_q;

  always_comb begin
    data_push_entry = '0;
    data_push_entry.data = data_push;
    data_push_entry.eof = eof_push;
    data_push_entry.buffer = ctx_info[item_s1.ctx].cube_tag == TagCubeB;
    data_push_entry.log2_samples = chirp_log2_q;
    data_push_entry.address      = chirp_base_q +
        RawBurstAddrWidth'(offset[OffsetWidth-1:BurstOffsetWidth]);
    zero_push_entry = '0;
    zero_push_entry.zero = zero_push ? ~chirp_seen_q : 2'b00;
    zero_push_entry.eof = eof_push;
    zero_push_entry.buffer = zero_push ? ctx_info[chirp_ctx_q].cube_tag == TagCubeB :
        data_push_entry.buffer;
    zero_push_entry.log2_samples = chirp_log2_q;
    zero_push_entry.address = chirp_base_q;
  end

  hr_fifo #(
      .WIDTH($bits(raw_entry_t)),
      .DEPTH(RawEntryDepth)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(data_push || eof_push),
      .push_ready(data_push_ready),
      .push_data (data_push_entry),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_entry),
      .fill_count(data_fill)
  );

  hr_fifo #(
      .WIDTH($bits(raw_entry_t)),
      .DEPTH(RawEntryDepth)
  ) u_zero_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(zero_push || eof_push),
      .push_ready(zero_push_ready),
      .push_data (zero_push_entry),
      .pop_valid (zero_valid),
      .pop_ready (zero_pop),
      .pop_data  (zero_entry),
      .fill_count(zero_fill)
  );

endmodule
