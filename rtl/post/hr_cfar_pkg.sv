// CFAR types

package hr_cfar_pkg;

  import hr_pkg::*;

  // Every CFAR module imports the package for a few of these constants
  /* verilator lint_off UNUSEDPARAM */

  // Column window around one range group
  localparam int unsigned BundleLanes = 5;
  localparam int unsigned PreLanes = 3;
  localparam int unsigned BundleRows = BundleLanes * GroupBins;
  localparam int unsigned WindowReach = 32;
  localparam int unsigned WindowSize = 2 * WindowReach;
  localparam int unsigned NearRows = GroupBins + 2;

  // Result slots, one group each
  localparam int unsigned ResultSlots = 3;
  localparam int unsigned SlotWidth = 2;

  // Sizes of the working registers
  localparam int unsigned RankWidth = $clog2(WindowSize + 1);
  localparam int unsigned SumWidth = Log2Width + 5;
  localparam int unsigned GroupCountWidth = GroupWidth + 1;
  localparam int unsigned CellWidth = $clog2(GroupBins);
  localparam int unsigned PairCells = 2;
  localparam int unsigned PairWidth = CellWidth - 1;
  localparam int unsigned SnrConstant = 24660;

  /* verilator lint_on UNUSEDPARAM */

  // One range group at one Doppler bin, bin 0 of the group in the low half
  typedef logic [GroupBins-1:0][Log2Width-1:0] column_t;

  // Purpose of a map read
  typedef enum logic [1:0] {
    ReadBundle = 2'd0,
    ReadPre    = 2'd1,
    ReadSum    = 2'd2
  } read_kind_e;

  typedef struct packed {
    read_kind_e kind;
    logic [2:0] lane;
    logic       constant;
    logic       sum_load;
    logic       sum_subtract;
    logic       sum_emit;
  } read_op_t;

  // Place of a cell in the result slots
  typedef struct packed {
    logic                    group_last;
    logic [SlotWidth-1:0]    slot;
    logic [CellWidth-1:0]    bin;
    logic [DopplerWidth-1:0] doppler;
  } cell_place_t;

  // Values of one cell that the decision needs after the rank select
  typedef struct packed {
    logic                 peak;
    logic [Log2Width-1:0] ca;
    logic [Log2Width-1:0] value;
  } cell_test_t;

  // Cell pair travelling through the rank pipeline, the place riding with the first cell
  typedef struct packed {
    cell_place_t place;
    cell_test_t  test;
  } cell_tag_t;

endpackage
