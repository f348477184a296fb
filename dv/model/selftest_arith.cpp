// Self-test of the reference arithmetic
#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "hr_model_arith.h"

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int64_t kFullScale = int64_t{1} << 23;
constexpr double kTwiddleError = 0.5 * 1.4142135623730951 / 65536.0;
constexpr double kRoundError = 0.5 * 1.4142135623730951;

int check_count = 0;
int failure_count = 0;

void check(bool ok, const std::string &what) {
  ++check_count;
  if (ok) return;
  ++failure_count;
  if (failure_count <= 40) std::printf("  fail: %s\n", what.c_str());
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string cplx_text(const hr::Cplx &value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

bool same(const hr::Cplx &a, const hr::Cplx &b) { return a.re == b.re && a.im == b.im; }

void report_group(const char *name, int first_check, int first_failure) {
  std::printf("%-10s %5d checks, %d failed\n", name, check_count - first_check, failure_count - first_failure);
}

// Draw uniformly from [low, high] with a fixed, library-independent mapping
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  int64_t range(int64_t low, int64_t high) {
    const uint64_t span = static_cast<uint64_t>(high - low) + 1;
    return low + static_cast<int64_t>(engine_() % span);
  }
  uint64_t bits() { return engine_(); }

 private:
  std::mt19937_64 engine_;
};

std::vector<hr::Cplx> random_vector(Random &random, size_t length, int64_t limit) {
  std::vector<hr::Cplx> values(length);
  for (hr::Cplx &value : values) {
    value.re = random.range(-limit, limit);
    value.im = random.range(-limit, limit);
  }
  return values;
}

struct Complex64 {
  double re = 0.0;
  double im = 0.0;
};

// Compute the float64 DFT in natural order
std::vector<Complex64> reference_dft(const std::vector<hr::Cplx> &in) {
  const size_t n_points = in.size();
  std::vector<double> cosine(n_points);
  std::vector<double> sine(n_points);
  for (size_t m = 0; m < n_points; ++m) {
    const double angle = 2.0 * kPi * static_cast<double>(m) / static_cast<double>(n_points);
    cosine[m] = std::cos(angle);
    sine[m] = std::sin(angle);
  }

  std::vector<Complex64> out(n_points);
  for (size_t k = 0; k < n_points; ++k) {
    double re = 0.0;
    double im = 0.0;
    for (size_t t = 0; t < n_points; ++t) {
      const size_t m = (t * k) % n_points;
      const double xr = static_cast<double>(in[t].re);
      const double xi = static_cast<double>(in[t].im);
      re += xr * cosine[m] + xi * sine[m];
      im += xi * cosine[m] - xr * sine[m];
    }
    out[k] = {re, im};
  }
  return out;
}

double magnitude(const hr::Cplx &value) {
  return std::hypot(static_cast<double>(value.re), static_cast<double>(value.im));
}

double max_magnitude(const std::vector<hr::Cplx> &values) {
  double largest = 0.0;
  for (const hr::Cplx &value : values) largest = std::max(largest, magnitude(value));
  return largest;
}

// List the stage counts after which a twiddle multiply is applied
std::vector<int> twiddle_levels(int log2n) {
  std::vector<int> levels;
  int s = 1;
  if (log2n & 1) {
    levels.push_back(1);
    s = 2;
  }
  for (; s <= log2n; s += 2) {
    if (s + 1 < log2n) levels.push_back(s + 1);
  }
  return levels;
}

// Bound the per-bin error of an unscaled transform against the exact DFT.
// A twiddle level after L stages holds N/2^L values that feed each bin with
// unit gain. Each carries at most 0.5 LSB of rounding per part and a twiddle
// error of at most sqrt(2)/2 LSB of Q1.16 times its magnitude, which is at
// most 2^L times the largest input magnitude. The 1.0001 factor covers the
// twiddle magnitude slightly above one in later levels.
double unscaled_bound(int log2n, double input_peak) {
  const double n_points = std::ldexp(1.0, log2n);
  double bound = 0.0;
  for (int level : twiddle_levels(log2n)) {
    const double fan_in = n_points / std::ldexp(1.0, level);
    bound += fan_in * (kRoundError + std::ldexp(input_peak, level) * 1.0001 * kTwiddleError);
  }
  return 1.0001 * bound + 1e-9 * n_points * input_peak;
}

// Bound the per-bin error of a transform that halves at every stage against
// the exact DFT / N. Rounding after L stages reaches each bin through N/2^L
// values and n - L halvings, so every rounding level adds at most 0.5 LSB per
// part and magnitudes never grow beyond the input peak.
double scaled_bound(int log2n, double input_peak) {
  const double levels = static_cast<double>(twiddle_levels(log2n).size());
  return 1.0001 * ((log2n + levels) * kRoundError + levels * input_peak * 1.0001 * kTwiddleError);
}

uint32_t table_crc(const uint8_t *data, size_t length) {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> entries{};
    for (uint32_t byte = 0; byte < 256; ++byte) {
      uint32_t crc = byte << 24;
      for (int bit = 0; bit < 8; ++bit) crc = (crc << 1) ^ ((crc & 0x80000000u) ? 0x04C11DB7u : 0u);
      entries[byte] = crc;
    }
    return entries;
  }();

  // Run the MSB-first table on bit-reversed bytes, then reverse the register
  auto reflect8 = [](uint32_t value) {
    uint32_t result = 0;
    for (int bit = 0; bit < 8; ++bit) result |= ((value >> bit) & 1u) << (7 - bit);
    return result;
  };
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) crc = (crc << 8) ^ table[((crc >> 24) ^ reflect8(data[i])) & 0xFFu];
  uint32_t reflected = 0;
  for (int bit = 0; bit < 32; ++bit) reflected |= ((crc >> bit) & 1u) << (31 - bit);
  return reflected ^ 0xFFFFFFFFu;
}

