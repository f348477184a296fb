// Frame plan and its predicted results
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "hr_model.h"
#include "mmic_driver.h"
#include "scene.h"

namespace top_tb {

// Interrupt status bits
constexpr uint32_t kIrqFrameDone = 1u << 0;
constexpr uint32_t kIrqMemError = 1u << 3;
constexpr uint32_t kIrqListOverflow = 1u << 4;
constexpr uint32_t kIrqFragmentMissing = 1u << 5;
constexpr uint32_t kIrqSaturation = 1u << 6;
constexpr uint32_t kIrqRawIncomplete = 1u << 7;
constexpr uint32_t kIrqIngressError = 1u << 9;
constexpr uint32_t kIrqAll = 0x3FF;

constexpr uint32_t kHeaderMagic = 0x48524448;

struct FaultSpec {
  uint32_t chirp = 0;
  uint32_t mmic = 0;
  Fault fault = Fault::kNone;
};

struct FramePlan {
  std::string scene_path;
  Scene scene;
  hr::Descriptor desc;
  uint32_t bank = 0;
  uint32_t number = 0;
  std::vector<FaultSpec> faults;

  // Fragment map as the frame should record it, [4 c + m]
  std::vector<uint8_t> good;

  // Outcome of the first fragment of each (chirp, MMIC) by its stamps, [4 c + m], as hr::StampOutcome, and per
  // MMIC the fragments late at the aligner and the headers that joined a chirp. The tracker sets them when the
  // frame enters post.
  std::vector<uint8_t> outcome;
  // Cutoff cycle of the chirp for each such fragment, and whether a header of a later chirp set it
  std::vector<uint64_t> cutoff;
  std::vector<uint8_t> by_later;
  std::array<uint32_t, 4> aligner_late{};
  std::array<uint32_t, 4> joined{};

  // Model results
  hr::Cube cube;
  hr::ChainCounts ingest_counts;
  hr::ChainCounts post_counts;
  hr::DopplerOut doppler;
  hr::ReportResult report;
  std::vector<hr::Detection> forwarded;
  uint32_t missing = 0;
  bool ingress_error = false;

  // Raw capture as sent, and the captures that the memory saw end early (set at the header)
  std::vector<hr::Cplx> raw_expected;
  uint32_t raw_incomplete = 0;

  Fault fault_of(uint32_t chirp, uint32_t mmic) const;
  void predict(const hr::Tables &tables);

  // Run the model over the frame again with the fragment map as it stands
  void predict_chain();

  uint32_t expected_irq(bool memory_error) const;
  std::array<uint32_t, 16> expected_header(bool memory_error) const;

  // List layout
  uint64_t stats_offset() const { return 64 + 32 * uint64_t{(desc.list_capacity + 1) / 2}; }
  uint64_t map_offset() const { return stats_offset() + 256; }
  uint64_t map_bytes() const { return 32 * uint64_t{(desc.chirps() + 63) / 64}; }
  uint64_t list_bytes() const { return map_offset() + map_bytes(); }

  // Cube layout
  uint64_t slot_bytes() const { return uint64_t{desc.channels()} * desc.doppler() * 64; }
  uint64_t buffer_bytes() const { return slot_bytes() * desc.groups(); }
  uint32_t rows() const { return desc.groups() * desc.channels() * desc.doppler(); }

  // Raw capture layout
  uint64_t raw_chirp_bytes() const { return uint64_t{16} * desc.samples() * 4; }
  uint64_t raw_bytes() const { return raw_chirp_bytes() * desc.raw_count; }

 private:
  const hr::Tables *tables_ = nullptr;
};

}  // namespace top_tb
