// Reference arithmetic of the Hatchel-RSP chain
#include "hr_model_arith.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <stdexcept>

namespace hr {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kDataWidth = 24;
constexpr int kTwiddleShift = 16;
constexpr int kMinLog2n = 4;
constexpr int kMaxLog2n = 10;
constexpr uint32_t kMaxPoints = 1u << kMaxLog2n;
constexpr int kMantissaWidth = 28;
constexpr uint32_t kMantissaMask = (1u << kMantissaWidth) - 1;
constexpr std::array<int64_t, 16> kCorrection = {27,  73,  109, 137, 156, 169, 175, 176,
                                                 171, 161, 147, 128, 106, 80,  50,  17};

int64_t round_half_away(double value) { return static_cast<int64_t>(std::round(value)); }

// Keep rounding and clamping free of branches, because random data defeats the predictor
inline int64_t round_convergent(int64_t v, int shift) {
  const int64_t q = v >> shift;
  const uint64_t r = static_cast<uint64_t>(v) & ((uint64_t{1} << shift) - 1);
  const uint64_t half = uint64_t{1} << (shift - 1);
  return q + static_cast<int64_t>(r > half) + (static_cast<int64_t>(r == half) & q & 1);
}

inline int64_t clamp_signed(int64_t v, int width, bool &event) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -high - 1;
  const int64_t result = std::min(std::max(v, low), high);
  event |= result != v;
  return result;
}

// Build the table of the largest length once
const std::vector<Cplx> &twiddle_table() {
  static const std::vector<Cplx> table = [] {
    std::vector<Cplx> entries(kMaxPoints);
    for (uint32_t k = 0; k < kMaxPoints; ++k) entries[k] = twiddle(kMaxPoints, k);
    return entries;
  }();
  return table;
}

using CrcTables = std::array<std::array<uint32_t, 256>, 4>;

// Build the reflected CRC-32 tables for four bytes at a time
const CrcTables &crc_tables() {
  static const CrcTables tables = [] {
    CrcTables result{};
    for (uint32_t byte = 0; byte < 256; ++byte) {
      uint32_t crc = byte;
      for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ ((crc & 1u) ? 0xEDB88320u : 0u);
      result[0][byte] = crc;
    }
    for (uint32_t byte = 0; byte < 256; ++byte) {
      for (int slice = 1; slice < 4; ++slice) {
        uint32_t prev = result[slice - 1][byte];
        result[slice][byte] = (prev >> 8) ^ result[0][prev & 0xFFu];
      }
    }
    return result;
  }();
  return tables;
}

class FftEngine {
 public:
  FftEngine(std::vector<Cplx> &data, uint32_t scale) : x_(data.data()), scale_(scale) {}

  uint64_t events() const { return events_; }

  // Form one butterfly output, halved when the stage scales
  Cplx bf(const Cplx &value, int stage) {
    const bool halve = (scale_ >> (stage - 1)) & 1u;
    bool event = false;
    Cplx result;
    result.re = clamp_signed(halve ? round_convergent(value.re, 1) : value.re, kDataWidth, event);
    result.im = clamp_signed(halve ? round_convergent(value.im, 1) : value.im, kDataWidth, event);
    events_ += event;
    return result;
  }

  Cplx negj(const Cplx &value) {
    bool event = false;
    Cplx result;
    result.re = value.im;
    result.im = clamp_signed(-value.re, kDataWidth, event);
    events_ += event;
    return result;
  }

  Cplx tw(const Cplx &value, const Cplx &weight) {
    const Cplx product = cmul(value, weight);
    bool event = false;
    Cplx result;
    result.re = clamp_signed(round_convergent(product.re, kTwiddleShift), kDataWidth, event);
    result.im = clamp_signed(round_convergent(product.im, kTwiddleShift), kDataWidth, event);
    events_ += event;
    return result;
  }

  void butterfly(size_t upper, size_t lower, int stage) {
    const Cplx u = x_[upper];
    const Cplx v = x_[lower];
    x_[upper] = bf({u.re + v.re, u.im + v.im}, stage);
    x_[lower] = bf({u.re - v.re, u.im - v.im}, stage);
  }