void test_rnd(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check hand-worked values and ties
  struct Case {
    int64_t value;
    int shift;
    int64_t expected;
  };
  const Case cases[] = {
      {12345, 0, 12345},   {-12345, 0, -12345}, {5, 1, 2},           {7, 1, 4},          {-5, 1, -2},
      {-7, 1, -4},         {1, 1, 0},           {-1, 1, 0},          {3, 1, 2},          {-3, 1, -2},
      {6, 2, 2},           {10, 2, 2},          {-6, 2, -2},         {-10, 2, -2},       {9, 2, 2},
      {11, 2, 3},          {-9, 2, -2},         {-11, 2, -3},        {229376, 16, 4},    {163840, 16, 2},
      {-163840, 16, -2},   {-229376, 16, -4},   {163841, 16, 3},     {-163841, 16, -3},  {32767, 16, 0},
      {-32769, 16, -1},    {-32768, 16, 0},     {32768, 16, 0},      {98304, 16, 2},     {-98304, 16, -2},
  };
  for (const Case &c : cases) {
    const int64_t got = hr::rnd(c.value, c.shift);
    check(got == c.expected, "rnd(" + std::to_string(c.value) + ", " + std::to_string(c.shift) + ") = " +
                                 std::to_string(got) + ", expected " + std::to_string(c.expected));
  }

  // Compare random values with the FPU round-to-nearest-even
  for (int i = 0; i < 20000; ++i) {
    const int64_t value = random.range(-(int64_t{1} << 50), int64_t{1} << 50);
    const int shift = static_cast<int>(random.range(0, 24));
    const double expected = std::nearbyint(std::ldexp(static_cast<double>(value), -shift));
    const int64_t got = hr::rnd(value, shift);
    check(static_cast<double>(got) == expected, "rnd(" + std::to_string(value) + ", " + std::to_string(shift) +
                                                    ") = " + std::to_string(got));
  }
  report_group("rnd", first_check, first_failure);
}

void test_saturation() {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check signed 24-bit bounds and event flags
  struct Case {
    int64_t value;
    int width;
    int64_t expected;
    bool event;
  };
  const Case signed_cases[] = {
      {kFullScale - 1, 24, kFullScale - 1, false}, {kFullScale, 24, kFullScale - 1, true},
      {-kFullScale, 24, -kFullScale, false},       {-kFullScale - 1, 24, -kFullScale, true},
      {0, 24, 0, false},                           {int64_t{1} << 40, 24, kFullScale - 1, true},
      {-(int64_t{1} << 40), 24, -kFullScale, true}, {1, 1, 0, true},
      {-1, 1, -1, false},                          {-2, 1, -1, true},
      {INT64_MIN, 64, INT64_MIN, false},           {131071, 18, 131071, false},
      {131072, 18, 131071, true},
  };
  for (const Case &c : signed_cases) {
    bool event = false;
    const int64_t got = hr::sat(c.value, c.width, &event);
    check(got == c.expected && event == c.event, "sat(" + std::to_string(c.value) + ", " +
                                                     std::to_string(c.width) + ") = " + std::to_string(got));
  }

  // Check unsigned 16-bit bounds
  const Case unsigned_cases[] = {
      {0, 16, 0, false}, {65535, 16, 65535, false}, {65536, 16, 65535, true}, {-1, 16, 0, true},
      {-kFullScale, 16, 0, true},
  };
  for (const Case &c : unsigned_cases) {
    bool event = false;
    const int64_t got = hr::usat(c.value, c.width, &event);
    check(got == c.expected && event == c.event, "usat(" + std::to_string(c.value) + ", " +
                                                     std::to_string(c.width) + ") = " + std::to_string(got));
  }

  // Check that an in-range value leaves a raised flag alone
  bool event = true;
  hr::sat(5, 24, &event);
  check(event, "sat clears an event it did not raise");
  report_group("sat", first_check, first_failure);
}

