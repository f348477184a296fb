// Conditioner lane

module hr_conditioner_lane #(
    parameter int unsigned RANGE_LEN_MAX = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [hr_pkg::NumContexts-1:0] ctx_window_bank,
    input logic [hr_pkg::NumContexts-1:0] ctx_cal_bank,
    input logic [hr_pkg::NumContexts-1:0] ctx_intf_enable,
    input logic [hr_pkg::NumContexts-1:0][7:0] ctx_intf_ratio,
    input logic [hr_pkg::NumContexts-1:0][3:0] ctx_intf_tc,
    input logic [hr_pkg::NumContexts-1:0][15:0] ctx_adc_level,
    input logic [hr_pkg::NumContexts-1:0][15:0] ctx_est_init,

    input  logic          lane_in_valid,
    output logic          lane_in_ready,
    input  hr_pkg::lane_t lane_in,

    output logic          lane_out_valid,
    input  logic          lane_out_ready,
    output hr_pkg::lane_t lane_out,

    output logic cal_saturation,
    output logic [hr_pkg::ContextWidth-1:0] event_ctx,
    output logic flag_event,
    output logic flag_adc_event,

    input  logic                                     table_access_valid,
    output logic                                     table_access_taken,
    input  logic                                     table_access_write,
    input  logic                                     table_access_window,
    input  logic                                     table_access_bank,
    input  logic         [$clog2(RANGE_LEN_MAX)-1:0] table_access_index,
    input  logic         [                     31:0] table_access_data,
    output logic         [                     15:0] window_read_data,
    output hr_pkg::cal_t                             cal_read_data
);

  import hr_pkg::*;

  localparam int unsigned WindowIndexWidth = $clog2(RANGE_LEN_MAX);
  localparam int unsigned WindowDepth = 2 * RANGE_LEN_MAX;
  localparam int unsigned CalDepth = 2 * NumRx;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned CalProductWidth = DiffWidth + 16 + 1;
  localparam int unsigned WindowProductWidth = 2 * SampleWidth;
  localparam int unsigned CmulStages = 3;

  typedef struct packed {
    lane_kind_e kind;
    logic [ContextWidth-1:0] ctx;
    logic [ChirpWidth-1:0] chirp;
    logic [SlotPosWidth-1:0] slot_pos;
    logic [DopplerWidth-1:0] doppler_index;
    logic [RxWidth-1:0] rx;
    logic [SampleIndexWidth-1:0] index;
    logic first;
    logic last;
    logic capture;
  } meta_t;

  // Fields carried past the detector
  typedef struct packed {
    meta_t meta;
    logic signed [SampleWidth-1:0] window;
    logic cal_sat;
  } pass_t;

  logic                                  enable;
  logic                                  accept;
  logic                                  take;

  // Table RAM ports
  logic                                  window_ram_enable;
  logic                                  window_ram_write;
  logic        [$clog2(WindowDepth)-1:0] window_ram_address;
  logic                                  cal_ram_enable;
  logic                                  cal_ram_write;
  logic        [   $clog2(CalDepth)-1:0] cal_ram_address;

  // Pipeline registers
  logic                                  valid_s1;
  lane_t                                 lane_s1;
  logic                                  valid_s2;
  meta_t                                 meta_s2;
  logic signed [          DiffWidth-1:0] x1_re_s2;
  logic signed [          DiffWidth-1:0] x1_im_s2;
  cal_t                                  cal_s2;
  logic signed [        SampleWidth-1:0] window_s2;
  logic        [         CmulStages-1:0] valid_mul;
  meta_t                                 meta_mul           [CmulStages];
  logic signed [        SampleWidth-1:0] window_mul         [CmulStages];
  logic signed [    CalProductWidth-1:0] product_re_s5;
  logic signed [    CalProductWidth-1:0] product_im_s5;
  logic                                  valid_s6;
  meta_t                                 meta_s6;
  logic signed [        SampleWidth-1:0] x2_re_s6;
  logic signed [        SampleWidth-1:0] x2_im_s6;
  logic                                  cal_sat_s6;
  logic signed [        SampleWidth-1:0] window_s6;
  iq16_t                                 x2_s6;
  logic signed [          SampleWidth:0] raw_re;
  logic signed [          SampleWidth:0] raw_im;
  logic signed [          SampleWidth:0] adc_level;
  logic                                  adc;
  logic                                  adc_s2;
  logic        [         CmulStages-1:0] adc_mul;
  logic                                  adc_s6;
  logic                                  detect_valid;
  logic                                  detect_flag;
  logic                                  detect_flag_adc;
  iq16_t                                 detect_x3;
  pass_t                                 detect_pass;
  logic                                  flag_s7;
  logic                                  flag_adc_s7;
  logic                                  flag_s8;
  logic                                  flag_adc_s8;
  logic                                  valid_s7;
  meta_t                                 meta_s7;
  logic signed [ WindowProductWidth-1:0] weighted_re_s7;
  logic signed [ WindowProductWidth-1:0] weighted_im_s7;
  logic                                  cal_sat_s7;
  logic                                  valid_s8;
  meta_t                                 meta_s8;
  logic signed [        SampleWidth-1:0] x4_re_s8;
  logic signed [        SampleWidth-1:0] x4_im_s8;
  logic                                  cal_sat_s8;

  // Rounding results
  logic signed [        SampleWidth-1:0] x2_re;
  logic signed [        SampleWidth-1:0] x2_im;
  logic                                  x2_re_sat;
  logic                                  x2_im_sat;
  logic signed [        SampleWidth-1:0] x4_re;
  logic signed [        SampleWidth-1:0] x4_im;

  // Output skid
  lane_t                                 skid_in;
  logic                                  skid_in_ready;

  // Advance the whole lane only while the output skid has room
  assign enable = skid_in_ready;

  // Give a pending table access the RAM ports for one cycle
  // A read may not take the port while a stalled sample still waits for its RAM data.
  assign table_access_taken = table_access_valid && (table_access_write || enable || !valid_s1);

  // Take and drop every item offered during a flush
  assign lane_in_ready = !table_access_valid && (enable || flush);
  assign take = lane_in_valid && lane_in_ready;
  assign accept = take && !flush;

  // Address the table RAMs
  always_comb begin
    window_ram_enable  = accept;
    window_ram_write   = 1'b0;
    window_ram_address = {ctx_window_bank[lane_in.ctx], lane_in.index[WindowIndexWidth-1:0]};
    cal_ram_enable     = accept;
    cal_ram_write      = 1'b0;
    cal_ram_address    = {ctx_cal_bank[lane_in.ctx], lane_in.rx};
    // A write leaves the other RAM alone, because its read data may belong to a stalled sample
    if (table_access_taken) begin
      window_ram_enable  = table_access_window || !table_access_write;
      window_ram_write   = table_access_write && table_access_window;
      window_ram_address = {table_access_bank, table_access_index};
      cal_ram_enable     = !table_access_window || !table_access_write;
      cal_ram_write      = table_access_write && !table_access_window;
      cal_ram_address    = {table_access_bank, table_access_index[RxWidth-1:0]};
    end
  end

  hr_ram_sp #(
      .WIDTH(SampleWidth),
      .DEPTH(WindowDepth)
  ) u_window_ram (
      .clk         (clk),
      .enable      (window_ram_enable),
      .write_enable(window_ram_write),
      .address     (window_ram_address),
      .write_data  (table_access_data[SampleWidth-1:0]),
      .read_data   (window_read_data)
  );

  hr_ram_sp #(
      .WIDTH($bits(cal_t)),
      .DEPTH(CalDepth)
  ) u_cal_ram (
      .clk         (clk),
      .enable      (cal_ram_enable),
      .write_enable(cal_ram_write),
      .address     (cal_ram_address),
      .write_data  (table_access_data),
      .read_data   (cal_read_data)
  );

  // Track valid samples through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_mul <= '0;
      valid_s6  <= 1'b0;
      valid_s7  <= 1'b0;
      valid_s8  <= 1'b0;
    end else if (flush) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_mul <= '0;
      valid_s6  <= 1'b0;
      valid_s7  <= 1'b0;
      valid_s8  <= 1'b0;
    end else if (enable) begin
      valid_s1  <= accept;
      valid_s2  <= valid_s1;
      valid_mul <= {valid_mul[CmulStages-2:0], valid_s2};
      valid_s6  <= valid_mul[CmulStages-1];
      valid_s7  <= detect_valid;
      valid_s8  <= valid_s7;
    end
  end

  // Capture the input sample
  always_ff @(posedge clk) begin
    if (accept) begin
      lane_s1 <= lane_in;
    end
  end

  // Check the raw parts against the ADC level of the context
  assign raw_re = (SampleWidth + 1)'(lane_s1.sample.i);
  assign raw_im = (SampleWidth + 1)'(lane_s1.sample.q);
  assign adc_level = $signed({1'b0, ctx_adc_level[lane_s1.ctx]});
  assign adc = (raw_re >= adc_level) || (raw_re <= -adc_level) || (raw_im >= adc_level) ||
      (raw_im <= -adc_level);

  // Remove the DC mean and register the table words
  always_ff @(posedge clk) begin
    if (enable && valid_s1) begin
      meta_s2.kind          <= lane_s1.kind;
      meta_s2.ctx           <= lane_s1.ctx;
      meta_s2.chirp         <= lane_s1.chirp;
      meta_s2.slot_pos      <= lane_s1.slot_pos;
      meta_s2.doppler_index <= lane_s1.doppler_index;
      meta_s2.rx            <= lane_s1.rx;
      meta_s2.index         <= lane_s1.index;
      meta_s2.first         <= lane_s1.first;
      meta_s2.last          <= lane_s1.last;
      meta_s2.capture       <= lane_s1.capture;
      x1_re_s2              <= DiffWidth'(lane_s1.sample.i) - DiffWidth'(lane_s1.dc_mean.i);
      x1_im_s2              <= DiffWidth'(lane_s1.sample.q) - DiffWidth'(lane_s1.dc_mean.q);
      cal_s2                <= cal_read_data;
      window_s2             <= window_read_data;
      adc_s2                <= adc;
    end
  end

  // Multiply by the RX calibration
  hr_cmul3 #(
      .A_WIDTH(DiffWidth),
      .B_WIDTH(16)
  ) u_cal_mul (
      .clk       (clk),
      .enable    (enable),
      .a_re      (x1_re_s2),
      .a_im      (x1_im_s2),
      .b_re      (cal_s2.re),
      .b_im      (cal_s2.im),
      .product_re(product_re_s5),
      .product_im(product_im_s5)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      meta_mul[0]   <= meta_s2;
      window_mul[0] <= window_s2;
      adc_mul       <= {adc_mul[CmulStages-2:0], adc_s2};
      for (int stage = 1; stage < CmulStages; stage++) begin
        meta_mul[stage]   <= meta_mul[stage-1];
        window_mul[stage] <= window_mul[stage-1];
      end
    end
  end

  // Round the calibrated sample to 16 bits
  hr_round_sat #(
      .IN_WIDTH   (CalProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_cal_round_re (
      .value_in (product_re_s5),
      .shift    (4'(CalFracBits)),
      .value_out(x2_re),
      .saturated(x2_re_sat)
  );

  hr_round_sat #(
      .IN_WIDTH   (CalProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_cal_round_im (
      .value_in (product_im_s5),
      .shift    (4'(CalFracBits)),
      .value_out(x2_im),
      .saturated(x2_im_sat)
  );

  always_ff @(posedge clk) begin
    if (enable && valid_mul[CmulStages-1]) begin
      meta_s6    <= meta_mul[CmulStages-1];
      window_s6  <= window_mul[CmulStages-1];
      adc_s6     <= adc_mul[CmulStages-1];
      x2_re_s6   <= x2_re;
      x2_im_s6   <= x2_im;
      cal_sat_s6 <= x2_re_sat || x2_im_sat;
    end
  end

  // Flag interference, zero the flagged samples and taper their neighbours
  assign x2_s6.i = x2_re_s6;
  assign x2_s6.q = x2_im_s6;

  hr_conditioner_detect #(
      .PASS_WIDTH($bits(pass_t))
  ) u_detect (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .flush       (flush),
      .ctx_enable  (ctx_intf_enable),
      .ctx_ratio   (ctx_intf_ratio),
      .ctx_tc      (ctx_intf_tc),
      .ctx_est_init(ctx_est_init),
      .in_valid    (valid_s6),
      .in_sample   (meta_s6.kind == LaneSample),
      .in_first    (meta_s6.first),
      .in_last     (meta_s6.last),
      .in_ctx      (meta_s6.ctx),
      .in_adc      (adc_s6),
      .in_x2       (x2_s6),
      .in_pass     ({meta_s6, window_s6, cal_sat_s6}),
      .out_valid   (detect_valid),
      .out_flag    (detect_flag),
      .out_flag_adc(detect_flag_adc),
      .out_x3      (detect_x3),
      .out_pass    (detect_pass)
  );

  // Apply the range window
  always_ff @(posedge clk) begin
    if (enable && detect_valid) begin
      meta_s7        <= detect_pass.meta;
      cal_sat_s7     <= detect_pass.cal_sat;
      flag_s7        <= detect_flag;
      flag_adc_s7    <= detect_flag_adc;
      weighted_re_s7 <= detect_x3.i * detect_pass.window;
      weighted_im_s7 <= detect_x3.q * detect_pass.window;
    end
  end

  // The window step raises no saturation event, so its flags stay open
  /* verilator lint_off PINCONNECTEMPTY */
  hr_round_sat #(
      .IN_WIDTH   (WindowProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_window_round_re (
      .value_in (weighted_re_s7),
      .shift    (4'(WindowFracBits)),
      .value_out(x4_re),
      .saturated()
  );

  hr_round_sat #(
      .IN_WIDTH   (WindowProductWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_window_round_im (
      .value_in (weighted_im_s7),
      .shift    (4'(WindowFracBits)),
      .value_out(x4_im),
      .saturated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (enable && valid_s7) begin
      meta_s8    <= meta_s7;
      cal_sat_s8 <= cal_sat_s7;
      flag_s8    <= flag_s7;
      flag_adc_s8 <= flag_adc_s7;
      x4_re_s8   <= x4_re;
      x4_im_s8   <= x4_im;
    end
  end

  // Pulse calibration events as samples leave, the window raises none
  assign cal_saturation = enable && valid_s8 && (meta_s8.kind == LaneSample) && cal_sat_s8;
  assign event_ctx = meta_s8.ctx;
  assign flag_event = enable && valid_s8 && (meta_s8.kind == LaneSample) && flag_s8;
  assign flag_adc_event = enable && valid_s8 && (meta_s8.kind == LaneSample) && flag_adc_s8;

  // Hand the conditioned sample to the output skid
  always_comb begin
    skid_in.kind          = meta_s8.kind;
    skid_in.ctx           = meta_s8.ctx;
    skid_in.chirp         = meta_s8.chirp;
    skid_in.slot_pos      = meta_s8.slot_pos;
    skid_in.doppler_index = meta_s8.doppler_index;
    skid_in.rx            = meta_s8.rx;
    skid_in.index         = meta_s8.index;
    skid_in.first         = meta_s8.first;
    skid_in.last          = meta_s8.last;
    skid_in.capture       = meta_s8.capture;
    skid_in.dc_mean       = '0;
    skid_in.sample.i      = x4_re_s8;
    skid_in.sample.q      = x4_im_s8;
  end

  hr_skid #(
      .WIDTH($bits(lane_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s8),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(lane_out_valid),
      .out_ready(lane_out_ready),
      .out_data (lane_out)
  );

endmodule
