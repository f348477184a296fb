// Raw capture types

package hr_cube_writer_raw_pkg;

  import hr_pkg::*;

  // Burst and queue geometry of one lane
  localparam int unsigned RawBurstBeats = 8;
  localparam int unsigned RawBurstSamples = RawBurstBeats * AxiDataWidth / 32;
  localparam int unsigned RawDataDepth = 64;
  localparam int unsigned RawEntryDepth = 16;
  localparam int unsigned RawCaptures = 16;
  localparam int unsigned RawCaptureWidth = $clog2(RawCaptures);
  localparam int unsigned RawBurstAddrLsb = $clog2(RawBurstBeats * BeatBytes);
  localparam int unsigned RawBurstAddrWidth = AxiAddrWidth - RawBurstAddrLsb;

  // Queue entries a lane keeps free for the end-of-frame entries of two frames
  localparam int unsigned RawEofReserve = 2;
  localparam int unsigned RawEntryLimit = RawEntryDepth - RawEofReserve;

  // Lane queue entry: a data burst, the zero rows of a chirp, or a frame end
  typedef struct packed {
    logic data;
    logic [1:0] zero;
    logic eof;
    logic buffer;
    logic [Log2LenWidth-1:0] log2_samples;
    logic [RawBurstAddrWidth-1:0] address;
  } raw_entry_t;

endpackage