void test_cmul_and_bitrev() {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check exact products, including full-scale corners
  check(same(hr::cmul({3, 4}, {5, -6}), {39, 2}), "cmul (3,4)(5,-6)");
  check(same(hr::cmul({-kFullScale, -kFullScale}, {65536, -65536}),
             {-kFullScale * 65536 * 2, 0}),
        "cmul full-scale corner");
  check(same(hr::cmul({kFullScale - 1, -kFullScale}, {0, -65536}),
             {-kFullScale * 65536, -(kFullScale - 1) * 65536}),
        "cmul by -j");

  // Check bit reversal
  check(hr::bitrev(1, 10) == 512, "bitrev(1, 10)");
  check(hr::bitrev(3, 4) == 12, "bitrev(3, 4)");
  check(hr::bitrev(6, 4) == 6, "bitrev(6, 4)");
  check(hr::bitrev(0x155, 9) == 0x155, "bitrev(0x155, 9)");
  check(hr::bitrev(0x001, 5) == 0x10, "bitrev(1, 5)");
  check(hr::bitrev(0x3FF, 10) == 0x3FF, "bitrev(0x3ff, 10)");
  report_group("cmul", first_check, first_failure);
}

void test_twiddle() {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check hand-worked constants
  struct Case {
    uint32_t m;
    uint32_t k;
    hr::Cplx expected;
  };
  const Case cases[] = {
      {1024, 0, {65536, 0}},       {4, 1, {0, -65536}},         {4, 2, {-65536, 0}},
      {4, 3, {0, 65536}},          {8, 1, {46341, -46341}},     {16, 1, {60547, -25080}},
      {16, 3, {25080, -60547}},    {1024, 1, {65535, -402}},    {1024, 256, {0, -65536}},
  };
  for (const Case &c : cases) {
    const hr::Cplx got = hr::twiddle(c.m, c.k);
    check(same(got, c.expected), "twiddle(" + std::to_string(c.m) + ", " + std::to_string(c.k) + ") = " +
                                     cplx_text(got));
  }

  // Check that every shorter table is a subsample of the longest
  for (uint32_t m = 2; m <= 1024; m *= 2) {
    for (uint32_t k = 0; k < m; ++k) {
      const hr::Cplx got = hr::twiddle(m, k);
      check(same(got, hr::twiddle(1024, k * (1024 / m))), "twiddle(" + std::to_string(m) + ", " +
                                                              std::to_string(k) + ") differs from the long table");
    }
  }

  // Check the 18-bit range and the distance from a rounding tie
  double closest_tie = 1.0;
  for (uint32_t k = 0; k < 1024; ++k) {
    const hr::Cplx got = hr::twiddle(1024, k);
    check(got.re >= -65536 && got.re <= 65536 && got.im >= -65536 && got.im <= 65536,
          "twiddle(1024, " + std::to_string(k) + ") exceeds 1.0");
    const double angle = 2.0 * kPi * k / 1024.0;
    for (double scaled : {std::cos(angle) * 65536.0, std::sin(angle) * 65536.0}) {
      const double fraction = std::fabs(scaled - std::floor(scaled) - 0.5);
      if (std::fabs(scaled - std::round(scaled)) > 1e-9) closest_tie = std::min(closest_tie, fraction);
    }
  }
  check(closest_tie > 1e-6, "a twiddle lies within 1e-6 LSB of a rounding tie");
  std::printf("           closest non-exact twiddle is %.3g LSB from a tie\n", closest_tie);
  report_group("twiddle", first_check, first_failure);
}

void test_crc(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check the standard check value and the empty payload
  const char *digits = "123456789";
  const uint32_t got = hr::crc32_bytes(reinterpret_cast<const uint8_t *>(digits), std::strlen(digits));
  check(got == 0xCBF43926u, "crc of 123456789 = " + hex(got));
  check(hr::crc32_bytes(nullptr, 0) == 0, "crc of an empty payload");

  // Check ten beats of random payload against the bytewise table
  std::vector<uint8_t> payload(160);
  for (uint8_t &byte : payload) byte = static_cast<uint8_t>(random.bits());
  const uint32_t model = hr::crc32_bytes(payload.data(), payload.size());
  const uint32_t expected = table_crc(payload.data(), payload.size());
  check(model == expected, "crc of 160 bytes = " + hex(model) + ", expected " + hex(expected));

  // Check every short length to reach each tail path
  for (size_t length = 0; length <= 64; ++length) {
    const uint32_t short_model = hr::crc32_bytes(payload.data(), length);
    check(short_model == table_crc(payload.data(), length), "crc of " + std::to_string(length) + " bytes");
  }
  report_group("crc32", first_check, first_failure);
}

