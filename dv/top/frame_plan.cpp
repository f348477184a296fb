// Frame plan and its predicted results
#include "frame_plan.h"

#include <algorithm>

#include "hr_model_observe.h"

namespace top_tb {

Fault FramePlan::fault_of(uint32_t chirp, uint32_t mmic) const {
  for (const FaultSpec &spec : faults) {
    if (spec.chirp == chirp && spec.mmic == mmic) return spec.fault;
  }
  return Fault::kNone;
}

void FramePlan::predict(const hr::Tables &tables) {
  const uint32_t chirps = desc.chirps();

  // Mark the fragments that the faults keep out of the map, where a duplicate keeps its first copy
  good.assign(size_t{chirps} * 4, 1);
  ingress_error = false;
  for (const FaultSpec &spec : faults) {
    if (spec.fault == Fault::kNone || spec.fault == Fault::kMaskedStatus) continue;
    if (spec.fault != Fault::kDrop && spec.fault != Fault::kDeadline) ingress_error = true;
    if (spec.fault == Fault::kDuplicate) continue;
    good[size_t{spec.chirp} * 4 + spec.mmic] = 0;
  }
  outcome.assign(good.size(), 0);
  cutoff.assign(good.size(), 0);
  by_later.assign(good.size(), 0);
  aligner_late = {};
  joined = {};
  tables_ = &tables;
  predict_chain();
}

void FramePlan::predict_chain() {
  const hr::Tables &tables = *tables_;
  const uint32_t chirps = desc.chirps();
  const uint32_t samples = desc.samples();
  missing = 0;
  for (uint8_t bit : good) missing += bit ? 0 : 1;

  // Run the chain of the model over the frame as sent
  hr::RawFrame raw;
  raw.resize(chirps, samples);
  raw.good = good;
  for (uint32_t c = 0; c < chirps; ++c) {
    for (uint32_t rx = 0; rx < 16; ++rx) {
      for (uint32_t n = 0; n < samples; ++n) raw.at(c, rx, n) = scene.sample(c, rx, n);
    }
  }
  ingest_counts = hr::ChainCounts{};
  post_counts = hr::ChainCounts{};
  cube = hr::ingest_frame(raw, desc, tables, &ingest_counts);
  raw_expected = hr::raw_capture(raw, desc);
  doppler = hr::doppler_frame(cube, desc, tables, &post_counts);
  report = hr::report(doppler, desc, tables);
  forwarded = hr::cfar(doppler.map, desc);
  if (forwarded.size() > desc.list_capacity) forwarded.resize(desc.list_capacity);
}

uint32_t FramePlan::expected_irq(bool memory_error) const {
  const std::array<uint32_t, 16> header = expected_header(memory_error);
  uint32_t bits = kIrqFrameDone;
  if (memory_error) bits |= kIrqMemError;
  if (header[6] & (1u << 4)) bits |= kIrqListOverflow;
  if (missing > 0) bits |= kIrqFragmentMissing;
  if (header[6] & (1u << 2)) bits |= kIrqSaturation;
  if (ingress_error) bits |= kIrqIngressError;
  if (raw_incomplete != 0) bits |= kIrqRawIncomplete;
  return bits;
}

std::array<uint32_t, 16> FramePlan::expected_header(bool memory_error) const {
  std::array<uint32_t, 16> words{};
  const uint64_t ingest_saturation = ingest_counts.cal_saturation + ingest_counts.range_saturation;
  const uint64_t post_saturation = post_counts.doppler_saturation + report.angle_saturation + post_counts.map_clamp;
  const bool overflow = report.not_forwarded > 0 || report.dropped > 0;
  words[0] = kHeaderMagic;
  words[1] = number & 0xFFFF;
  words[2] = desc.tag;
  words[3] = static_cast<uint32_t>(report.records.size());
  words[4] = report.detections;
  words[5] = report.dropped;
  words[6] = (memory_error ? 1u : 0u) | (missing > 0 ? 2u : 0u) |
             (ingest_saturation + post_saturation > 0 ? 4u : 0u) | (raw_incomplete != 0 ? 8u : 0u) |
             (overflow ? 16u : 0u);
  words[7] = missing;
  words[8] = static_cast<uint32_t>(ingest_saturation);
  words[9] = static_cast<uint32_t>(std::min<uint64_t>(post_saturation, 0xFFFFFFFFu));
  words[10] = report.not_forwarded;
  words[11] = static_cast<uint32_t>(std::min<uint64_t>(post_counts.map_clamp, 0xFFFFFFFFu));
  return words;
}

}  // namespace top_tb
