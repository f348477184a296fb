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
  // Trailer accepted after N payload beats with a good CRC
  bool intact = false;
  // Chirp timeout of the fragment's frame
  uint64_t timeout = 0;
};

enum class StampOutcome : uint8_t { kNone, kGood, kMissing, kLate };

// Outcome of a fragment under the cutoff, with the stamps that make it up. later_header is 0 when no header of a
// chirp three or more places later was accepted.
struct FragmentOutcome {
  StampOutcome outcome = StampOutcome::kNone;
  uint64_t deadline = 0;
  uint64_t later_header = 0;
  uint64_t cutoff = 0;
};

// Outcomes of the fragments by the cutoff X(c) = min(D(c), F(c + 3)) of the interface specification (Event
// building, Close by a later chirp), in the order given. A fragment whose header failed an ingress check has none.
// The rule holds for every close except one by the frame-end timer.
std::vector<FragmentOutcome> cutoff_outcomes(const std::vector<PortFragment> &fragments);

// Raw capture image, value of capture i at [(i * 16 + rx) * N + n], zero for missing fragments
std::vector<Cplx> raw_capture(const RawFrame &raw, const Descriptor &desc);

// Eight-beat burst of a raw capture: its offset in the capture region, its lane, whether it carries the zero rows
// of a missing fragment, and its bytes
struct RawBurst {
  uint64_t offset = 0;
  uint32_t lane = 0;
  bool zero = false;
  std::vector<uint8_t> bytes;
};

// Every burst that a complete capture of the frame writes, in address order. The bursts of one frame are issued
// before any burst of the next frame, whatever their addresses.
std::vector<RawBurst> raw_bursts(const std::vector<Cplx> &image, const std::vector<uint8_t> &good,
                                 const Descriptor &desc);

}  // namespace hr
