// Hatchel-RSP shared types

package hr_pkg;

  // Sample and arithmetic widths
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned FftDataWidth = 24;
  localparam int unsigned TwiddleWidth = 18;
  localparam int unsigned TwiddleFracBits = 16;
  localparam int unsigned CalFracBits = 14;
  localparam int unsigned WindowFracBits = 15;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned Log2Width = 16;
  localparam int unsigned Log2FracBits = 11;
  localparam int unsigned SnrWidth = 16;

  // Full-build maximum sizes
  localparam int unsigned NumMmic = 4;
  localparam int unsigned RxPerMmic = 4;
  localparam int unsigned NumRx = NumMmic * RxPerMmic;
  localparam int unsigned RxPerLane = NumRx / 2;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned RangeLenMax = 1024;
  localparam int unsigned KeptBinsMax = 512;
  localparam int unsigned DopplerLenMax = 256;
  localparam int unsigned TxMax = 12;
  localparam int unsigned ChirpsMax = 1024;
  localparam int unsigned VirtChanMax = TxMax * NumRx;
  localparam int unsigned AzimuthLenMax = 128;
  localparam int unsigned ElevationLen = 16;
  localparam int unsigned MapCellsMax = 65536;
  localparam int unsigned ListRecordsMax = 4096;
  localparam int unsigned GroupBins = 16;
  localparam int unsigned GroupsMax = KeptBinsMax / GroupBins;
  localparam int unsigned RingSlots = 3;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned RingEntries = 4;

  // Index widths
  localparam int unsigned MmicWidth = $clog2(NumMmic);
  localparam int unsigned RxWidth = $clog2(NumRx);
  localparam int unsigned SampleIndexWidth = $clog2(RangeLenMax);
  localparam int unsigned Log2LenWidth = 4;
  localparam int unsigned ChirpWidth = $clog2(ChirpsMax);
  localparam int unsigned TxWidth = 4;
  localparam int unsigned SlotPosWidth = 4;
  localparam int unsigned DopplerWidth = $clog2(DopplerLenMax);
  localparam int unsigned KeptWidth = $clog2(KeptBinsMax) + 1;
  localparam int unsigned BinWidth = $clog2(KeptBinsMax);
  localparam int unsigned GroupWidth = $clog2(GroupsMax);
  localparam int unsigned VirtChanWidth = $clog2(VirtChanMax);
  localparam int unsigned AzimuthWidth = $clog2(AzimuthLenMax);
  localparam int unsigned ElevationWidth = $clog2(ElevationLen);
  localparam int unsigned MapAddrWidth = $clog2(MapCellsMax);
  localparam int unsigned ListCountWidth = $clog2(ListRecordsMax) + 1;
  localparam int unsigned FrameNumberWidth = 16;
  localparam int unsigned ContextWidth = 1;
  localparam int unsigned StampWidth = 32;
  localparam int unsigned StatsWords = 64;
  localparam int unsigned StatsBits = StatsWords * 32;

  // Bus widths
  localparam int unsigned StreamWidth = 128;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned MaxBurstBeats = 64;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned MaxReadsOutstanding = 64;
  localparam int unsigned MaxWritesOutstanding = 32;

  // Fragment framing
  localparam logic [31:0] SyncWord = 32'h4852_5346;

  // Register constants
  localparam logic [31:0] BlockId = 32'h4852_5350;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;
  localparam logic [31:0] HeaderMagic = 32'h4852_4448;

  // AXI IDs per requester
  localparam logic [AxiIdWidth-1:0] IdCubeWriter = 4'd0;
  localparam logic [AxiIdWidth-1:0] IdRawCapture = 4'd1;
  localparam logic [AxiIdWidth-1:0] IdDoppler = 4'd2;
  localparam logic [AxiIdWidth-1:0] IdAngle = 4'd3;
  localparam logic [AxiIdWidth-1:0] IdReport = 4'd4;

  // Write tags
  localparam int unsigned TagWidth = 6;
  localparam int unsigned NumTags = 5 + GroupsMax;
  localparam logic [TagWidth-1:0] TagCubeA = 6'd0;
  localparam logic [TagWidth-1:0] TagCubeB = 6'd1;
  localparam logic [TagWidth-1:0] TagRawA = 6'd2;
  localparam logic [TagWidth-1:0] TagRawB = 6'd3;
  localparam logic [TagWidth-1:0] TagReport = 6'd4;
  localparam logic [TagWidth-1:0] TagGroupBase = 6'd5;

  // Complex sample, I in the low half
  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } iq16_t;

  // FFT datapath value, real part in the low half
  typedef struct packed {
    logic signed [FftDataWidth-1:0] im;
    logic signed [FftDataWidth-1:0] re;
  } cplx24_t;

  // Twiddle factor, Q1.16
  typedef struct packed {
    logic signed [TwiddleWidth-1:0] im;
    logic signed [TwiddleWidth-1:0] re;
  } twiddle_t;

  // Calibration coefficient, Q2.14
  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } cal_t;

  // Buffer owners
  typedef enum logic [1:0] {
    OwnerFree   = 2'd0,
    OwnerIngest = 2'd1,
    OwnerPost   = 2'd2
  } owner_e;

  // Decoded frame descriptor
  typedef struct packed {
    logic [TxWidth-1:0] tx_count;
    logic [Log2LenWidth-1:0] log2_doppler;
    logic [Log2LenWidth-1:0] log2_samples;
    logic [KeptWidth-1:0] kept_bins;
    logic repeat_last;
    logic bank_range_window;
    logic bank_rx_cal;
    logic bank_doppler_window;
    logic bank_va_cal;
    logic bank_antenna;
    logic [TxMax-1:0][TxWidth-1:0] tx_sequence;
    logic [9:0] range_scale;
    logic [3:0] range_shift;
    logic [7:0] doppler_scale;
    logic [3:0] doppler_shift;
    logic [4:0] map_shift;
    logic [AxiAddrWidth-1:5] list_address;
    logic [ListCountWidth-1:0] list_capacity;
    logic [AxiAddrWidth-1:12] raw_address;
    logic [ChirpWidth-1:0] raw_first;
    logic [4:0] raw_count;
    logic [19:0] chirp_timeout;
    logic [23:0] frame_timeout;
    logic [7:0] intf_ratio;
    logic [3:0] intf_tc;
    logic intf_enable;
    logic [15:0] adc_level;
    logic [15:0] est_init;
    logic [4:0] cfar_guard_range;
    logic [4:0] cfar_train_range;
    logic [5:0] cfar_rank;
    logic [2:0] cfar_guard_doppler;
    logic [2:0] cfar_train_doppler_log2;
    logic [15:0] cfar_offset_range;
    logic [15:0] cfar_offset_doppler;
    logic [Log2LenWidth-1:0] log2_azimuth;
    logic [6:0] az_scale;
    logic [3:0] az_shift;
    logic [3:0] el_scale;
    logic [3:0] el_shift;
    logic [7:0] second_threshold;
    logic [31:0] reciprocal;
    logic [15:0] tag;
  } desc_t;

  // Ingest context as seen by the ingest units
  typedef struct packed {
    logic open;
    logic [FrameNumberWidth-1:0] frame_number;
    logic [ChirpWidth:0] trigger_count;
    logic [AxiAddrWidth-1:12] cube_base;
    logic [TagWidth-1:0] cube_tag;
    desc_t desc;
  } ingest_ctx_t;

  // Checked fragment beat, ingress to aligner
  typedef enum logic [1:0] {
    BeatHeader  = 2'd0,
    BeatPayload = 2'd1,
    BeatTrailer = 2'd2
  } beat_kind_e;

  typedef struct packed {
    logic [StampWidth-1:0] stamp;
    beat_kind_e kind;
    logic [ContextWidth-1:0] ctx;
    logic [ChirpWidth-1:0] chirp;
    logic good;
    logic [StreamWidth-1:0] data;
  } frag_beat_t;

  // Lane stream, aligner to conditioner to range FFT
  typedef enum logic [1:0] {
    LaneSample   = 2'd0,
    LaneEmpty    = 2'd1,
    LaneEndFrame = 2'd2
  } lane_kind_e;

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
    iq16_t dc_mean;
    iq16_t sample;
  } lane_t;

  // Range FFT output, natural bin per value
  typedef struct packed {
    lane_kind_e kind;
    logic [ContextWidth-1:0] ctx;
    logic [ChirpWidth-1:0] chirp;
    logic [SlotPosWidth-1:0] slot_pos;
    logic [DopplerWidth-1:0] doppler_index;
    logic [RxWidth-1:0] rx;
    logic [SampleIndexWidth-1:0] bin;
    logic first;
    logic last;
    cplx24_t value;
  } range_out_t;

  // Write burst command, requester to memory port
  typedef struct packed {
    logic [AxiAddrWidth-1:0] address;
    logic [AxiLenWidth-1:0] beats_minus_one;
    logic [TagWidth-1:0] tag;
  } wr_cmd_t;

  // Write data beat, requester to memory port
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic last;
  } wr_beat_t;

  // Read burst command
  typedef struct packed {
    logic [AxiAddrWidth-1:0] address;
    logic [AxiLenWidth-1:0]  beats_minus_one;
  } rd_cmd_t;

  // Read data beat, memory port to requester
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic last;
    logic error;
  } rd_beat_t;

  // Log2 map write, Doppler engine to CFAR
  typedef struct packed {
    logic [MapAddrWidth-1:0] address;
    logic [Log2Width-1:0] value;
  } map_wr_t;

  // Detection, CFAR to angle engine
  typedef struct packed {
    logic [BinWidth-1:0] range_bin;
    logic [DopplerWidth-1:0] doppler_bin;
    logic [SnrWidth-1:0] snr;
  } detection_t;

  // Detection record as written to DRAM
  typedef struct packed {
    logic [31:0] magnitude;
    logic [15:0] flags;
    logic [15:0] snr;
    logic [15:0] elevation;
    logic [15:0] azimuth;
    logic [15:0] doppler_bin;
    logic [15:0] range_bin;
  } record_t;

  // Table access, registers to the unit that owns the table
  typedef enum logic [2:0] {
    TableRangeWindow   = 3'd0,
    TableDopplerWindow = 3'd1,
    TableRxCal         = 3'd2,
    TableVaCal         = 3'd3,
    TableAntenna       = 3'd4
  } table_e;

  typedef struct packed {
    table_e table_id;
    logic bank;
    logic write;
    logic [9:0] index;
    logic [31:0] data;
  } table_req_t;

  // Saturating counter increment helper
  function automatic logic [31:0] sat_add32(input logic [31:0] value, input logic [31:0] increment);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

endpackage
