// Range FFT path

module hr_range_fft_path #(
    parameter int unsigned LOG2_MAX = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [hr_pkg::NumContexts-1:0][hr_pkg::Log2LenWidth-1:0] ctx_log2_samples,
    input logic [hr_pkg::NumContexts-1:0][            LOG2_MAX-1:0] ctx_range_scale,

    input  logic          lane_in_valid,
    output logic          lane_in_ready,
    // Index, capture flag and DC mean end at the conditioner
    /* verilator lint_off UNUSEDSIGNAL */
    input  hr_pkg::lane_t lane_in,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic               range_out_valid,
    input  logic               range_out_ready,
    output hr_pkg::range_out_t range_out,

    output logic [hr_pkg::NumContexts-1:0][3:0] sat_event_count,
    output logic                                idle
);

  import hr_pkg::*;

  localparam int unsigned CountWidth = 6;
  localparam int unsigned MarkerDepth = 4;

  // Channel identity carried through the core as its tag
  typedef struct packed {
    logic [ContextWidth-1:0] ctx;
    logic [ChirpWidth-1:0] chirp;
    logic [SlotPosWidth-1:0] slot_pos;
    logic [DopplerWidth-1:0] doppler_index;
    logic [RxWidth-1:0] rx;
  } channel_t;

  // Marker waiting for the transforms that came before it
  typedef struct packed {
    lane_kind_e kind;
    channel_t channel;
    logic [CountWidth-1:0] transforms_before;
  } marker_t;

  localparam int unsigned ChannelTagWidth = $bits(channel_t);

  logic                                        path_in_ready;
  logic                                        path_out_valid;
  logic                                        enable;
  logic                                        in_is_sample;
  logic                                        core_in_ready;
  logic                                        sample_accept;
  channel_t                                    in_channel;
  cplx24_t                                     core_in_data;

  logic                                        core_out_valid;
  logic                                        core_out_first;
  logic                                        core_out_last;
  logic       [             LOG2_MAX-1:0]      core_out_bin;
  cplx24_t                                     core_out_data;
  channel_t                                    core_out_channel;
  logic       [          NumContexts-1:0][3:0] core_sat_count;

  logic       [           CountWidth-1:0]      started_q;
  logic       [           CountWidth-1:0]      finished_q;

  logic                                        marker_push_ready;
  logic                                        marker_head_valid;
  marker_t                                     marker_push;
  marker_t                                     marker_head;
  logic                                        marker_due;
  logic                                        marker_pop;
  // Markers wait for room in their queue, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(MarkerDepth+1)-1:0]      marker_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                        skid_in_valid;
  logic                                        skid_in_ready;
  range_out_t                                  skid_in;

  // Clear the path while a flush runs, and take and drop every beat offered meanwhile
  assign lane_in_ready = path_in_ready || flush;
  assign range_out_valid = path_out_valid && !flush;

  assign in_is_sample = (lane_in.kind == LaneSample);
  assign in_channel.ctx = lane_in.ctx;
  assign in_channel.chirp = lane_in.chirp;
  assign in_channel.slot_pos = lane_in.slot_pos;
  assign in_channel.doppler_index = lane_in.doppler_index;
  assign in_channel.rx = lane_in.rx;
  assign core_in_data.re = FftDataWidth'(lane_in.sample.i);
  assign core_in_data.im = FftDataWidth'(lane_in.sample.q);

  // Hold the core for a due marker and for a full output skid
  assign marker_due = marker_head_valid && (marker_head.transforms_before == finished_q);
  assign enable = skid_in_ready && !marker_due;

  // Route samples into the core and markers into the marker queue
  assign path_in_ready = in_is_sample ? (core_in_ready && enable) : marker_push_ready;
  assign sample_accept = lane_in_valid && in_is_sample && core_in_ready && enable;

  hr_fft_sdf #(
      .LOG2_MAX (LOG2_MAX),
      .TAG_WIDTH(ChannelTagWidth),
      .CONTEXTS (NumContexts)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (flush),
      .enable         (enable),
      .cfg_log2_len   (ctx_log2_samples[lane_in.ctx]),
      .cfg_scale      (ctx_range_scale[lane_in.ctx]),
      .in_valid       (lane_in_valid && in_is_sample),
      .in_ready       (core_in_ready),
      .in_first       (lane_in.first),
      .in_data        (core_in_data),
      .in_tag         (in_channel),
      .in_context     (lane_in.ctx),
      .out_valid      (core_out_valid),
      .out_first      (core_out_first),
      .out_last       (core_out_last),
      .out_bin        (core_out_bin),
      .out_data       (core_out_data),
      .out_tag        (core_out_channel),
      .sat_event_count(core_sat_count)
  );

  // Report core events only in cycles where the core advances
  assign sat_event_count = enable ? core_sat_count : '0;

  // Count transforms in and out to place markers between them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= '0;
      finished_q <= '0;
    end else if (flush) begin
      started_q  <= '0;
      finished_q <= '0;
    end else begin
      if (sample_accept && lane_in.first) begin
        started_q <= started_q + 1'b1;
      end
      if (enable && core_out_valid && core_out_last) begin
        finished_q <= finished_q + 1'b1;
      end
    end
  end

  assign marker_push.kind = lane_in.kind;
  assign marker_push.channel = in_channel;
  assign marker_push.transforms_before = started_q;

  hr_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(MarkerDepth)
  ) u_marker_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(lane_in_valid && !in_is_sample),
      .push_ready(marker_push_ready),
      .push_data (marker_push),
      .pop_valid (marker_head_valid),
      .pop_ready (marker_pop),
      .pop_data  (marker_head),
      .fill_count(marker_fill)
  );

  assign marker_pop = marker_due && skid_in_ready;

  // Merge markers and core outputs in order
  always_comb begin
    skid_in_valid = marker_pop || (enable && core_out_valid);
    if (marker_due) begin
      skid_in.kind          = marker_head.kind;
      skid_in.ctx           = marker_head.channel.ctx;
      skid_in.chirp         = marker_head.channel.chirp;
      skid_in.slot_pos      = marker_head.channel.slot_pos;
      skid_in.doppler_index = marker_head.channel.doppler_index;
      skid_in.rx            = marker_head.channel.rx;
      skid_in.bin           = '0;
      skid_in.first         = 1'b0;
      skid_in.last          = 1'b0;
      skid_in.value         = '0;
    end else begin
      skid_in.kind          = LaneSample;
      skid_in.ctx           = core_out_channel.ctx;
      skid_in.chirp         = core_out_channel.chirp;
      skid_in.slot_pos      = core_out_channel.slot_pos;
      skid_in.doppler_index = core_out_channel.doppler_index;
      skid_in.rx            = core_out_channel.rx;
      skid_in.bin           = SampleIndexWidth'(core_out_bin);
      skid_in.first         = core_out_first;
      skid_in.last          = core_out_last;
      skid_in.value         = core_out_data;
    end
  end

  hr_skid #(
      .WIDTH($bits(range_out_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(path_out_valid),
      .out_ready(range_out_ready),
      .out_data (range_out)
  );

  // Report an empty path, with no transform in the core, no marker and no output waiting
  assign idle = started_q == finished_q && !marker_head_valid && !path_out_valid;

endmodule