void test_log2(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Recompute the correction table from its definition
  const int64_t correction[16] = {27, 73, 109, 137, 156, 169, 175, 176, 171, 161, 147, 128, 106, 80, 50, 17};
  for (int i = 0; i < 16; ++i) {
    const double middle = (i + 0.5) / 16.0;
    const int64_t value = static_cast<int64_t>(std::round(2048.0 * (std::log2(1.0 + middle) - middle)));
    check(value == correction[i], "correction entry " + std::to_string(i) + " = " + std::to_string(value));
  }

  // Check zero, powers of two, hand-worked values and the top clamp
  check(hr::log2_q(0) == 0, "lg(0)");
  for (int e = 0; e < 32; ++e) {
    const uint16_t got = hr::log2_q(uint32_t{1} << e);
    check(got == e * 2048 + 27, "lg(2^" + std::to_string(e) + ") = " + std::to_string(got));
  }
  check(hr::log2_q(3) == 3243, "lg(3)");
  check(hr::log2_q(0xFFFFFFFFu) == 65535, "lg(0xffffffff) clamps");
  check(hr::log2_q(0xFEF00000u) == 65535, "lg(0xfef00000) clamps");
  check(hr::log2_q(0xFEE00000u) == 65535, "lg(0xfee00000) reaches the top unclamped");
  check(hr::log2_q(0xF0000000u) == 31 * 2048 + 1792 + 50, "lg(0xf0000000)");

  // Check every correction entry at the start of its segment
  for (int i = 0; i < 16; ++i) {
    const uint32_t x = (uint32_t{1} << 11) | (uint32_t(i) << 7);
    const int64_t expected = 11 * 2048 + i * 128 + correction[i];
    check(hr::log2_q(x) == expected, "lg(" + std::to_string(x) + ") = " + std::to_string(hr::log2_q(x)));
  }

  // Compare with floating log2 over a dense low range and log-uniform samples
  double worst = 0.0;
  auto compare = [&worst](uint32_t x) {
    const double error = std::fabs(hr::log2_q(x) / 2048.0 - std::log2(static_cast<double>(x)));
    worst = std::max(worst, error);
    check(error < 0.014, "lg(" + std::to_string(x) + ") error " + std::to_string(error));
  };
  for (uint32_t x = 1; x < (1u << 16); ++x) compare(x);
  for (int i = 0; i < 200000; ++i) {
    const int e = static_cast<int>(random.range(0, 31));
    const uint32_t low = static_cast<uint32_t>(random.bits()) & ((uint32_t{1} << e) - 1);
    compare((uint32_t{1} << e) | low);
  }
  std::printf("           worst log2 error %.5f octave\n", worst);
  report_group("log2", first_check, first_failure);
}

// Pack a mantissa and exponent the way the accumulator cell holds them
uint32_t cell_of(uint32_t mantissa, uint32_t exponent) { return exponent << 28 | mantissa; }

// Log2 of the cell's whole value m 2**e in 64 bits, f taken after the leading one of the product
int64_t wide_log2(uint32_t cell) {
  static const int64_t correction[16] = {27, 73, 109, 137, 156, 169, 175, 176, 171, 161, 147, 128, 106, 80, 50, 17};
  const uint64_t value = uint64_t{cell & 0x0FFFFFFFu} << (cell >> 28);
  if (value == 0) return 0;
  int lead = 63;
  while (((value >> lead) & 1u) == 0) --lead;
  const int64_t fraction = static_cast<int64_t>(((value << (63 - lead)) >> 52) & 0x7FF);
  return int64_t{lead} * 2048 + fraction + correction[fraction >> 7];
}

