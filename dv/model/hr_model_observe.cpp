// Reference model of the statistics block, logs, histograms and raw capture
#include "hr_model_observe.h"

#include <algorithm>

namespace hr {

namespace {

constexpr uint32_t kCrcEntries = 8;
constexpr uint32_t kArrivalEntries = 16;
constexpr uint32_t kSkewBins = 16;

uint32_t clamp32(uint64_t value) { return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(value); }

}  // namespace

void count_chirps(const std::vector<uint8_t> &good, uint32_t chirps, FrameCounts *counts) {
  for (uint32_t c = 0; c < chirps; ++c) {
    uint32_t present = 0;
    for (uint32_t m = 0; m < 4; ++m) {
      const bool bit = good[size_t{c} * 4 + m] != 0;
      present += bit ? 1 : 0;
      counts->good_fragments[m] += bit ? 1 : 0;
    }
    if (present == 4) {
      ++counts->chirps_complete;
    } else {
      ++counts->chirps_missing;
      if (present == 0) ++counts->chirps_empty;
    }
  }
}

void add_chain_counts(const ChainCounts &ingest, const ChainCounts &post, const ReportResult &report,
                      FrameCounts *counts) {
  counts->cal_saturation += ingest.cal_saturation;
  counts->range_fft_saturation += ingest.range_fft_saturation;
  counts->cube_saturation += ingest.cube_saturation;
  counts->doppler_saturation += post.doppler_saturation;
  counts->angle_saturation += report.angle_saturation;
  counts->map_clamp += post.map_clamp;
  for (uint32_t lane = 0; lane < 2; ++lane) {
    counts->flagged[lane] += ingest.lane_flagged[lane];
    counts->adc_flagged[lane] += ingest.lane_adc_saturated[lane];
  }
  counts->detections += report.detections;
  counts->records += report.records.size();
}

std::array<uint32_t, kStatisticsWords> statistics_block(const FrameCounts &counts) {
  std::array<uint32_t, kStatisticsWords> words{};

  // Chirp outcomes
  words[0] = clamp32(counts.chirps_complete);
  words[1] = clamp32(counts.chirps_missing);
  words[2] = clamp32(counts.chirps_empty);

  // Ingress and aligner outcomes per port
  uint64_t aligner_late = 0;
  for (uint32_t m = 0; m < 4; ++m) {
    words[3 + m] = clamp32(counts.bad_header[m]);
    words[7 + m] = clamp32(counts.crc[m]);
    words[11 + m] = clamp32(counts.length[m]);
    words[15 + m] = clamp32(counts.gaps[m]);
    words[19 + m] = clamp32(counts.late_duplicate[m]);
    words[34 + m] = clamp32(counts.good_fragments[m]);
    words[38 + m] = clamp32(counts.aligner_late[m]);
    words[42 + m] = clamp32(counts.largest_offset[m]);
    words[55 + m] = clamp32(counts.joined[m]);
    aligner_late += counts.aligner_late[m];
  }
  words[23] = clamp32(aligner_late);

  // Chain saturation and detector, with their parts
  words[24] = clamp32(counts.range_fft_saturation + counts.cube_saturation);
  words[25] = clamp32(counts.doppler_saturation);
  words[59] = clamp32(counts.angle_saturation);
  words[60] = clamp32(counts.map_clamp);
  words[26] = clamp32(counts.flagged[0] + counts.flagged[1]);
  words[27] = clamp32(counts.adc_flagged[0] + counts.adc_flagged[1]);
  words[46] = clamp32(counts.cal_saturation);
  words[47] = clamp32(counts.range_fft_saturation);
  words[48] = clamp32(counts.cube_saturation);
  for (uint32_t lane = 0; lane < 2; ++lane) {
    words[49 + lane] = clamp32(counts.flagged[lane]);
    words[51 + lane] = clamp32(counts.adc_flagged[lane]);
  }

  // Detections, records, memory errors and the frame
  words[28] = clamp32(counts.detections);
  words[29] = clamp32(counts.records);
  for (uint32_t r = 0; r < 4; ++r) words[30 + r] = clamp32(counts.memory_errors[r]);
  words[53] = counts.frame & 0xFFFF;
  words[54] = counts.tag & 0xFFFF;
  return words;
}

CrcLog crc_log(const std::vector<CrcEvent> &events) {
  CrcLog log;
  for (size_t i = 0; i < events.size(); ++i) {
    const uint32_t entry = static_cast<uint32_t>(i % kCrcEntries);
    log.words[2 * entry] = (events[i].frame & 0xFFFF) | (events[i].chirp & 0x3FF) << 16;
    log.words[2 * entry + 1] = events[i].stamp;
  }
  const bool wrapped = events.size() >= kCrcEntries;
  log.pointer = static_cast<uint32_t>(events.size() % kCrcEntries) | (wrapped ? 1u << 3 : 0u);
  return log;
}

ArrivalLog arrival_log(const std::vector<ArrivalEvent> &events) {
  ArrivalLog log;
  for (size_t i = 0; i < events.size(); ++i) {
    const uint32_t entry = static_cast<uint32_t>(i % kArrivalEntries);
    const uint32_t offset = static_cast<uint32_t>(std::min<uint64_t>(events[i].offset, 0xFFFF));
    log.words[entry] = offset | (events[i].chirp & 0x3FF) << 16;
  }
  const bool wrapped = events.size() >= kArrivalEntries;
  log.pointer = static_cast<uint32_t>(events.size() % kArrivalEntries) | (wrapped ? 1u << 4 : 0u);
  return log;
}

std::array<uint32_t, 16> skew_histogram(const std::vector<uint64_t> &offsets, uint32_t shift) {
  std::array<uint64_t, kSkewBins> bins{};
  for (uint64_t offset : offsets) ++bins[std::min<uint64_t>(offset >> shift, kSkewBins - 1)];
  std::array<uint32_t, 16> result{};
  for (uint32_t i = 0; i < kSkewBins; ++i) result[i] = clamp32(bins[i]);
  return result;
}

std::vector<SlotRace> slot_races(const std::vector<PortFragment> &fragments, uint32_t skid_depth) {
  std::vector<SlotRace> races;
  for (const PortFragment &fragment : fragments) {
    if (!fragment.recordable) continue;

    // Earliest good header of a chirp three or more places later, on another port, inside the skid window
    const PortFragment *closer = nullptr;
    for (const PortFragment &other : fragments) {
      if (!other.header_good || other.mmic == fragment.mmic || other.sequence < fragment.sequence + 3) continue;
      if (other.header_stamp > fragment.trailer_stamp + skid_depth) continue;
      if (closer == nullptr || other.header_stamp < closer->header_stamp) closer = &other;
    }
    if (closer == nullptr) continue;
    SlotRace race;
    race.sequence = fragment.sequence;
    race.mmic = fragment.mmic;
    race.trailer_stamp = fragment.trailer_stamp;
    race.closer_sequence = closer->sequence;
    race.closer_mmic = closer->mmic;
    race.closer_stamp = closer->header_stamp;
    race.late_possible = closer->header_stamp < fragment.trailer_stamp;
    races.push_back(race);
  }
  return races;
}

std::vector<Cplx> raw_capture(const RawFrame &raw, const Descriptor &desc) {
  const uint32_t samples = desc.samples();
  std::vector<Cplx> image(size_t{desc.raw_count} * 16 * samples);
  for (uint32_t i = 0; i < desc.raw_count; ++i) {
    const uint32_t chirp = desc.raw_first + i;
    for (uint32_t rx = 0; rx < 16; ++rx) {
      if (!raw.good[size_t{chirp} * 4 + rx / 4]) continue;
      for (uint32_t n = 0; n < samples; ++n) image[(size_t{i} * 16 + rx) * samples + n] = raw.at(chirp, rx, n);
    }
  }
  return image;
}

}  // namespace hr
