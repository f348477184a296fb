// Doppler engine types

package hr_doppler_pkg;

  import hr_pkg::*;

  // Engine widths at the full-build maxima
  localparam int unsigned PathCount = 2;
  localparam int unsigned PairWidth = 3;
  localparam int unsigned GroupCountWidth = GroupWidth + 1;
  localparam int unsigned OctetWidth = $clog2(2 * TxMax + 1);
  localparam int unsigned LaneWidth = 3;

  // Accumulator cell, a floating power sum
  localparam int unsigned CellMantissaWidth = 28;
  localparam int unsigned CellExponentWidth = 4;

  typedef struct packed {
    logic [CellExponentWidth-1:0] exponent;
    logic [CellMantissaWidth-1:0] mantissa;
  } acc_cell_t;

  // Tag of one transform, carried through the FFT paths
  typedef struct packed {
    logic [GroupCountWidth-1:0] group;
    logic [PairWidth-1:0]       pair;
    logic [VirtChanWidth-1:0]   channel;
    logic [OctetWidth-1:0]      octet;
    logic                       half;
    logic                       first_channel;
    logic                       last_channel;
    logic                       block_first;
    logic                       block_last;
    logic                       drain;
    logic                       flush;
  } transform_tag_t;

  // Windowed sample pair, one sample per path
  typedef struct packed {
    logic                          first;
    transform_tag_t                tag;
    iq16_t [PathCount-1:0] sample;
  } feed_t;

  // Converted output pair, one Doppler bin of one bin pair
  typedef struct packed {
    transform_tag_t          tag;
    logic                    first;
    logic                    last;
    logic [DopplerWidth-1:0] bin;
    iq16_t [PathCount-1:0]   value;
  } convert_t;

  // Output block held in one corner-turn half
  typedef struct packed {
    logic [GroupWidth-1:0]    group;
    logic [VirtChanWidth-1:0] first_channel;
    logic                     group_last;
  } block_info_t;

endpackage