void test_accumulator(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Keep sums below 2**28 exact at exponent 0
  check(hr::acc_first(0) == 0, "first power 0");
  check(hr::acc_first(0x0FFFFFFF) == 0x0FFFFFFFu, "first power 2**28 - 1");
  check(hr::acc_add(hr::acc_first(0x07FFFFFF), 1) == 0x08000000u, "2**27 - 1 plus 1");
  check(hr::acc_add(hr::acc_first(0x0FFFFFFE), 1) == 0x0FFFFFFFu, "2**28 - 2 plus 1");
  for (int run = 0; run < 2000; ++run) {
    const int count = static_cast<int>(random.range(1, 192));
    const uint64_t budget = (uint64_t{1} << 28) - 1;
    uint64_t total = 0;
    uint32_t cell = 0;
    for (int v = 0; v < count; ++v) {
      const uint64_t q = static_cast<uint64_t>(random.range(0, static_cast<int64_t>((budget - total) / (count - v))));
      cell = v == 0 ? hr::acc_first(q) : hr::acc_add(cell, q);
      total += q;
    }
    check(cell == total, "exact sum " + std::to_string(total) + " gave cell " + hex(cell));
  }

  // Normalize a first power by 1 to 4 bits
  check(hr::acc_first(uint64_t{1} << 28) == cell_of(0x08000000, 1), "first power 2**28");
  check(hr::acc_first(0x1FFFFFFF) == cell_of(0x0FFFFFFF, 1), "first power 2**29 - 1");
  check(hr::acc_first(uint64_t{1} << 29) == cell_of(0x08000000, 2), "first power 2**29");
  check(hr::acc_first(uint64_t{1} << 30) == cell_of(0x08000000, 3), "first power 2**30");
  check(hr::acc_first(uint64_t{1} << 31) == cell_of(0x08000000, 4), "first power 2**31");

  // Normalize a sum by 1 to 4 bits from exponent 0
  const uint32_t full = cell_of(0x0FFFFFFF, 0);
  check(hr::acc_add(full, 1) == cell_of(0x08000000, 1), "2**28 - 1 plus 1");
  check(hr::acc_add(full, 0x20000000) == cell_of(0x0BFFFFFF, 2), "2**28 - 1 plus 2**29");
  check(hr::acc_add(full, 0x30000001) == cell_of(0x08000000, 3), "2**28 - 1 plus 0x30000001");
  check(hr::acc_add(full, uint64_t{1} << 31) == cell_of(0x08FFFFFF, 4), "2**28 - 1 plus 2**31");

  // Add at a raised exponent, the power shifted down first
  check(hr::acc_add(cell_of(0x0FFFFFFF, 4), 0x7FFFFFFF) == cell_of(0x0BFFFFFF, 5), "0x0FFFFFFF e 4 plus 0x7FFFFFFF");
  check(hr::acc_add(cell_of(0x0000FFFF, 2), 0x10) == cell_of(0x00010003, 2), "small mantissa at exponent 2");

  // Truncate the power shift and the normalization
  check(hr::acc_add(cell_of(0x08000000, 3), 7) == cell_of(0x08000000, 3), "7 >> 3 adds nothing");
  check(hr::acc_add(cell_of(0x08000000, 3), 15) == cell_of(0x08000001, 3), "15 >> 3 adds 1");
  check(hr::acc_first(0x7FFFFFFF) == cell_of(0x0FFFFFFF, 3), "2**31 - 1 truncates to 0x0FFFFFFF e 3");
  check(hr::acc_add(cell_of(0x0FFFFFFF, 0), 2) == cell_of(0x08000000, 1), "0x10000001 loses its low bit");

  // Hold 192 powers of 2**31 at exponent 11 without overflow
  uint32_t loud = hr::acc_first(uint64_t{1} << 31);
  for (int v = 1; v < 192; ++v) loud = hr::acc_add(loud, uint64_t{1} << 31);
  check(loud == cell_of(0x0C000000, 11), "192 times 2**31 gave " + hex(loud));

  // Follow random sums within the truncation of every step
  for (int run = 0; run < 2000; ++run) {
    uint32_t cell = 0;
    double total = 0.0;
    int steps = 0;
    for (int v = 0; v < 192; ++v) {
      const uint64_t q = static_cast<uint64_t>(random.range(0, int64_t{1} << 31));
      cell = v == 0 ? hr::acc_first(q) : hr::acc_add(cell, q);
      total += static_cast<double>(q);
      steps += 2;
    }
    const double value = static_cast<double>(cell & 0x0FFFFFFFu) * std::ldexp(1.0, static_cast<int>(cell >> 28));
    const double loss = total - value;
    check(loss >= 0.0 && loss <= steps * std::ldexp(1.0, static_cast<int>(cell >> 28)),
          "random sum lost " + std::to_string(loss));
    check((cell & 0x0FFFFFFFu) >= 0x08000000u || (cell >> 28) == 0, "cell " + hex(cell) + " not normalized");
  }
  report_group("acc", first_check, first_failure);
}

void test_map(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Work out lgx by hand at zero, 3 (f 1024, C[8] 171) and a few cells at raised exponents
  check(hr::log2_cell(0) == 0, "lgx(0)");
  check(hr::log2_cell(cell_of(0, 7)) == 0, "lgx of a zero mantissa");
  check(hr::log2_cell(cell_of(3, 0)) == 2048 + 1024 + 171, "lgx(3, 0)");
  check(hr::log2_cell(cell_of(0x08000000, 3)) == 30 * 2048 + 27, "lgx(2**27, 3)");
  check(hr::log2_cell(cell_of(0x08000000, 4)) == 31 * 2048 + 27, "lgx(2**27, 4)");
  check(hr::log2_cell(cell_of(0x09FFD800, 5)) == 32 * 2048 + 511 + 137, "lgx(0x09FFD800, 5)");
  check(hr::log2_cell(cell_of(0x0FFFFFFF, 15)) == 42 * 2048 + 2047 + 17, "lgx(0x0FFFFFFF, 15) takes 17 bits");

  // Match lg at exponent 0 and shift 0
  for (uint32_t x = 0; x < (1u << 16); ++x) {
    check(hr::map_value(hr::acc_first(x), 0) == hr::log2_q(x), "map equals lg at " + std::to_string(x));
  }
  for (int i = 0; i < 200000; ++i) {
    const uint32_t x = static_cast<uint32_t>(random.bits()) & ((uint32_t{1} << random.range(1, 28)) - 1);
    bool clamped = false;
    check(hr::map_value(hr::acc_first(x), 0, &clamped) == hr::log2_q(x) && !clamped,
          "map equals lg at " + std::to_string(x));
  }

  // Match the log2 of the whole value m 2**e wherever it fits 16 bits
  for (int i = 0; i < 200000; ++i) {
    const uint32_t exponent = static_cast<uint32_t>(random.range(0, 15));
    const uint32_t mantissa = static_cast<uint32_t>(random.bits()) & ((uint32_t{1} << random.range(1, 28)) - 1);
    const uint32_t cell = cell_of(mantissa, exponent);
    const uint32_t shift = static_cast<uint32_t>(random.range(0, 31));
    const int64_t expected = std::min<int64_t>(std::max<int64_t>(wide_log2(cell) - 2048 * int64_t{shift}, 0), 65535);
    bool clamped = false;
    const uint16_t got = hr::map_value(cell, shift, &clamped);
    check(got == expected && clamped == (wide_log2(cell) - 2048 * int64_t{shift} > 65535),
          "map of " + hex(cell) + " at shift " + std::to_string(shift) + " = " + std::to_string(got));
  }

  // Clamp at 65535 with an event only above it: f 2030 with C[15] 17 reaches 65535 exactly
  bool clamped = false;
  check(hr::map_value(cell_of(0x08000000 | 2030 << 16, 4), 0, &clamped) == 65535 && !clamped, "65535 unclamped");
  check(hr::map_value(cell_of(0x08000000 | 2031 << 16, 4), 0, &clamped) == 65535 && clamped, "65536 clamps");
  clamped = false;
  check(hr::map_value(cell_of(0x08000000, 5), 0, &clamped) == 65535 && clamped, "lgx 65563 clamps");
  clamped = false;
  check(hr::map_value(cell_of(0x08000000, 5), 1, &clamped) == 65563 - 2048 && !clamped, "lgx 65563 at shift 1");
  check(hr::map_value(cell_of(0x0FFFFFFF, 15), 31, &clamped) == 88080 - 63488 && !clamped, "largest cell at shift 31");

  // Clamp at 0 without an event
  check(hr::map_value(cell_of(1, 0), 1, &clamped) == 0 && !clamped, "lgx 27 at shift 1");
  check(hr::map_value(cell_of(0x00100000, 0), 20, &clamped) == 27 && !clamped, "2**20 at shift 20");
  check(hr::map_value(cell_of(0x000FFFFF, 0), 20, &clamped) == 2047 + 17 - 2048 && !clamped, "2**20 - 1 at shift 20");
  check(hr::map_value(cell_of(0x0007FFFF, 0), 20, &clamped) == 0 && !clamped, "2**19 - 1 at shift 20");
  check(hr::map_value(0, 31, &clamped) == 0 && !clamped, "empty cell at shift 31");
  report_group("map", first_check, first_failure);
}