 private:
  Cplx *x_;
  uint32_t scale_;
  uint64_t events_ = 0;
};

}  // namespace

int64_t rnd(int64_t v, int shift) {
  if (shift < 0 || shift > 62) throw std::invalid_argument("rnd: shift out of range");
  return shift == 0 ? v : round_convergent(v, shift);
}

int64_t sat(int64_t v, int width, bool *event) {
  if (width < 1 || width > 64) throw std::invalid_argument("sat: width out of range");
  if (width == 64) return v;

  bool clamped = false;
  const int64_t result = clamp_signed(v, width, clamped);
  if (event && clamped) *event = true;
  return result;
}

int64_t usat(int64_t v, int width, bool *event) {
  if (width < 1 || width > 63) throw std::invalid_argument("usat: width out of range");

  const int64_t high = static_cast<int64_t>((uint64_t{1} << width) - 1);
  const int64_t result = v > high ? high : (v < 0 ? 0 : v);
  if (event && result != v) *event = true;
  return result;
}

Cplx cmul(const Cplx &a, const Cplx &b) {
  Cplx result;
  result.re = a.re * b.re - a.im * b.im;
  result.im = a.re * b.im + a.im * b.re;
  return result;
}

Cplx twiddle(uint32_t m, uint32_t k) {
  if (m == 0 || (m & (m - 1)) != 0) throw std::invalid_argument("twiddle: length is not a power of two");

  // Keep the operation order of the definition so every length gives the same angle
  const double angle = 2.0 * kPi * static_cast<double>(k) / static_cast<double>(m);
  Cplx result;
  result.re = round_half_away(std::cos(angle) * 65536.0);
  result.im = round_half_away(-std::sin(angle) * 65536.0);
  return result;
}

uint32_t bitrev(uint32_t i, int log2n) {
  uint32_t result = 0;
  for (int bit = 0; bit < log2n; ++bit) result |= ((i >> bit) & 1u) << (log2n - 1 - bit);
  return result;
}

FftResult fft(const std::vector<Cplx> &in, int log2n, uint32_t scale) {
  if (log2n < kMinLog2n || log2n > kMaxLog2n) throw std::invalid_argument("fft: length out of range");
  const size_t n_points = size_t{1} << log2n;
  if (in.size() != n_points) throw std::invalid_argument("fft: input size does not match length");

  // Reject inputs wider than the datapath
  for (const Cplx &value : in) {
    if (sat(value.re, kDataWidth) != value.re || sat(value.im, kDataWidth) != value.im)
      throw std::invalid_argument("fft: input exceeds 24 bits");
  }

  FftResult result;
  result.out = in;
  std::vector<Cplx> &x = result.out;
  FftEngine engine(x, scale);
  const std::vector<Cplx> &table = twiddle_table();
  int s = 1;

  // Lone radix-2 stage for odd lengths
  if (log2n & 1) {
    const size_t half = n_points / 2;
    const size_t stride = kMaxPoints / n_points;
    for (size_t j = 0; j < half; ++j) {
      const Cplx u = x[j];
      const Cplx v = x[j + half];
      x[j] = engine.bf({u.re + v.re, u.im + v.im}, 1);
      x[j + half] = engine.tw(engine.bf({u.re - v.re, u.im - v.im}, 1), table[j * stride]);
    }
    s = 2;
  }

  // Radix-2^2 stage pairs
  while (s <= log2n) {
    const size_t l1 = n_points >> s;
    const size_t l2 = l1 / 2;
    const size_t stride = kMaxPoints / (2 * l1);

    for (size_t b = 0; b < n_points; b += 2 * l1) {
      for (size_t j = 0; j < l1; ++j) engine.butterfly(b + j, b + j + l1, s);

      for (size_t j = 0; j < l2; ++j) x[b + l1 + l2 + j] = engine.negj(x[b + l1 + l2 + j]);

      for (size_t h = 0; h < 2; ++h) {
        for (size_t j = 0; j < l2; ++j) engine.butterfly(b + h * l1 + j, b + h * l1 + j + l2, s + 1);
      }

      if (s + 1 < log2n) {
        for (size_t h = 0; h < 2; ++h) {
          for (size_t m = 0; m < 2; ++m) {
            for (size_t j = 0; j < l2; ++j) {
              const size_t i = b + h * l1 + m * l2 + j;
              x[i] = engine.tw(x[i], table[(h + 2 * m) * j * stride]);
            }
          }
        }
      }
    }
    s += 2;
  }

  result.sat_events = engine.events();
  return result;
}

