// Top-level event collection testbench top

module hr_top_events_tb
  import hr_pkg::*;
#(
    localparam int unsigned Counters  = 29,
    localparam int unsigned StepWidth = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [        31:0]       records_dropped,
    input  logic [        31:0]       detections_not_forwarded,
    output logic [        31:0]       overflow_count,
    output logic [Counters-1:0][31:0] counter_value
);

  localparam int unsigned CountOverflow = 27;

  logic [Counters-1:0][StepWidth-1:0] counter_step;

  // Drive the overflow counts alone, every other event idle
  hr_top_events #(
      .COUNTERS  (Counters),
      .STEP_WIDTH(StepWidth)
  ) u_events (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cycle_stamp             (),
      .bad_header              ('0),
      .crc_error               ('0),
      .length_error            ('0),
      .sequence_gap            ('0),
      .late_duplicate          ('0),
      .port_event_charged      ('0),
      .port_event_ctx          ('0),
      .chirp_closed            (1'b0),
      .map_write_valid         (1'b0),
      .map_write_buffer        (1'b0),
      .missing_count           ('0),
      .late_fragment           ('0),
      .chirp_missing           (1'b0),
      .chirp_empty             (1'b0),
      .chirp_ctx               ('0),
      .map_write_bits          ('0),
      .late_ctx                ('0),
      .offset_valid            (1'b0),
      .offset_ctx              ('0),
      .offset_joined           ('0),
      .offset                  ('0),
      .ctx_buffer              ('0),
      .ctx_open                ('0),
      .cal_saturation          ('0),
      .flag_event              ('0),
      .flag_adc_event          ('0),
      .conditioner_event_ctx   ('0),
      .range_saturation        ('0),
      .cube_saturation         ('0),
      .cube_saturation_ctx     ('0),
      .doppler_saturation      ('0),
      .angle_saturation        ('0),
      .map_clamp               (1'b0),
      .post_start              (1'b0),
      .post_buffer             (1'b0),
      .records_dropped         (records_dropped),
      .detections_not_forwarded(detections_not_forwarded),
      .tag_open                ('0),
      .write_error_valid       (1'b0),
      .write_error_tag         ('0),
      .write_error_id          ('0),
      .read_error_valid        (1'b0),
      .read_error_id           ('0),
      .frame_done              (1'b0),
      .frame_skipped           (1'b0),
      .desc_refused            (1'b0),
      .abort_done              (1'b0),
      .counter_step            (counter_step),
      .irq_set                 (),
      .frame_status            (),
      .missing_fragments       (),
      .ingest_saturation       (),
      .post_saturation         (),
      .stats_words             ()
  );

  // Count the steps as the register block does
  hr_regs_counters #(
      .COUNTERS  (Counters),
      .STEP_WIDTH(StepWidth)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .counter_step (counter_step),
      .counter_value(counter_value)
  );

  assign overflow_count = counter_value[CountOverflow];

endmodule