void test_divider() {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Check floor, quotient clamp and division by zero
  check(hr::udiv(100, 7, 8) == 14, "udiv(100, 7, 8)");
  check(hr::udiv(7, 8, 8) == 0, "udiv(7, 8, 8)");
  check(hr::udiv(255, 1, 8) == 255, "udiv(255, 1, 8)");
  check(hr::udiv(256, 1, 8) == 255, "udiv(256, 1, 8) clamps");
  check(hr::udiv(1000, 3, 8) == 255, "udiv(1000, 3, 8) clamps");
  check(hr::udiv(5, 0, 8) == 255, "udiv(5, 0, 8)");
  check(hr::udiv(0, 0, 4) == 15, "udiv(0, 0, 4)");
  check(hr::udiv(1, 0, 64) == UINT64_MAX, "udiv(1, 0, 64)");
  check(hr::udiv(0xFFFFFFFFull, 0x10000, 16) == 0xFFFF, "udiv(0xffffffff, 0x10000, 16)");
  report_group("divider", first_check, first_failure);
}

void test_fft_directed() {
  const int first_check = check_count;
  const int first_failure = failure_count;
  const int64_t top = kFullScale - 1;

  // Saturate one butterfly sum with both parts over range
  std::vector<hr::Cplx> in(16);
  in[0] = {top, top};
  in[8] = {top, top};
  hr::FftResult result = hr::fft(in, 4, 0);
  check(result.sat_events == 1, "two-sample sum raised " + std::to_string(result.sat_events) + " events");
  for (uint32_t i = 0; i < 16; ++i) {
    const hr::Cplx expected = i < 8 ? hr::Cplx{top, top} : hr::Cplx{0, 0};
    check(same(result.out[i], expected), "two-sample sum out[" + std::to_string(i) + "] = " +
                                             cplx_text(result.out[i]));
  }

  // Saturate the -j rotation and a second-stage difference
  in.assign(16, {});
  in[4] = {-kFullScale, 0};
  result = hr::fft(in, 4, 0);
  check(result.sat_events == 2, "negj case raised " + std::to_string(result.sat_events) + " events");
  for (uint32_t i = 0; i < 16; ++i) {
    const hr::Cplx expected[4] = {{-kFullScale, 0}, {top, 0}, {0, top}, {0, -top}};
    check(same(result.out[i], expected[i / 4]), "negj case out[" + std::to_string(i) + "] = " +
                                                    cplx_text(result.out[i]));
  }

  // Map scaling bit 0 to the first stage and bit n-1 to the last
  in.assign(16, {});
  in[0] = {top, 0};
  in[8] = {top, 0};
  result = hr::fft(in, 4, 0x1);
  check(result.sat_events == 0 && same(result.out[0], {top, 0}), "scale bit 0 halves the first stage");
  result = hr::fft(in, 4, 0x8);
  check(result.sat_events == 1 && same(result.out[0], {4194304, 0}), "scale bit 3 halves the last stage");
  in.assign(32, {});
  in[0] = {top, 0};
  in[16] = {top, 0};
  result = hr::fft(in, 5, 0x01);
  check(result.sat_events == 0 && same(result.out[0], {top, 0}), "scale bit 0 halves the lone radix-2 stage");
  result = hr::fft(in, 5, 0x10);
  check(result.sat_events == 1 && same(result.out[0], {4194304, 0}), "scale bit 4 halves the last stage");

  // Round twiddle products that land on a tie to even
  in.assign(16, {});
  in[1] = {32768, 0};
  result = hr::fft(in, 4, 0);
  check(result.sat_events == 0, "twiddle tie case raised an event");
  const hr::Cplx rotated[4] = {{32768, 0}, {23170, -23170}, {30274, -12540}, {12540, -30274}};
  for (uint32_t i = 0; i < 16; ++i) {
    const hr::Cplx c = rotated[i / 4];
    const hr::Cplx expected[4] = {c, {-c.re, -c.im}, {c.im, -c.re}, {-c.im, c.re}};
    check(same(result.out[i], expected[i % 4]), "twiddle tie case out[" + std::to_string(i) + "] = " +
                                                    cplx_text(result.out[i]));
  }

  // Saturate three twiddle products whose magnitude exceeds full scale
  in.assign(16, {});
  in[1] = {top, top};
  result = hr::fft(in, 4, 0);
  check(result.sat_events == 3, "twiddle overflow raised " + std::to_string(result.sat_events) + " events");
  check(same(result.out[0], {top, top}) && same(result.out[3], {-top, top}), "twiddle overflow bin 0 and 12");
  check(same(result.out[4], {top, 0}) && same(result.out[5], {-top, 0}) && same(result.out[6], {0, -top}) &&
            same(result.out[7], {0, top}),
        "twiddle overflow bins 2, 10, 6 and 14");

  // Halve an impulse at every stage with convergent rounding
  in.assign(16, {});
  in[0] = {100, -100};
  result = hr::fft(in, 4, 0xF);
  bool all_equal = true;
  for (const hr::Cplx &value : result.out) all_equal = all_equal && same(value, {6, -6});
  check(all_equal, "scaled impulse gives (6, -6) in every bin");

  // Reject a wrong length and an input over 24 bits
  bool thrown = false;
  try {
    hr::fft(std::vector<hr::Cplx>(15), 4, 0);
  } catch (const std::invalid_argument &) {
    thrown = true;
  }
  check(thrown, "fft accepts a wrong input length");
  thrown = false;
  in.assign(16, {});
  in[3] = {kFullScale, 0};
  try {
    hr::fft(in, 4, 0);
  } catch (const std::invalid_argument &) {
    thrown = true;
  }
  check(thrown, "fft accepts a 25-bit input");
  report_group("fft hand", first_check, first_failure);
}

