// Chirp aligner

module hr_aligner
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned NUM_MMIC        = hr_pkg::NumMmic,
    parameter  int unsigned RANGE_LEN_MAX   = hr_pkg::RangeLenMax,
    parameter  int unsigned DEADLINE_WIDTH  = hr_pkg::StampWidth,
    localparam int unsigned ShiftWidth      = 5,
    localparam int unsigned ReadIndexWidth  = 4,
    localparam int unsigned LogPointerWidth = 5
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Contexts and timing pulses
    input ingest_ctx_t [NumContexts-1:0] ctx_info,
    input logic        [NumContexts-1:0] ctx_open_pulse,
    input logic                          chirp_trigger,

    // Fragment streams of the ingress checkers
    input  logic       [NUM_MMIC-1:0]                 frag_valid,
    output logic       [NUM_MMIC-1:0]                 frag_ready,
    input  frag_beat_t [NUM_MMIC-1:0]                 frag_beat,
    input  logic       [NUM_MMIC-1:0][StampWidth-1:0] frag_oldest_stamp,

    // Lane streams
    output logic  [NumLanes-1:0] lane_valid,
    input  logic  [NumLanes-1:0] lane_ready,
    output lane_t [NumLanes-1:0] lane_data,

    // Fragment map writes
    output logic                  map_write_valid,
    output logic                  map_write_buffer,
    output logic [ChirpWidth-1:0] map_write_chirp,
    output logic [   NumMmic-1:0] map_write_bits,
    output logic                  map_limit_valid,
    output logic                  map_limit_buffer,
    output logic [  ChirpWidth:0] map_limit_chirps,

    // Counter pulses
    output logic                                      chirp_closed,
    output logic                                      chirp_missing,
    output logic                                      chirp_empty,
    output logic [     MmicWidth:0]                   missing_count,
    output logic [ContextWidth-1:0]                   chirp_ctx,
    output logic [    NUM_MMIC-1:0]                   late_fragment,
    output logic [    NUM_MMIC-1:0][ContextWidth-1:0] late_ctx,
    output logic                                      ctx_end,
    output logic [ContextWidth-1:0]                   ctx_end_ctx,

    // Arrival offsets of each closed chirp
    input  logic [  ShiftWidth-1:0]                 skew_shift,
    output logic                                    offset_valid,
    output logic [ContextWidth-1:0]                 offset_ctx,
    output logic [    NUM_MMIC-1:0]                 offset_joined,
    output logic [    NUM_MMIC-1:0][StampWidth-1:0] offset,

    // Log and histogram reads
    input  logic [ReadIndexWidth-1:0]                      read_index,
    output logic [      NUM_MMIC-1:0][   ApbDataWidth-1:0] arrival_data,
    output logic [      NUM_MMIC-1:0][   ApbDataWidth-1:0] histogram_data,
    output logic [      NUM_MMIC-1:0][LogPointerWidth-1:0] arrival_pointer
);

  localparam int unsigned MmicPerLane = NUM_MMIC / NumLanes;
  localparam int unsigned WordsPerRx = RANGE_LEN_MAX / WordSamples;
  localparam int unsigned WordWidth = $clog2(WordsPerRx);
  localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + WordWidth;

  // Port to builder
  logic          [   NUM_MMIC-1:0]                                   port_builder_request;
  logic          [   NUM_MMIC-1:0][ ContextWidth-1:0]                port_builder_ctx;
  logic          [   NUM_MMIC-1:0][   ChirpWidth-1:0]                port_builder_chirp;
  logic          [   NUM_MMIC-1:0][   StampWidth-1:0]                port_builder_stamp;
  logic          [   NUM_MMIC-1:0]                                   builder_skew_joined;
  logic          [   NUM_MMIC-1:0][   StampWidth-1:0]                builder_skew_stamps;
  logic          [   NUM_MMIC-1:0]                                   builder_port_grant;
  logic          [   NUM_MMIC-1:0]                                   builder_port_accept;
  logic          [   NUM_MMIC-1:0][    SlotWidth-1:0]                builder_port_slot;
  logic          [   NUM_MMIC-1:0][ Log2LenWidth-1:0]                builder_port_log2_samples;
  logic          [   NUM_MMIC-1:0]                                   port_builder_end;
  logic          [   NUM_MMIC-1:0][    SlotWidth-1:0]                port_builder_end_slot;
  logic          [   NUM_MMIC-1:0]                                   port_builder_end_good;
  logic          [   NUM_MMIC-1:0][   StampWidth-1:0]                port_builder_end_stamp;
  logic          [   NUM_MMIC-1:0]                                   port_builder_ending;
  logic          [   NUM_MMIC-1:0][    SlotWidth-1:0]                port_builder_ending_slot;
  logic          [   NUM_MMIC-1:0][   StampWidth-1:0]                port_builder_oldest;
  logic                                                              builder_close;
  logic          [  SlotWidth-1:0]                                   builder_close_slot;

  // Ring traffic
  logic          [   NUM_MMIC-1:0]                                   port_bank_write;
  logic          [   NUM_MMIC-1:0][BankAddrWidth-1:0]                port_bank_address;
  logic          [   NUM_MMIC-1:0][RingWordWidth-1:0]                port_bank_data;
  logic          [   NUM_MMIC-1:0]                                   lane_bank_read;
  logic          [   NUM_MMIC-1:0][BankAddrWidth-1:0]                lane_bank_address;
  logic          [   NUM_MMIC-1:0]                                   bank_lane_grant;
  logic          [   NUM_MMIC-1:0][RingWordWidth-1:0]                bank_lane_data;
  iq16_t         [   NUM_MMIC-1:0][    RingSlots-1:0][RxPerMmic-1:0] port_lane_mean;

  // Builder to readout to lanes
  logic                                                              builder_readout_valid;
  logic                                                              builder_readout_ready;
  closed_chirp_t                                                     builder_readout_chirp;
  frame_params_t [NumContexts-1:0]                                   builder_readout_params;
  logic                                                              readout_builder_free;
  logic          [  SlotWidth-1:0]                                   readout_builder_free_slot;
  logic          [   NumLanes-1:0]                                   readout_lane_start;
  lane_job_t     [   NumLanes-1:0]                                   readout_lane_job;
  logic          [   NumLanes-1:0]                                   lane_readout_ready;

  // Register the discard
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                                              discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard;
    end
  end

  // Fragment ports and their ring banks
  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_mmic
    hr_aligner_port #(
        .RANGE_LEN_MAX(RANGE_LEN_MAX)
    ) u_port (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .discard                  (discard_q),
        .frag_valid               (frag_valid[mmic]),
        .frag_ready               (frag_ready[mmic]),
        .frag_beat                (frag_beat[mmic]),
        .frag_oldest_stamp        (frag_oldest_stamp[mmic]),
        .port_builder_request_q   (port_builder_request[mmic]),
        .port_builder_ctx_q       (port_builder_ctx[mmic]),
        .port_builder_chirp_q     (port_builder_chirp[mmic]),
        .port_builder_stamp_q     (port_builder_stamp[mmic]),
        .builder_port_grant       (builder_port_grant[mmic]),
        .builder_port_accept      (builder_port_accept[mmic]),
        .builder_port_slot        (builder_port_slot[mmic]),
        .builder_port_log2_samples(builder_port_log2_samples[mmic]),
        .port_builder_end_q       (port_builder_end[mmic]),
        .port_builder_end_slot_q  (port_builder_end_slot[mmic]),
        .port_builder_end_good_q  (port_builder_end_good[mmic]),
        .port_builder_end_stamp_q (port_builder_end_stamp[mmic]),
        .port_builder_ending      (port_builder_ending[mmic]),
        .port_builder_ending_slot (port_builder_ending_slot[mmic]),
        .port_builder_oldest_q    (port_builder_oldest[mmic]),
        .builder_close            (builder_close),
        .builder_close_slot       (builder_close_slot),
        .port_bank_write          (port_bank_write[mmic]),
        .port_bank_address        (port_bank_address[mmic]),
        .port_bank_data           (port_bank_data[mmic]),
        .port_lane_mean_q         (port_lane_mean[mmic])
    );

    hr_aligner_bank #(
        .RANGE_LEN_MAX(RANGE_LEN_MAX)
    ) u_bank (
        .clk              (clk),
        .port_bank_write  (port_bank_write[mmic]),
        .port_bank_address(port_bank_address[mmic]),
        .port_bank_data   (port_bank_data[mmic]),
        .lane_bank_read   (lane_bank_read[mmic]),
        .lane_bank_address(lane_bank_address[mmic]),
        .bank_lane_grant  (bank_lane_grant[mmic]),
        .bank_lane_data   (bank_lane_data[mmic])
    );
  end

  hr_aligner_builder #(
      .NUM_MMIC      (NUM_MMIC),
      .DEADLINE_WIDTH(DEADLINE_WIDTH)
  ) u_builder (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .discard                  (discard_q),
      .ctx_info                 (ctx_info),
      .ctx_open_pulse           (ctx_open_pulse),
      .chirp_trigger            (chirp_trigger),
      .port_builder_request     (port_builder_request),
      .port_builder_ctx         (port_builder_ctx),
      .port_builder_chirp       (port_builder_chirp),
      .port_builder_stamp       (port_builder_stamp),
      .builder_port_grant       (builder_port_grant),
      .builder_port_accept      (builder_port_accept),
      .builder_port_slot        (builder_port_slot),
      .builder_port_log2_samples(builder_port_log2_samples),
      .port_builder_end         (port_builder_end),
      .port_builder_end_slot    (port_builder_end_slot),
      .port_builder_end_good    (port_builder_end_good),
      .port_builder_end_stamp   (port_builder_end_stamp),
      .port_builder_ending      (port_builder_ending),
      .port_builder_ending_slot (port_builder_ending_slot),
      .port_builder_oldest      (port_builder_oldest),
      .builder_close            (builder_close),
      .builder_close_slot       (builder_close_slot),
      .builder_readout_valid    (builder_readout_valid),
      .builder_readout_ready    (builder_readout_ready),
      .builder_readout_chirp    (builder_readout_chirp),
      .builder_readout_params_q (builder_readout_params),
      .readout_builder_free     (readout_builder_free),
      .readout_builder_free_slot(readout_builder_free_slot),
      .map_write_valid_q        (map_write_valid),
      .map_write_buffer_q       (map_write_buffer),
      .map_write_chirp_q        (map_write_chirp),
      .map_write_bits_q         (map_write_bits),
      .map_limit_valid_q        (map_limit_valid),
      .map_limit_buffer_q       (map_limit_buffer),
      .map_limit_chirps_q       (map_limit_chirps),
      .chirp_closed_q           (chirp_closed),
      .chirp_missing_q          (chirp_missing),
      .chirp_empty_q            (chirp_empty),
      .missing_count_q          (missing_count),
      .chirp_ctx_q              (chirp_ctx),
      .late_fragment_q          (late_fragment),
      .late_ctx_q               (late_ctx),
      .close_joined_q           (builder_skew_joined),
      .close_stamps_q           (builder_skew_stamps)
  );

  // Log the arrival offsets of each closed chirp
  hr_aligner_skew #(
      .NUM_MMIC(NUM_MMIC)
  ) u_skew (
      .clk                  (clk),
      .rst_n                (rst_n),
      .close_valid          (chirp_closed),
      .close_ctx            (chirp_ctx),
      .close_chirp          (map_write_chirp),
      .close_joined         (builder_skew_joined),
      .close_stamps         (builder_skew_stamps),
      .skew_shift           (skew_shift),
      .offset_valid_q       (offset_valid),
      .offset_ctx_q         (offset_ctx),
      .offset_joined_q      (offset_joined),
      .offset_q             (offset),
      .read_index           (read_index),
      .arrival_read_data_q  (arrival_data),
      .histogram_read_data_q(histogram_data),
      .arrival_pointer      (arrival_pointer)
  );

  hr_aligner_readout #(
      .NUM_MMIC(NUM_MMIC)
  ) u_readout (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .discard                    (discard_q),
      .builder_readout_valid      (builder_readout_valid),
      .builder_readout_ready      (builder_readout_ready),
      .builder_readout_chirp      (builder_readout_chirp),
      .builder_readout_params     (builder_readout_params),
      .readout_builder_free_q     (readout_builder_free),
      .readout_builder_free_slot_q(readout_builder_free_slot),
      .readout_lane_start         (readout_lane_start),
      .readout_lane_job           (readout_lane_job),
      .lane_readout_ready         (lane_readout_ready),
      .ctx_end_q                  (ctx_end),
      .ctx_end_ctx_q              (ctx_end_ctx)
  );

  // Lanes, each over its own half of the banks
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned FirstMmic = lane * MmicPerLane;

    hr_aligner_lane #(
        .RANGE_LEN_MAX(RANGE_LEN_MAX),
        .NUM_MMIC     (NUM_MMIC),
        .LANE         (lane)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .discard           (discard_q),
        .readout_lane_start(readout_lane_start[lane]),
        .readout_lane_job  (readout_lane_job[lane]),
        .lane_readout_ready(lane_readout_ready[lane]),
        .lane_bank_read    (lane_bank_read[FirstMmic+:MmicPerLane]),
        .lane_bank_address (lane_bank_address[FirstMmic+:MmicPerLane]),
        .bank_lane_grant   (bank_lane_grant[FirstMmic+:MmicPerLane]),
        .bank_lane_data    (bank_lane_data[FirstMmic+:MmicPerLane]),
        .port_lane_mean    (port_lane_mean[FirstMmic+:MmicPerLane]),
        .lane_valid_q      (lane_valid[lane]),
        .lane_ready        (lane_ready[lane]),
        .lane_data_q       (lane_data[lane])
    );
  end

endmodule
