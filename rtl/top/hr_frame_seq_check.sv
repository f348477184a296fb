// Descriptor decode and limit check

module hr_frame_seq_check
  import hr_pkg::*;
#(
    parameter int unsigned RANGE_LEN_MAX    = 1024,
    parameter int unsigned KEPT_BINS_MAX    = 512,
    parameter int unsigned DOPPLER_LEN_MAX  = 256,
    parameter int unsigned TX_MAX           = 12,
    parameter int unsigned AZIMUTH_LEN_MAX  = 128,
    parameter int unsigned MAP_CELLS_MAX    = 65536,
    parameter int unsigned LIST_RECORDS_MAX = 4096
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic  [15:0][ApbDataWidth-1:0] words,
    output desc_t                          desc,
    output logic                           desc_ok_q
);

  localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX);
  localparam int unsigned Log2RangeMax = $clog2(RANGE_LEN_MAX);
  localparam int unsigned Log2AzimuthMax = $clog2(AZIMUTH_LEN_MAX);
  localparam int unsigned TxIndexLimit = 12;
  localparam int unsigned ChirpsLimit = 1024;
  localparam int unsigned ShiftLimit = 8;
  localparam int unsigned AdcLevelLimit = 32768;
  localparam int unsigned GuardRangeLimit = 16;
  localparam int unsigned TrainRangeLimit = 16;
  localparam int unsigned TrainDopplerLog2Limit = 4;
  localparam int unsigned WideWidth = 32;

  logic [ WideWidth-1:0] samples;
  logic [ WideWidth-1:0] chirps;
  logic [ WideWidth-1:0] cells;
  logic [  ChirpWidth:0] raw_end;
  logic [ WideWidth-1:0] doppler_train_span;
  logic [ WideWidth-1:0] doppler_len;
  logic [     TxMax-1:0] tx_index_ok;
  logic                  sizes_ok;
  logic                  fields_ok;

  // Stage 1 results
  logic                  sizes_ok_s1_q;
  logic                  fields_ok_s1_q;
  logic [ChirpWidth+1:0] chirps_s1_q;
  logic                  chirps_small_s1_q;
  logic [ChirpWidth-1:0] raw_first_s1_q;
  logic [  ChirpWidth:0] raw_end_s1_q;

  // Split the words into fields
  always_comb begin
    desc                     = '0;
    desc.tx_count            = words[0][3:0];
    desc.log2_doppler        = words[0][7:4];
    desc.log2_samples        = words[0][11:8];
    desc.kept_bins           = words[0][21:12];
    desc.repeat_last         = words[0][22];
    desc.bank_range_window   = words[0][23];
    desc.bank_rx_cal         = words[0][24];
    desc.bank_doppler_window = words[0][25];
    desc.bank_va_cal         = words[0][26];
    desc.bank_antenna        = words[0][27];
    for (int slot = 0; slot < 8; slot++) begin
      desc.tx_sequence[slot] = words[1][4*slot+:4];
    end
    for (int slot = 8; slot < TxMax; slot++) begin
      desc.tx_sequence[slot] = words[2][4*(slot-8)+:4];
    end
    desc.tag                     = words[2][31:16];
    desc.range_scale             = words[3][9:0];
    desc.range_shift             = words[3][13:10];
    desc.doppler_scale           = words[3][21:14];
    desc.doppler_shift           = words[3][25:22];
    desc.map_shift               = words[3][30:26];
    desc.list_address            = {words[5][7:0], words[4][31:5]};
    desc.list_capacity           = words[5][20:8];
    desc.raw_address             = {words[7][7:0], words[6][31:12]};
    desc.raw_first               = words[7][17:8];
    desc.raw_count               = words[7][22:18];
    desc.chirp_timeout           = words[8][19:0];
    desc.frame_timeout           = words[9][23:0];
    desc.intf_ratio              = words[10][7:0];
    desc.intf_tc                 = words[10][11:8];
    desc.intf_enable             = words[10][12];
    desc.adc_level               = words[10][31:16];
    desc.est_init                = words[11][15:0];
    desc.cfar_guard_range        = words[12][4:0];
    desc.cfar_train_range        = words[12][9:5];
    desc.cfar_rank               = words[12][15:10];
    desc.cfar_guard_doppler      = words[12][18:16];
    desc.cfar_train_doppler_log2 = words[12][21:19];
    desc.cfar_offset_range       = words[13][15:0];
    desc.cfar_offset_doppler     = words[13][31:16];
    desc.log2_azimuth            = words[14][3:0];
    desc.az_scale                = words[14][10:4];
    desc.az_shift                = words[14][14:11];
    desc.el_scale                = words[14][18:15];
    desc.el_shift                = words[14][22:19];
    desc.second_threshold        = words[14][30:23];
    desc.reciprocal              = words[15];
  end

  // Derive the sizes that the limits compare against
  // Shifts run at 32 bits so that no out-of-range length can wrap into range.
  assign samples = WideWidth'(1) << desc.log2_samples;
  assign chirps = WideWidth'(desc.tx_count) << desc.log2_doppler;
  assign cells = WideWidth'(desc.kept_bins) << desc.log2_doppler;
  assign raw_end = (ChirpWidth + 1)'(desc.raw_first) + (ChirpWidth + 1)'(desc.raw_count);
  assign doppler_train_span = 2 * (WideWidth'(desc.cfar_guard_doppler) +
      (WideWidth'(1) << desc.cfar_train_doppler_log2));
  assign doppler_len = WideWidth'(1) << desc.log2_doppler;

  // Check the TX index of every slot in use
  always_comb begin
    for (int slot = 0; slot < TxMax; slot++) begin
      tx_index_ok[slot] = slot >= int'(desc.tx_count) ||
          desc.tx_sequence[slot] < TxWidth'(TxIndexLimit);
    end
  end

  // Check the sizes
  assign sizes_ok = desc.tx_count >= 1 && 32'(desc.tx_count) <= TX_MAX &&
      desc.log2_doppler >= 4 && 32'(desc.log2_doppler) <= Log2DopplerMax &&
      desc.log2_samples >= 4 && 32'(desc.log2_samples) <= Log2RangeMax &&
      desc.kept_bins >= KeptWidth'(GroupBins) && desc.kept_bins[3:0] == '0 &&
      32'(desc.kept_bins) <= KEPT_BINS_MAX && WideWidth'(desc.kept_bins) <= samples &&
      cells <= MAP_CELLS_MAX;

  // Check every other field
  assign fields_ok = &tx_index_ok &&
      32'(desc.range_shift) <= ShiftLimit && 32'(desc.doppler_shift) <= ShiftLimit &&
      desc.list_capacity >= 1 && 32'(desc.list_capacity) <= LIST_RECORDS_MAX &&
      32'(desc.raw_count) <= GroupBins &&
      desc.chirp_timeout != '0 && desc.frame_timeout != '0 &&
      desc.adc_level != '0 && 32'(desc.adc_level) <= AdcLevelLimit &&
      32'(desc.cfar_guard_range) <= GuardRangeLimit &&
      desc.cfar_train_range >= 1 && 32'(desc.cfar_train_range) <= TrainRangeLimit &&
      desc.cfar_rank >= 1 && 32'(desc.cfar_rank) <= 2 * 32'(desc.cfar_train_range) &&
      32'(desc.cfar_train_doppler_log2) <= TrainDopplerLog2Limit &&
      doppler_train_span < doppler_len &&
      desc.log2_azimuth >= 4 && 32'(desc.log2_azimuth) <= Log2AzimuthMax &&
      32'(desc.az_shift) <= ShiftLimit && 32'(desc.el_shift) <= ShiftLimit;

  // Register the partial results, then compare the capture window with the chirp count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sizes_ok_s1_q     <= 1'b0;
      fields_ok_s1_q    <= 1'b0;
      chirps_small_s1_q <= 1'b0;
      chirps_s1_q       <= '0;
      raw_first_s1_q    <= '0;
      raw_end_s1_q      <= '0;
      desc_ok_q         <= 1'b0;
    end else begin
      sizes_ok_s1_q <= sizes_ok;
      fields_ok_s1_q <= fields_ok;
      chirps_small_s1_q <= chirps <= ChirpsLimit;
      chirps_s1_q <= (ChirpWidth + 2)'(chirps);
      raw_first_s1_q <= desc.raw_first;
      raw_end_s1_q <= raw_end;
      desc_ok_q         <= sizes_ok_s1_q && fields_ok_s1_q && chirps_small_s1_q &&
          (ChirpWidth + 2)'(raw_first_s1_q) < chirps_s1_q &&
          (ChirpWidth + 2)'(raw_end_s1_q) <= chirps_s1_q;
    end
  end

endmodule
