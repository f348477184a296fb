// Reference model of the statistics block, logs, histograms and raw capture
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "hr_model.h"

namespace hr {

constexpr uint32_t kStatisticsWords = 64;

// Per-frame counts that the statistics block reports
struct FrameCounts {
  uint32_t frame = 0;
  uint32_t tag = 0;
  uint64_t chirps_complete = 0;
  uint64_t chirps_missing = 0;
  uint64_t chirps_empty = 0;
  std::array<uint64_t, 4> bad_header{};
  std::array<uint64_t, 4> crc{};
  std::array<uint64_t, 4> length{};
  std::array<uint64_t, 4> gaps{};
  std::array<uint64_t, 4> late_duplicate{};
  std::array<uint64_t, 4> aligner_late{};
  std::array<uint64_t, 4> good_fragments{};
  std::array<uint64_t, 4> largest_offset{};
  std::array<uint64_t, 4> joined{};
  uint64_t cal_saturation = 0;
  uint64_t range_fft_saturation = 0;
  uint64_t cube_saturation = 0;
  uint64_t doppler_saturation = 0;
  uint64_t angle_saturation = 0;
  uint64_t map_clamp = 0;
  std::array<uint64_t, 2> flagged{};
  std::array<uint64_t, 2> adc_flagged{};
  uint64_t detections = 0;
  uint64_t records = 0;
  // Cube writer, Doppler engine, angle engine, report writer
  std::array<uint64_t, 4> memory_errors{};
};

// Chirp outcomes and good fragments per MMIC from a fragment map, bit 4 c + m at good[4 c + m]
void count_chirps(const std::vector<uint8_t> &good, uint32_t chirps, FrameCounts *counts);

// Chain counts of the model into the block's saturation, detector and list words
void add_chain_counts(const ChainCounts &ingest, const ChainCounts &post, const ReportResult &report,
                      FrameCounts *counts);

std::array<uint32_t, kStatisticsWords> statistics_block(const FrameCounts &counts);

// CRC-error log of one port: 8 entries of two words and the pointer register
struct CrcEvent {
  uint32_t frame = 0;
  uint32_t chirp = 0;
  uint32_t stamp = 0;
};
struct CrcLog {
  std::array<uint32_t, 16> words{};
  uint32_t pointer = 0;
};
CrcLog crc_log(const std::vector<CrcEvent> &events);

// Arrival-time log of one port: 16 entries and the pointer register
struct ArrivalEvent {
  uint64_t offset = 0;
  uint32_t chirp = 0;
};
struct ArrivalLog {
  std::array<uint32_t, 16> words{};
  uint32_t pointer = 0;
};
ArrivalLog arrival_log(const std::vector<ArrivalEvent> &events);

// Skew histogram of one MMIC from its header offsets
std::array<uint32_t, 16> skew_histogram(const std::vector<uint64_t> &offsets, uint32_t shift);

// Fragment as its port accepted it, with the cycle stamps of its header and trailer beats. The sequence number runs
// across frames as the aligner's chirp sequence does.
struct PortFragment {
  uint64_t sequence = 0;
  uint32_t mmic = 0;
  uint64_t header_stamp = 0;
  uint64_t trailer_stamp = 0;
  // Header passed every ingress check, so it reaches the aligner
  bool header_good = false;
  // Fragment sets its map bit at a close by its fragments or its deadline
  bool recordable = false;
};

// Recordable fragment that a header of a chirp three or more places later, on another port, may close before its
// end reaches the aligner. The stamps do not decide the order, so the map bit may be set or clear, and when the
// closing header came first the fragment may also be late at the aligner.
struct SlotRace {
  uint64_t sequence = 0;
  uint32_t mmic = 0;
  uint64_t trailer_stamp = 0;
  uint64_t closer_sequence = 0;
  uint32_t closer_mmic = 0;
  uint64_t closer_stamp = 0;
  bool late_possible = false;
};

// Races of every recordable fragment, where a trailer leaves a skid FIFO of skid_depth beats at most skid_depth
// cycles after its stamp once its chirp is open. Only a fragment longer than the skid is bounded this way, because
// a shorter one can sit whole behind a head that waits for a ring slot.
std::vector<SlotRace> slot_races(const std::vector<PortFragment> &fragments, uint32_t skid_depth);

// Raw capture image, value of capture i at [(i * 16 + rx) * N + n], zero for missing fragments
std::vector<Cplx> raw_capture(const RawFrame &raw, const Descriptor &desc);

}  // namespace hr
