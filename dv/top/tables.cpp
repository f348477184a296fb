// Table contents of a frame
#include "tables.h"

#include <cmath>
#include <random>

namespace top_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;

int16_t hann(uint32_t index, uint32_t length) {
  const double value = 0.5 - 0.5 * std::cos(2.0 * kPi * index / length);
  return static_cast<int16_t>(std::lround(32767.0 * value));
}

// Gain within 15 % of unity and a phase within 0.4 rad, in Q2.14
hr::Cplx near_unity(std::mt19937 &engine) {
  std::uniform_real_distribution<double> gain(0.85, 1.0);
  std::uniform_real_distribution<double> phase(-0.4, 0.4);
  const double g = gain(engine);
  const double p = phase(engine);
  return {std::lround(16384.0 * g * std::cos(p)), std::lround(16384.0 * g * std::sin(p))};
}

}  // namespace

void make_tables(hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc) {
  std::mt19937 engine(1000 + bank);
  for (uint32_t n = 0; n < desc.samples(); ++n) tables.range_window[bank][n] = hann(n, desc.samples());
  for (uint32_t d = 0; d < desc.doppler(); ++d) tables.doppler_window[bank][d] = hann(d, desc.doppler());
  for (uint32_t rx = 0; rx < 16; ++rx) tables.rx_cal[bank][rx] = near_unity(engine);
  for (uint32_t v = 0; v < desc.channels(); ++v) {
    tables.va_cal[bank][v] = near_unity(engine);
    const uint32_t row = desc.tx_sequence[v / 16] & 0xF;
    const uint32_t column = v % 16;
    tables.antenna[bank][v] = static_cast<uint16_t>(0x8000 | column << 4 | row);
  }
}

uint16_t range_window_address(uint32_t bank, uint32_t n) {
  return static_cast<uint16_t>(0x4000 + 0x1000 * bank + 4 * n);
}

uint16_t doppler_window_address(uint32_t bank, uint32_t d) {
  return static_cast<uint16_t>(0x6000 + 0x400 * bank + 4 * d);
}

uint16_t rx_cal_address(uint32_t bank, uint32_t rx) { return static_cast<uint16_t>(0x6800 + 0x40 * bank + 4 * rx); }

uint16_t va_cal_address(uint32_t bank, uint32_t v) { return static_cast<uint16_t>(0x7000 + 0x400 * bank + 4 * v); }

uint16_t antenna_address(uint32_t bank, uint32_t v) { return static_cast<uint16_t>(0x7800 + 0x400 * bank + 4 * v); }

uint32_t cal_word(const hr::Cplx &value) {
  return (static_cast<uint32_t>(value.re) & 0xFFFF) | (static_cast<uint32_t>(value.im) & 0xFFFF) << 16;
}

}  // namespace top_tb
