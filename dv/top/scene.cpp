// Scene file of one frame
#include "scene.h"

#include <fstream>
#include <iterator>

namespace top_tb {

namespace {

uint32_t word_at(const std::vector<uint8_t> &bytes, size_t index) {
  const size_t at = 4 * index;
  return uint32_t{bytes[at]} | uint32_t{bytes[at + 1]} << 8 | uint32_t{bytes[at + 2]} << 16 |
         uint32_t{bytes[at + 3]} << 24;
}

}  // namespace

bool Scene::load(const std::string &path, std::string *error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    *error = "cannot open scene " + path;
    return false;
  }
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (bytes.size() < 4 * kHeaderWords) {
    *error = "scene " + path + " is shorter than its header";
    return false;
  }

  // Check the header
  if (word_at(bytes, 0) != kMagic || word_at(bytes, 1) != kVersion) {
    *error = "scene " + path + " has a wrong magic or version";
    return false;
  }
  log2_samples_ = word_at(bytes, 2);
  tx_count_ = word_at(bytes, 3);
  log2_doppler_ = word_at(bytes, 4);
  targets_ = word_at(bytes, 5);
  if (log2_samples_ < 4 || log2_samples_ > 10 || tx_count_ < 1 || tx_count_ > 12 ||
      log2_doppler_ < 4 || log2_doppler_ > 8) {
    *error = "scene " + path + " has sizes outside the specification";
    return false;
  }
  for (uint32_t slot = 0; slot < 12; ++slot) {
    tx_sequence_[slot] = (word_at(bytes, 6 + slot / 8) >> (4 * (slot % 8))) & 0xF;
  }

  // Keep the payload
  const size_t payload_bytes = size_t{chirps()} * 4 * samples() * kBeatBytes;
  if (bytes.size() != 4 * kHeaderWords + payload_bytes) {
    *error = "scene " + path + " holds " + std::to_string(bytes.size()) + " bytes, expected " +
             std::to_string(4 * kHeaderWords + payload_bytes);
    return false;
  }
  data_.assign(bytes.begin() + 4 * kHeaderWords, bytes.end());
  return true;
}

const uint8_t *Scene::beat(uint32_t chirp, uint32_t mmic, uint32_t n) const {
  return data_.data() + ((size_t{chirp} * 4 + mmic) * samples() + n) * kBeatBytes;
}

hr::Cplx Scene::sample(uint32_t chirp, uint32_t rx, uint32_t n) const {
  const uint8_t *bytes = beat(chirp, rx / 4, n) + 4 * (rx % 4);
  hr::Cplx value;
  value.re = static_cast<int16_t>(bytes[0] | bytes[1] << 8);
  value.im = static_cast<int16_t>(bytes[2] | bytes[3] << 8);
  return value;
}

}  // namespace top_tb
