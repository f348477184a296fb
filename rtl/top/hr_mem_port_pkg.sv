// Memory port types

package hr_mem_port_pkg;

  import hr_pkg::*;

  // Requesters
  localparam int unsigned NumWriters = 4;
  localparam int unsigned NumReaders = 2;
  localparam int unsigned WriterWidth = $clog2(NumWriters);
  localparam int unsigned ReaderWidth = $clog2(NumReaders);

  localparam logic [WriterWidth-1:0] WriterCube = 2'd0;
  localparam logic [WriterWidth-1:0] WriterRaw = 2'd1;
  localparam logic [WriterWidth-1:0] WriterDoppler = 2'd2;
  localparam logic [WriterWidth-1:0] WriterReport = 2'd3;

  localparam logic [ReaderWidth-1:0] ReaderDoppler = 1'b0;
  localparam logic [ReaderWidth-1:0] ReaderAngle = 1'b1;

  localparam logic [NumWriters-1:0][AxiIdWidth-1:0] WriterIds = {
    IdReport, IdDoppler, IdRawCapture, IdCubeWriter
  };
  localparam logic [NumReaders-1:0][AxiIdWidth-1:0] ReaderIds = {IdAngle, IdDoppler};

  // Burst and counter widths
  localparam int unsigned BeatIndexWidth = $clog2(MaxBurstBeats);
  localparam int unsigned BeatsWidth = BeatIndexWidth + 1;
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned SlotsWidth = 6;
  localparam int unsigned WriteCountWidth = $clog2(MaxWritesOutstanding + 1);
  localparam int unsigned ReadCountWidth = $clog2(MaxReadsOutstanding + 1);
  localparam int unsigned TagCountWidth = 8;

  // Fixed AXI attributes
  localparam logic [2:0] AxiSizeFullBeat = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;

  // Address channel payload
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] address;
    logic [AxiLenWidth-1:0]  len;
  } addr_req_t;

  // Write data order entry, one per granted burst
  typedef struct packed {
    logic                      drop;
    logic [WriterWidth-1:0]    writer;
    logic [BeatIndexWidth-1:0] beats_minus_one;
  } order_t;

  // Write data channel payload
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } w_beat_t;

  // Read data channel payload, and whether a read on the bus expected it
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
    logic                    expected;
  } r_beat_t;

endpackage
