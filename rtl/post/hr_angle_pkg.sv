// Angle engine types

package hr_angle_pkg;

  import hr_pkg::*;

  // Grid and gather geometry
  localparam int unsigned GridLanes = 8;
  localparam int unsigned LaneWidth = $clog2(GridLanes);
  localparam int unsigned BeatFifoDepth = 128;
  localparam int unsigned BeatCreditWidth = $clog2(BeatFifoDepth + 1);
  localparam int unsigned BurstBeatsWidth = 5;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned ElevationLog2 = 4;

  // Block exponent of a detection, -1 to 13, and the bit that its largest part reaches
  localparam int unsigned ExponentWidth = 5;
  localparam int unsigned MagnitudeBits = SampleWidth - 1;
  localparam int unsigned ScaledTopBit = SampleWidth - 3;

  // Angle events counted in one cycle
  localparam int unsigned EventCountWidth = 8;

  // Interpolation operands
  localparam int unsigned DividendWidth = 43;
  localparam int unsigned DivisorWidth = 36;
  localparam int unsigned QuotientWidth = 8;

  // Detection with its block exponent
  typedef struct packed {
    detection_t                      detection;
    logic signed [ExponentWidth-1:0] exponent;
  } scaled_detection_t;

  // Power at a peak and at its two neighbours
  typedef struct packed {
    logic [PowerWidth-1:0] above;
    logic [PowerWidth-1:0] centre;
    logic [PowerWidth-1:0] below;
  } peak_power_t;

  // Azimuth peaks of one detection
  typedef struct packed {
    logic                    buffer;
    logic                    keep_second;
    logic [AzimuthWidth-1:0] first_index;
    peak_power_t             first_power;
    logic [AzimuthWidth-1:0] second_index;
    peak_power_t             second_power;
  } peak_job_t;

  // One peak with its elevation, ready for interpolation
  typedef struct packed {
    scaled_detection_t         detection;
    logic                      second;
    logic                      keep_second;
    logic                      last;
    logic [AzimuthWidth-1:0]   azimuth_index;
    peak_power_t               azimuth_power;
    logic [ElevationWidth-1:0] elevation_index;
    peak_power_t               elevation_power;
  } peak_item_t;

endpackage
