// Chirp aligner types

package hr_aligner_pkg;

  // Ring geometry
  localparam int unsigned WordSamples = 8;
  localparam int unsigned SampleBits = 32;
  localparam int unsigned RingWordWidth = WordSamples * SampleBits;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned RxIndexWidth = $clog2(hr_pkg::RxPerMmic);
  localparam int unsigned LaneWordWidth = hr_pkg::SampleIndexWidth - $clog2(WordSamples);
  localparam int unsigned SlotLimit = hr_pkg::RingSlots - 1;

  // Distance of a chirp from the oldest unclosed one, in sequence order
  localparam int unsigned DistanceWidth = hr_pkg::ChirpWidth + 2;
  typedef logic signed [DistanceWidth-1:0] distance_t;

  // RX of one MMIC
  typedef logic [RxIndexWidth-1:0] rx_index_t;

  // Frame parameters the readout needs, kept per context
  typedef struct packed {
    logic [hr_pkg::TxWidth-1:0] tx_last;
    logic [hr_pkg::ChirpWidth-1:0] raw_first;
    logic [hr_pkg::ChirpWidth:0] raw_end;
    logic [hr_pkg::Log2LenWidth-1:0] log2_samples;
  } frame_params_t;

  // Opened chirp or frame end, event builder to readout
  // Chirps closed without ever opening get no entry. The readout emits their empty markers as it
  // walks the sequence up to the next entry.
  typedef struct packed {
    logic opened;
    logic [SlotWidth-1:0] slot;
    logic [hr_pkg::ContextWidth-1:0] ctx;
    logic [hr_pkg::ChirpWidth-1:0] chirp;
    logic end_of_frame;
    logic [hr_pkg::NumMmic-1:0] good;
  } closed_chirp_t;

  // Readout job of one lane
  typedef struct packed {
    hr_pkg::lane_kind_e kind;
    logic [hr_pkg::NumMmic/hr_pkg::NumLanes-1:0] mmic_mask;
    logic [SlotWidth-1:0] slot;
    logic [hr_pkg::ContextWidth-1:0] ctx;
    logic [hr_pkg::ChirpWidth-1:0] chirp;
    logic [hr_pkg::SlotPosWidth-1:0] slot_pos;
    logic [hr_pkg::DopplerWidth-1:0] doppler_index;
    logic capture;
    logic [LaneWordWidth-1:0] word_last;
  } lane_job_t;

  // Ring word on its way to a lane output
  typedef struct packed {
    hr_pkg::lane_kind_e kind;
    logic [hr_pkg::ContextWidth-1:0] ctx;
    logic [hr_pkg::ChirpWidth-1:0] chirp;
    logic [hr_pkg::SlotPosWidth-1:0] slot_pos;
    logic [hr_pkg::DopplerWidth-1:0] doppler_index;
    logic [hr_pkg::RxWidth-1:0] rx;
    logic [LaneWordWidth-1:0] word;
    logic last_word;
    logic capture;
    hr_pkg::iq16_t dc_mean;
    logic [RingWordWidth-1:0] data;
  } lane_word_t;

  // Next slot in ring order
  function automatic logic [SlotWidth-1:0] slot_next(input logic [SlotWidth-1:0] slot);
    return slot == SlotWidth'(SlotLimit) ? '0 : slot + 1'b1;
  endfunction

  // Slot a few chirps ahead, for offsets below the slot count
  function automatic logic [SlotWidth-1:0] slot_ahead(input logic [SlotWidth-1:0] slot,
                                                      input logic [SlotWidth-1:0] offset);
    logic [SlotWidth:0] sum;
    sum = {1'b0, slot} + {1'b0, offset};
    return sum > (SlotWidth + 1)'(SlotLimit) ? SlotWidth'(sum - (SlotWidth + 1)'(hr_pkg::RingSlots)) :
        SlotWidth'(sum);
  endfunction

endpackage
