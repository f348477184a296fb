// Scene file of one frame
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "hr_model_arith.h"

namespace top_tb {

// Samples of one frame as written by scenes.py: a header of 16 words, then int16 parts in the
// order [chirp][mmic][n][rx of the MMIC][I, Q], so every fragment payload is one contiguous run
class Scene {
 public:
  static constexpr uint32_t kMagic = 0x43535248;
  static constexpr uint32_t kVersion = 1;
  static constexpr uint32_t kHeaderWords = 16;
  static constexpr uint32_t kBeatBytes = 16;

  bool load(const std::string &path, std::string *error);

  uint32_t log2_samples() const { return log2_samples_; }
  uint32_t samples() const { return 1u << log2_samples_; }
  uint32_t tx_count() const { return tx_count_; }
  uint32_t log2_doppler() const { return log2_doppler_; }
  uint32_t chirps() const { return tx_count_ << log2_doppler_; }
  uint32_t targets() const { return targets_; }
  uint32_t tx_index(uint32_t slot) const { return tx_sequence_[slot]; }

  // Payload beat n of the fragment of chirp c from MMIC m, 16 bytes as on tdata
  const uint8_t *beat(uint32_t chirp, uint32_t mmic, uint32_t n) const;
  const uint8_t *payload(uint32_t chirp, uint32_t mmic) const { return beat(chirp, mmic, 0); }
  hr::Cplx sample(uint32_t chirp, uint32_t rx, uint32_t n) const;

 private:
  uint32_t log2_samples_ = 0;
  uint32_t tx_count_ = 0;
  uint32_t log2_doppler_ = 0;
  uint32_t targets_ = 0;
  std::array<uint32_t, 12> tx_sequence_{};
  std::vector<uint8_t> data_;
};

}  // namespace top_tb