void test_fft_random(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  for (int log2n = 4; log2n <= 10; ++log2n) {
    const uint32_t n_points = 1u << log2n;
    const uint32_t all_stages = n_points - 1;

    // Spread an impulse at 0 unchanged into every bin
    for (int trial = 0; trial < 4; ++trial) {
      std::vector<hr::Cplx> in(n_points);
      in[0] = {random.range(-kFullScale, kFullScale - 1), random.range(-kFullScale, kFullScale - 1)};
      const hr::FftResult result = hr::fft(in, log2n, 0);
      bool all_equal = result.sat_events == 0;
      for (const hr::Cplx &value : result.out) all_equal = all_equal && same(value, in[0]);
      check(all_equal, "impulse " + cplx_text(in[0]) + " at N=" + std::to_string(n_points));
    }

    // Compare small random inputs with the float64 DFT
    double worst_ratio = 0.0;
    double last_bound = 0.0;
    for (int trial = 0; trial < 3; ++trial) {
      const std::vector<hr::Cplx> in = random_vector(random, n_points, 2048);
      const hr::FftResult result = hr::fft(in, log2n, 0);
      const std::vector<Complex64> expected = reference_dft(in);
      const double bound = unscaled_bound(log2n, max_magnitude(in));
      last_bound = bound;
      check(result.sat_events == 0, "random input saturated at N=" + std::to_string(n_points));
      for (uint32_t i = 0; i < n_points; ++i) {
        const Complex64 &bin = expected[hr::bitrev(i, log2n)];
        const double error = std::hypot(result.out[i].re - bin.re, result.out[i].im - bin.im);
        worst_ratio = std::max(worst_ratio, error / bound);
        check(error <= bound, "N=" + std::to_string(n_points) + " out[" + std::to_string(i) + "] error " +
                                  std::to_string(error) + " over bound " + std::to_string(bound));
      }
    }

    // Place a complex tone and find its bin after bit reversal
    for (int trial = 0; trial < 3; ++trial) {
      const uint32_t tone = static_cast<uint32_t>(random.range(0, n_points - 1));
      const double amplitude = 2000.0;
      std::vector<hr::Cplx> in(n_points);
      for (uint32_t t = 0; t < n_points; ++t) {
        const double angle = 2.0 * kPi * static_cast<double>((uint64_t{tone} * t) % n_points) / n_points;
        in[t] = {static_cast<int64_t>(std::lround(amplitude * std::cos(angle))),
                 static_cast<int64_t>(std::lround(amplitude * std::sin(angle)))};
      }
      const hr::FftResult result = hr::fft(in, log2n, 0);
      uint32_t peak = 0;
      for (uint32_t i = 1; i < n_points; ++i) {
        if (magnitude(result.out[i]) > magnitude(result.out[peak])) peak = i;
      }
      const double peak_magnitude = magnitude(result.out[peak]);
      double largest_other = 0.0;
      for (uint32_t i = 0; i < n_points; ++i) {
        if (i != peak) largest_other = std::max(largest_other, magnitude(result.out[i]));
      }
      check(peak == hr::bitrev(tone, log2n), "tone " + std::to_string(tone) + " at N=" +
                                                 std::to_string(n_points) + " peaks at position " +
                                                 std::to_string(peak));
      check(std::fabs(peak_magnitude - amplitude * n_points) <=
                unscaled_bound(log2n, max_magnitude(in)) + kRoundError * n_points,
            "tone peak " + std::to_string(peak_magnitude));
      check(largest_other < 0.01 * peak_magnitude, "tone leakage " + std::to_string(largest_other));
    }

    // Check Parseval with every stage halved
    for (int trial = 0; trial < 3; ++trial) {
      const std::vector<hr::Cplx> in = random_vector(random, n_points, int64_t{1} << 21);
      const hr::FftResult result = hr::fft(in, log2n, all_stages);
      double input_energy = 0.0;
      double output_energy = 0.0;
      for (const hr::Cplx &value : in) input_energy += std::pow(magnitude(value), 2);
      for (const hr::Cplx &value : result.out) output_energy += std::pow(magnitude(value), 2);
      const double expected_energy = input_energy / n_points;
      const double delta = scaled_bound(log2n, max_magnitude(in));
      const double tolerance = 2.0 * delta * std::sqrt(n_points * expected_energy) + n_points * delta * delta;
      check(result.sat_events == 0, "scaled random input saturated at N=" + std::to_string(n_points));
      check(std::fabs(output_energy - expected_energy) <= tolerance,
            "Parseval at N=" + std::to_string(n_points) + ": " + std::to_string(output_energy) + " vs " +
                std::to_string(expected_energy) + " tolerance " + std::to_string(tolerance));
    }

    std::printf("           N=%-4u DFT error bound %.1f LSB, worst error %.3f of it\n", n_points, last_bound,
                worst_ratio);
  }

  // Saturate full-scale inputs without scaling
  const std::vector<hr::Cplx> loud = random_vector(random, 1024, kFullScale - 1);
  const hr::FftResult unscaled = hr::fft(loud, 10, 0);
  check(unscaled.sat_events > 0, "full-scale random input raised no event");
  std::printf("           full-scale random input, no scaling: %llu events\n",
              static_cast<unsigned long long>(unscaled.sat_events));
  const std::vector<hr::Cplx> constant(1024, hr::Cplx{kFullScale - 1, -kFullScale});
  const hr::FftResult dc = hr::fft(constant, 10, 0);
  check(dc.sat_events > 0, "full-scale constant raised no event");

  // Keep a full-scale constant exact when every stage halves
  const hr::FftResult dc_scaled = hr::fft(constant, 10, 0x3FF);
  bool exact = dc_scaled.sat_events == 0 && same(dc_scaled.out[0], constant[0]);
  for (uint32_t i = 1; i < 1024; ++i) exact = exact && same(dc_scaled.out[i], {0, 0});
  check(exact, "scaled full-scale constant");
  report_group("fft", first_check, first_failure);
}

