// Reference model of the statistics block, logs, histograms and raw capture
#include "hr_model_observe.h"

#include <algorithm>
#include <map>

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

std::vector<FragmentOutcome> cutoff_outcomes(const std::vector<PortFragment> &fragments) {
  // Earliest good header of each chirp, then of each chirp and every later one
  std::map<uint64_t, uint64_t> first;
  for (const PortFragment &fragment : fragments) {
    if (!fragment.header_good) continue;
    const auto found = first.find(fragment.sequence);
    if (found == first.end() || fragment.header_stamp < found->second) first[fragment.sequence] = fragment.header_stamp;
  }
  std::map<uint64_t, uint64_t> from;
  uint64_t earliest = ~uint64_t{0};
  for (auto it = first.rbegin(); it != first.rend(); ++it) {
    earliest = std::min(earliest, it->second);
    from[it->first] = earliest;
  }
  const auto stamp_from = [&from](uint64_t sequence) {
    const auto found = from.lower_bound(sequence);
    return found == from.end() ? ~uint64_t{0} : found->second;
  };

  // Compare each header and trailer with the cutoff of its chirp
  std::vector<FragmentOutcome> outcomes(fragments.size());
  for (size_t i = 0; i < fragments.size(); ++i) {
    const PortFragment &fragment = fragments[i];
    if (!fragment.header_good) continue;
    FragmentOutcome &result = outcomes[i];
    result.deadline = stamp_from(fragment.sequence) + fragment.timeout;
    const uint64_t later = stamp_from(fragment.sequence + 3);
    result.later_header = later == ~uint64_t{0} ? 0 : later;
    result.cutoff = std::min(result.deadline, later);
    if (fragment.header_stamp >= result.cutoff) {
      result.outcome = StampOutcome::kLate;
    } else if (fragment.intact && fragment.trailer_stamp < result.cutoff) {
      result.outcome = StampOutcome::kGood;
    } else {
      result.outcome = StampOutcome::kMissing;
    }
  }
  return outcomes;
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

std::vector<RawBurst> raw_bursts(const std::vector<Cplx> &image, const std::vector<uint8_t> &good,
                                 const Descriptor &desc) {
  constexpr uint32_t kBurstSamples = 64;
  const uint32_t samples = desc.samples();
  const uint32_t per_capture = 16 * samples / kBurstSamples;
  std::vector<RawBurst> bursts;
  for (uint32_t i = 0; i < desc.raw_count; ++i) {
    const uint32_t chirp = desc.raw_first + i;
    for (uint32_t b = 0; b < per_capture; ++b) {
      const size_t first = size_t{i} * 16 * samples + size_t{b} * kBurstSamples;
      const uint32_t rx = b * kBurstSamples / samples;
      RawBurst burst;
      burst.offset = uint64_t{first} * 4;
      burst.lane = rx / 8;
      burst.zero = !good[size_t{chirp} * 4 + rx / 4];
      for (size_t at = first; at < first + kBurstSamples; ++at) {
        const uint16_t re = static_cast<uint16_t>(image[at].re);
        const uint16_t im = static_cast<uint16_t>(image[at].im);
        burst.bytes.insert(burst.bytes.end(), {static_cast<uint8_t>(re), static_cast<uint8_t>(re >> 8),
                                               static_cast<uint8_t>(im), static_cast<uint8_t>(im >> 8)});
      }
      bursts.push_back(std::move(burst));
    }
  }
  return bursts;
}

}  // namespace hr