uint32_t crc32_bytes(const uint8_t *data, size_t length) {
  const CrcTables &t = crc_tables();
  uint32_t crc = 0xFFFFFFFFu;
  size_t pos = 0;

  // Fold four bytes per step, then finish bytewise
  for (; pos + 4 <= length; pos += 4) {
    crc ^= uint32_t{data[pos]} | uint32_t{data[pos + 1]} << 8 | uint32_t{data[pos + 2]} << 16 |
           uint32_t{data[pos + 3]} << 24;
    crc = t[3][crc & 0xFFu] ^ t[2][(crc >> 8) & 0xFFu] ^ t[1][(crc >> 16) & 0xFFu] ^ t[0][crc >> 24];
  }
  for (; pos < length; ++pos) crc = (crc >> 8) ^ t[0][(crc ^ data[pos]) & 0xFFu];

  return crc ^ 0xFFFFFFFFu;
}

uint16_t log2_q(uint32_t x) {
  if (x == 0) return 0;

  int e = 31;
  while (((x >> e) & 1u) == 0) --e;
  const uint32_t f = ((x << (31 - e)) >> 20) & 0x7FFu;
  const int64_t value = (int64_t{e} << 11) + f + kCorrection[f >> 7];
  return static_cast<uint16_t>(usat(value, 16));
}

namespace {

// Shift a sum back under 2**28 and pack it with its exponent
uint32_t normalize(uint64_t x, uint32_t exponent) {
  if (x >> 32) throw std::invalid_argument("accumulator: sum reaches 2**32");
  uint32_t shift = 0;
  while ((x >> shift) > kMantissaMask) ++shift;
  if (exponent + shift > 15) throw std::invalid_argument("accumulator: exponent beyond 4 bits");
  return (exponent + shift) << kMantissaWidth | static_cast<uint32_t>(x >> shift);
}

}  // namespace

uint32_t acc_first(uint64_t q) {
  if (q > (uint64_t{1} << 31)) throw std::invalid_argument("accumulator: power above 2**31");
  return normalize(q, 0);
}

uint32_t acc_add(uint32_t cell, uint64_t q) {
  if (q > (uint64_t{1} << 31)) throw std::invalid_argument("accumulator: power above 2**31");
  const uint32_t exponent = cell >> kMantissaWidth;
  return normalize(uint64_t{cell & kMantissaMask} + (q >> exponent), exponent);
}

uint32_t log2_cell(uint32_t cell) {
  const uint32_t mantissa = cell & kMantissaMask;
  const uint32_t exponent = cell >> kMantissaWidth;
  if (mantissa == 0) return 0;

  int lead = kMantissaWidth - 1;
  while (((mantissa >> lead) & 1u) == 0) --lead;
  const uint32_t f = lead >= 11 ? (mantissa >> (lead - 11)) & 0x7FFu : (mantissa << (11 - lead)) & 0x7FFu;
  return ((static_cast<uint32_t>(lead) + exponent) << 11) + f + static_cast<uint32_t>(kCorrection[f >> 7]);
}

uint16_t map_value(uint32_t cell, uint32_t map_shift, bool *clamped) {
  const int64_t value = int64_t{log2_cell(cell)} - 2048 * int64_t{map_shift};
  if (value > 65535 && clamped) *clamped = true;
  return static_cast<uint16_t>(std::min<int64_t>(std::max<int64_t>(value, 0), 65535));
}

uint64_t udiv(uint64_t a, uint64_t b, int width) {
  if (width < 1 || width > 64) throw std::invalid_argument("udiv: width out of range");

  const uint64_t largest = width == 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  if (b == 0) return largest;
  const uint64_t quotient = a / b;
  return quotient > largest ? largest : quotient;
}

}  // namespace hr