void test_fft_speed(Random &random) {
  const int first_check = check_count;
  const int first_failure = failure_count;

  // Time 1,024-point transforms for information, since wall-clock time varies with load
  const std::vector<hr::Cplx> in = random_vector(random, 1024, kFullScale - 1);
  hr::fft(in, 10, 0x3FF);
  const int runs = 500;
  uint64_t sink = 0;
  const auto start = std::chrono::steady_clock::now();
  for (int run = 0; run < runs; ++run) sink += hr::fft(in, 10, static_cast<uint32_t>(run) & 0x3FF).sat_events;
  const auto stop = std::chrono::steady_clock::now();
  const double microseconds = std::chrono::duration<double, std::micro>(stop - start).count() / runs;
  std::printf("           1,024-point fft %.1f us per transform (%llu events)\n", microseconds,
              static_cast<unsigned long long>(sink));
  report_group("fft speed", first_check, first_failure);
}

}  // namespace

int main() {
  Random random(0x48525350ull);

  try {
    test_rnd(random);
    test_saturation();
    test_cmul_and_bitrev();
    test_twiddle();
    test_crc(random);
    test_log2(random);
    test_accumulator(random);
    test_map(random);
    test_divider();
    test_fft_directed();
    test_fft_random(random);
    test_fft_speed(random);
  } catch (const std::exception &error) {
    std::printf("FAIL model_arith: exception %s after %d checks\n", error.what(), check_count);
    return 1;
  }

  if (failure_count > 0) {
    std::printf("FAIL model_arith: %d of %d checks failed\n", failure_count, check_count);
    return 1;
  }
  std::printf("PASS model_arith: %d checks\n", check_count);
  return 0;
}
