// Reference model self-test
#include <chrono>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "hr_model.h"

namespace {

using hr::Cplx;
using hr::Descriptor;
using hr::Tables;

constexpr double kPi = 3.14159265358979323846;

int checks = 0;
int failures = 0;

void check(bool condition, const std::string &what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

void check_equal(int64_t got, int64_t expected, const std::string &what) {
  check(got == expected,
        what + ": got " + std::to_string(got) + ", expected " + std::to_string(expected));
}

void check_near(double got, double expected, double tolerance, const std::string &what) {
  check(std::fabs(got - expected) <= tolerance, what + ": got " + std::to_string(got) +
                                                    ", expected " + std::to_string(expected) +
                                                    " within " + std::to_string(tolerance));
}

void section(const char *name) { std::printf("%s\n", name); }

// Fill unit calibration, flat windows and a straight antenna table in both banks
Tables unit_tables() {
  Tables tables;
  for (int bank = 0; bank < 2; ++bank) {
    tables.range_window[bank].fill(32767);
    tables.doppler_window[bank].fill(32767);
    tables.rx_cal[bank].fill(Cplx{16384, 0});
    tables.va_cal[bank].fill(Cplx{16384, 0});
    for (uint16_t v = 0; v < 192; ++v) tables.antenna[bank][v] = uint16_t(0x8000 | (v & 0x7F) << 4);
  }
  return tables;
}

Descriptor small_descriptor(uint32_t log2_samples) {
  Descriptor desc;
  desc.log2_samples = log2_samples;
  desc.kept_bins = 16;
  return desc;
}

// Float64 DFT of integer samples, bin k of sum x[n] exp(-j 2 pi k n / N)
std::vector<std::complex<double>> reference_dft(const std::vector<Cplx> &x) {
  const size_t length = x.size();
  std::vector<std::complex<double>> spectrum(length);
  for (size_t k = 0; k < length; ++k) {
    std::complex<double> sum = 0;
    for (size_t n = 0; n < length; ++n) {
      const double angle = -2.0 * kPi * double((k * n) % length) / double(length);
      sum += std::complex<double>(double(x[n].re), double(x[n].im)) *
             std::complex<double>(std::cos(angle), std::sin(angle));
    }
    spectrum[k] = sum;
  }
  return spectrum;
}

double cabs(const Cplx &value) { return std::hypot(double(value.re), double(value.im)); }

// Bound the error of a fully scaled transform of n stages. Each stage adds at
// most one rounding at the butterfly and one at the twiddle (0.5 sqrt 2 each)
// plus the twiddle quantization (0.5 sqrt 2 / 65536 relative) on values no
// larger than the input peak. Halving butterflies never grow an earlier error.
double fft_error_bound(int log2n, double peak) {
  const double rounding = 0.5 * std::sqrt(2.0);
  return log2n * (2.0 * rounding + peak * rounding / 65536.0);
}

void test_conditioner() {
  section("conditioner");
  Tables tables = unit_tables();
  hr::ChainCounts counts;

  // Pass an impulse with unit calibration and a flat window
  Descriptor desc = small_descriptor(4);
  std::vector<Cplx> raw(16);
  raw[5] = Cplx{1600, -800};
  std::vector<Cplx> out = hr::condition_channel(raw, 3, desc, tables, &counts);
  check_equal(int64_t(out.size()), 16, "impulse length");
  for (int n = 0; n < 16; ++n) {
    const Cplx expected = n == 5 ? Cplx{1500, -750} : Cplx{-100, 50};
    check_equal(out[n].re, expected.re, "impulse re " + std::to_string(n));
    check_equal(out[n].im, expected.im, "impulse im " + std::to_string(n));
  }
  check_equal(int64_t(counts.cal_saturation), 0, "impulse saturation count");

  // Rotate by j through the RX 3 entry of bank 1 only
  tables.rx_cal[1][3] = Cplx{0, 16384};
  desc.bank_rx_cal = true;
  out = hr::condition_channel(raw, 3, desc, tables, &counts);
  check_equal(out[5].re, 750, "rotated impulse re");
  check_equal(out[5].im, 1500, "rotated impulse im");
  check_equal(out[0].re, -50, "rotated floor re");
  check_equal(out[0].im, -100, "rotated floor im");
  out = hr::condition_channel(raw, 2, desc, tables, &counts);
  check_equal(out[5].re, 1500, "other RX keeps unit calibration");

  // Round the DC estimate to even on a tie
  desc = small_descriptor(4);
  raw.assign(16, Cplx{});
  raw[0] = Cplx{24, 40};  // means 1.5 and 2.5 both round to 2
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[0].re, 22, "DC tie re at 0");
  check_equal(out[0].im, 38, "DC tie im at 0");
  check_equal(out[1].re, -2, "DC tie re at 1");
  check_equal(out[1].im, -2, "DC tie im at 1");

  // Round the calibration product to even on a tie
  tables = unit_tables();
  tables.rx_cal[0][0] = Cplx{8192, 0};
  const int64_t pattern[4] = {3, -3, 5, -5};
  const int64_t halved[4] = {2, -2, 2, -2};
  for (int n = 0; n < 16; ++n) raw[n] = Cplx{pattern[n % 4], 0};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  for (int n = 0; n < 4; ++n)
    check_equal(out[n].re, halved[n], "calibration tie " + std::to_string(n));

  // Saturate the calibration product and count one event per sample
  tables.rx_cal[0][0] = Cplx{32767, 0};
  for (int n = 0; n < 16; ++n) raw[n] = Cplx{n % 2 ? -20000 : 20000, 0};
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(int64_t(counts.cal_saturation), 16, "calibration saturation count");
  check_equal(out[0].re, 32766, "saturated high after window");  // 32767 * 32767 / 32768
  check_equal(out[1].re, -32767, "saturated low after window");  // -32768 * 32767 / 32768

  // Scale by a half-amplitude window
  tables = unit_tables();
  tables.range_window[0].fill(16384);
  for (int n = 0; n < 16; ++n) raw[n] = Cplx{n % 2 ? -1000 : 1000, n % 2 ? 3 : -3};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[0].re, 500, "half window re");
  check_equal(out[0].im, -2, "half window im tie");     // -1.5 rounds to -2
  check_equal(out[1].im, 2, "half window im tie odd");  // 1.5 rounds to 2
}

void test_interference() {
  section("interference detector");
  const Tables tables = unit_tables();

  // Build a zero-mean square wave of 800 - 400j (envelope 1000) with a
  // two-sample burst of ten times that
  Descriptor desc = small_descriptor(6);
  desc.intf_enable = true;
  desc.intf_ratio = 0x40;  // 4.0
  desc.intf_tc = 2;
  desc.est_init = 1000;
  std::vector<Cplx> raw(64);
  for (int n = 0; n < 64; ++n) raw[n] = n % 2 ? Cplx{-800, 400} : Cplx{800, -400};
  raw[20] = Cplx{8000, -4000};
  raw[21] = Cplx{-8000, 4000};

  // Zero the burst and taper seven samples on each side by d / 8
  hr::ChainCounts counts;
  std::vector<Cplx> out = hr::condition_channel(raw, 0, desc, tables, &counts);
  for (int n = 0; n < 64; ++n) {
    int distance = 8;
    if (n < 20) distance = 20 - n;
    if (n > 21) distance = n - 21;
    if (n == 20 || n == 21) distance = 0;
    const int64_t sign = n % 2 ? -1 : 1;
    const int64_t expected = distance >= 8 ? 800 * sign : 100 * distance * sign;
    check_equal(out[n].re, expected, "taper sample re " + std::to_string(n));
    check_equal(out[n].im, -expected / 2, "taper sample im " + std::to_string(n));
  }
  check_equal(int64_t(counts.intf_flagged), 2, "interference flagged count");
  check_equal(int64_t(counts.adc_saturated), 0, "no ADC saturation");

  // Flag by ADC level alone, at and just below the level
  desc.intf_ratio = 0xFF;
  desc.adc_level = 8000;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[20].re, 0, "ADC level flags +level");
  check_equal(out[21].re, 0, "ADC level flags -level");
  check_equal(out[19].re, -100, "ADC taper");
  check_equal(int64_t(counts.adc_saturated), 2, "ADC saturated count");
  check_equal(int64_t(counts.intf_flagged), 2, "ADC samples are flagged");
  desc.adc_level = 8001;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[20].re, 8000, "ADC level above the sample");
  check_equal(int64_t(counts.intf_flagged), 0, "nothing flagged below the level");

  // Leave every sample alone with the detector off
  desc.intf_enable = false;
  desc.intf_ratio = 0;
  desc.adc_level = 1;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[20].re, 8000, "detector off keeps burst");
  check_equal(out[19].re, -800, "detector off keeps neighbour");
  check_equal(int64_t(counts.intf_flagged + counts.adc_saturated), 0,
              "detector off counts nothing");

  // Flag only strictly above est ratio / 16 (env 800 against 400 * 2.0)
  desc = small_descriptor(4);
  desc.intf_enable = true;
  desc.intf_ratio = 0x20;
  desc.intf_tc = 0;
  desc.est_init = 400;
  raw.assign(16, Cplx{});
  for (int n = 0; n < 16; ++n) raw[n] = Cplx{0, n % 2 ? -800 : 800};
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(int64_t(counts.intf_flagged), 0, "equal to threshold is not flagged");
  desc.est_init = 399;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(int64_t(counts.intf_flagged), 16, "flagged samples never lift the estimate");
  check_equal(out[7].im, 0, "every sample zeroed");

  // Track a rising envelope with tc 0, then flag the second rise in full
  // because the quiet pair set the estimate to 100
  const int64_t levels[8] = {800, -800, 1500, -1500, 2900, -2900, 100, -100};
  for (int n = 0; n < 16; ++n) raw[n] = Cplx{levels[n % 8], 0};
  desc.est_init = 400;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  check_equal(out[0].re, 800, "fast estimate passes the first sample");
  check_equal(out[2].re, 1125, "fast estimate tapers 1500 by 6/8");
  check_equal(out[8].re, 0, "fast estimate drops after quiet samples");
  check_equal(int64_t(counts.intf_flagged), 6, "fast estimate flag count");

  // Lag with tc 4. The estimate goes 425, 448, then falls to 426 and 405 on
  // the quiet samples and climbs to 429 and 452, so every 1500 and 2900 is
  // flagged and the 100 samples are tapered (12.5 rounds to 12)
  desc.intf_tc = 4;
  counts = hr::ChainCounts{};
  out = hr::condition_channel(raw, 0, desc, tables, &counts);
  const int64_t expected[8] = {200, -100, 0, 0, 0, 0, 12, -25};
  for (int n = 0; n < 16; ++n) {
    check_equal(out[n].re, expected[n % 8], "slow estimate sample " + std::to_string(n));
  }
  check_equal(int64_t(counts.intf_flagged), 8, "slow estimate flag count");
}

void test_range() {
  section("range FFT");
  hr::ChainCounts counts;

  // Place a complex tone in bin 37 of 256 and compare with float64
  Descriptor desc = small_descriptor(8);
  desc.kept_bins = 256;
  desc.range_scale = 0xFF;
  for (uint32_t bin : {37u, 200u}) {
    std::vector<Cplx> tone(256);
    const double amplitude = 20000.0;
    for (int n = 0; n < 256; ++n) {
      const double angle = 2.0 * kPi * bin * n / 256.0;
      tone[n] =
          Cplx{std::lround(amplitude * std::cos(angle)), std::lround(amplitude * std::sin(angle))};
    }
    counts = hr::ChainCounts{};
    const std::vector<Cplx> out = hr::range_channel(tone, desc, &counts);
    const auto reference = reference_dft(tone);
    const double bound = fft_error_bound(8, amplitude + 1.0);
    uint32_t peak = 0;
    double worst = 0.0;
    for (uint32_t k = 0; k < 256; ++k) {
      if (cabs(out[k]) > cabs(out[peak])) peak = k;
      const std::complex<double> expected = reference[k] / 256.0;
      worst = std::max(
          worst, std::abs(std::complex<double>(double(out[k].re), double(out[k].im)) - expected));
    }
    std::printf("  tone in bin %u: peak %u, |X| %.1f, worst error %.2f of bound %.2f\n", bin, peak,
                cabs(out[peak]), worst, bound);
    check_equal(peak, bin, "tone peak bin");
    check(worst <= bound, "tone error within bound " + std::to_string(worst));
    check_near(cabs(out[peak]), std::abs(reference[bin]) / 256.0, bound, "tone magnitude");
    check_equal(int64_t(counts.range_saturation), 0, "tone saturation count");
  }

  // Keep only the first K bins
  desc.kept_bins = 48;
  std::vector<Cplx> ramp(256);
  for (int n = 0; n < 256; ++n) ramp[n] = Cplx{n - 128, 128 - n};
  check_equal(int64_t(hr::range_channel(ramp, desc, nullptr).size()), 48, "kept bin count");

  // Scale a DC input by the cube shift, with ties to even
  desc = small_descriptor(4);
  desc.range_scale = 0;
  desc.range_shift = 5;
  for (const auto &[level, expected] :
       std::vector<std::pair<int64_t, int64_t>>{{1000, 500}, {1001, 500}, {1003, 502}}) {
    std::vector<Cplx> flat(16, Cplx{level, -level});
    const std::vector<Cplx> out = hr::range_channel(flat, desc, nullptr);
    check_equal(out[0].re, expected, "DC bin re for " + std::to_string(level));
    check_equal(out[0].im, -expected, "DC bin im for " + std::to_string(level));
    int64_t others = 0;
    for (int k = 1; k < 16; ++k) others += std::llabs(out[k].re) + std::llabs(out[k].im);
    check_equal(others, 0, "DC leaves other bins empty");
  }

  // Saturate inside the transform and at the cube conversion
  desc = small_descriptor(10);
  desc.kept_bins = 16;
  desc.range_scale = 0;
  std::vector<Cplx> loud(1024, Cplx{30000, 0});
  counts = hr::ChainCounts{};
  const std::vector<Cplx> out = hr::range_channel(loud, desc, &counts);
  check_equal(out[0].re, 32767, "saturated DC bin");
  check(counts.range_saturation >= 2, "saturation counted in FFT and conversion");
}

// Full-build descriptor with every field away from zero
Descriptor sample_descriptor() {
  Descriptor desc;
  desc.tx_count = 4;
  desc.log2_doppler = 6;
  desc.log2_samples = 9;
  desc.kept_bins = 256;
  desc.repeat = true;
  desc.bank_range_window = true;
  desc.bank_doppler_window = true;
  desc.bank_antenna = true;
  desc.tx_sequence = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 0};
  desc.range_scale = 0x155;
  desc.range_shift = 3;
  desc.doppler_scale = 0x2A;
  desc.doppler_shift = 5;
  desc.map_shift = 17;
  desc.list_address = 0xAB12345660ull;
  desc.list_capacity = 4095;
  desc.raw_address = 0x3CDEADB000ull;
  desc.raw_first = 100;
  desc.raw_count = 16;
  desc.chirp_timeout = 0xABCDE;
  desc.frame_timeout = 0x123456;
  desc.intf_ratio = 0x48;
  desc.intf_tc = 5;
  desc.intf_enable = true;
  desc.adc_level = 30000;
  desc.est_init = 0x1234;
  desc.guard_range = 3;
  desc.train_range = 8;
  desc.rank = 12;
  desc.guard_doppler = 2;
  desc.train_doppler_log2 = 3;
  desc.offset_range = 0x1800;
  desc.offset_doppler = 0x2000;
  desc.log2_azimuth = 6;
  desc.az_scale = 0x3F;
  desc.az_shift = 2;
  desc.el_scale = 0xF;
  desc.el_shift = 1;
  desc.second_threshold = 0x80;
  desc.reciprocal = 0x01000000;  // 2**32 / 256
  desc.tag = 0xBEEF;
  return desc;
}

bool same_descriptor(const Descriptor &a, const Descriptor &b) {
  return a.tx_count == b.tx_count && a.log2_doppler == b.log2_doppler &&
         a.log2_samples == b.log2_samples && a.kept_bins == b.kept_bins && a.repeat == b.repeat &&
         a.bank_range_window == b.bank_range_window && a.bank_rx_cal == b.bank_rx_cal &&
         a.bank_doppler_window == b.bank_doppler_window && a.bank_va_cal == b.bank_va_cal &&
         a.bank_antenna == b.bank_antenna && a.tx_sequence == b.tx_sequence &&
         a.range_scale == b.range_scale && a.range_shift == b.range_shift &&
         a.doppler_scale == b.doppler_scale && a.doppler_shift == b.doppler_shift &&
         a.map_shift == b.map_shift && a.list_address == b.list_address &&
         a.list_capacity == b.list_capacity && a.raw_address == b.raw_address &&
         a.raw_first == b.raw_first && a.raw_count == b.raw_count &&
         a.chirp_timeout == b.chirp_timeout && a.frame_timeout == b.frame_timeout &&
         a.intf_ratio == b.intf_ratio && a.intf_tc == b.intf_tc && a.intf_enable == b.intf_enable &&
         a.adc_level == b.adc_level && a.est_init == b.est_init && a.guard_range == b.guard_range &&
         a.train_range == b.train_range && a.rank == b.rank && a.guard_doppler == b.guard_doppler &&
         a.train_doppler_log2 == b.train_doppler_log2 && a.offset_range == b.offset_range &&
         a.offset_doppler == b.offset_doppler && a.log2_azimuth == b.log2_azimuth &&
         a.az_scale == b.az_scale && a.az_shift == b.az_shift && a.el_scale == b.el_scale &&
         a.el_shift == b.el_shift && a.second_threshold == b.second_threshold &&
         a.reciprocal == b.reciprocal && a.tag == b.tag;
}

struct LimitCase {
  const char *name;
  void (*change)(Descriptor &);
  bool accepted;
};

void test_descriptor() {
  section("descriptor");
  const hr::Limits full;
  hr::Limits reduced;
  reduced.range_len_max = 256;
  reduced.kept_bins_max = 128;
  reduced.doppler_len_max = 64;
  reduced.tx_max = 4;
  reduced.azimuth_len_max = 64;
  reduced.map_cells_max = 8192;
  reduced.list_records_max = 1024;

  // Encode against words assembled by hand from the field table
  const Descriptor desc = sample_descriptor();
  const uint32_t expected[16] = {0x0AD00964, 0x87654321, 0xBEEF0BA9, 0x454A8D55,
                                 0x12345660, 0x000FFFAB, 0xDEADB000, 0x0040643C,
                                 0x000ABCDE, 0x00123456, 0x75301548, 0x00001234,
                                 0x001A3103, 0x20001800, 0x400F93F6, 0x01000000};
  uint32_t words[16];
  hr::encode_descriptor(desc, words);
  for (int i = 0; i < 16; ++i)
    check_equal(words[i], expected[i], "encoded word " + std::to_string(i));
  check(same_descriptor(hr::decode_descriptor(expected), desc), "decode of hand-built words");
  check(hr::descriptor_valid(desc, full), "sample descriptor valid in full build");
  check(!hr::descriptor_valid(desc, reduced), "sample descriptor refused in reduced build");
  check(hr::descriptor_valid(Descriptor{}, reduced), "default descriptor valid in reduced build");

  // Round-trip random words through decode and encode, reserved bits cleared
  const uint32_t used[16] = {0x0FFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x7FFFFFFF, 0xFFFFFFE0, 0x001FFFFF,
                             0xFFFFF000, 0x007FFFFF, 0x000FFFFF, 0x00FFFFFF, 0xFFFF1FFF, 0x0000FFFF,
                             0x003FFFFF, 0xFFFFFFFF, 0x7FFFFFFF, 0xFFFFFFFF};
  std::mt19937 generator(11);
  int round_trip_errors = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    uint32_t random_words[16];
    for (uint32_t &word : random_words) word = generator();
    const Descriptor decoded = hr::decode_descriptor(random_words);
    hr::encode_descriptor(decoded, words);
    for (int i = 0; i < 16; ++i) round_trip_errors += words[i] != (random_words[i] & used[i]);
    round_trip_errors += !same_descriptor(hr::decode_descriptor(words), decoded);
  }
  check_equal(round_trip_errors, 0, "random word round trips");

  // Accept each limit at its boundary and refuse it one step beyond
  const LimitCase cases[] = {
      {"T 0", [](Descriptor &d) { d.tx_count = 0; }, false},
      {"T 12", [](Descriptor &d) { d.tx_count = 12; }, true},
      {"T 13", [](Descriptor &d) { d.tx_count = 13; }, false},
      {"log2 D 3",
       [](Descriptor &d) {
         d.log2_doppler = 3, d.raw_first = 0, d.raw_count = 0, d.guard_doppler = 0,
         d.train_doppler_log2 = 0;
       },
       false},
      {"log2 D 4",
       [](Descriptor &d) {
         d.log2_doppler = 4, d.raw_first = 0, d.raw_count = 0, d.guard_doppler = 0,
         d.train_doppler_log2 = 0;
       },
       true},
      {"log2 D 8", [](Descriptor &d) { d.log2_doppler = 8; }, true},
      {"log2 D 9", [](Descriptor &d) { d.log2_doppler = 9; }, false},
      {"log2 N 3", [](Descriptor &d) { d.log2_samples = 3; }, false},
      {"log2 N 10", [](Descriptor &d) { d.log2_samples = 10; }, true},
      {"log2 N 11", [](Descriptor &d) { d.log2_samples = 11; }, false},
      {"K 0", [](Descriptor &d) { d.kept_bins = 0; }, false},
      {"K 16", [](Descriptor &d) { d.kept_bins = 16; }, true},
      {"K 24", [](Descriptor &d) { d.kept_bins = 24; }, false},
      {"K 512", [](Descriptor &d) { d.log2_samples = 10, d.kept_bins = 512; }, true},
      {"K 528", [](Descriptor &d) { d.log2_samples = 10, d.kept_bins = 528; }, false},
      {"K = N", [](Descriptor &d) { d.log2_samples = 7, d.kept_bins = 128; }, true},
      {"K above N", [](Descriptor &d) { d.log2_samples = 7, d.kept_bins = 144; }, false},
      {"K D 65536", [](Descriptor &d) { d.log2_doppler = 8, d.kept_bins = 256; }, true},
      {"K D above map",
       [](Descriptor &d) { d.log2_samples = 10, d.log2_doppler = 8, d.kept_bins = 512; }, false},
      {"T D 1024", [](Descriptor &d) { d.log2_doppler = 8, d.kept_bins = 16; }, true},
      {"T D 2048", [](Descriptor &d) { d.tx_count = 8, d.log2_doppler = 8, d.kept_bins = 16; },
       false},
      {"TX index 11", [](Descriptor &d) { d.tx_sequence[3] = 11; }, true},
      {"TX index 12", [](Descriptor &d) { d.tx_sequence[3] = 12; }, false},
      {"unused TX index 15", [](Descriptor &d) { d.tx_sequence[4] = 15; }, true},
      {"RANGE_SHIFT 8", [](Descriptor &d) { d.range_shift = 8; }, true},
      {"RANGE_SHIFT 9", [](Descriptor &d) { d.range_shift = 9; }, false},
      {"DOPPLER_SHIFT 8", [](Descriptor &d) { d.doppler_shift = 8; }, true},
      {"DOPPLER_SHIFT 9", [](Descriptor &d) { d.doppler_shift = 9; }, false},
      {"MAP_SHIFT 31", [](Descriptor &d) { d.map_shift = 31; }, true},
      {"MAP_SHIFT 32", [](Descriptor &d) { d.map_shift = 32; }, false},
      {"C 0", [](Descriptor &d) { d.list_capacity = 0; }, false},
      {"C 4096", [](Descriptor &d) { d.list_capacity = 4096; }, true},
      {"C 4097", [](Descriptor &d) { d.list_capacity = 4097; }, false},
      {"RAW_FIRST last chirp", [](Descriptor &d) { d.raw_first = 255, d.raw_count = 1; }, true},
      {"RAW_FIRST T D", [](Descriptor &d) { d.raw_first = 256, d.raw_count = 0; }, false},
      {"RAW_COUNT 16 at end", [](Descriptor &d) { d.raw_first = 240, d.raw_count = 16; }, true},
      {"RAW_COUNT past end", [](Descriptor &d) { d.raw_first = 241, d.raw_count = 16; }, false},
      {"RAW_COUNT 17", [](Descriptor &d) { d.raw_first = 0, d.raw_count = 17; }, false},
      {"chirp timeout 0", [](Descriptor &d) { d.chirp_timeout = 0; }, false},
      {"chirp timeout 1", [](Descriptor &d) { d.chirp_timeout = 1; }, true},
      {"frame timeout 0", [](Descriptor &d) { d.frame_timeout = 0; }, false},
      {"frame timeout 1", [](Descriptor &d) { d.frame_timeout = 1; }, true},
      {"ADC_LEVEL 0", [](Descriptor &d) { d.adc_level = 0; }, false},
      {"ADC_LEVEL 1", [](Descriptor &d) { d.adc_level = 1; }, true},
      {"ADC_LEVEL 32768", [](Descriptor &d) { d.adc_level = 32768; }, true},
      {"ADC_LEVEL 32769", [](Descriptor &d) { d.adc_level = 32769; }, false},
      {"GR 16", [](Descriptor &d) { d.guard_range = 16; }, true},
      {"GR 17", [](Descriptor &d) { d.guard_range = 17; }, false},
      {"TR 0", [](Descriptor &d) { d.train_range = 0, d.rank = 1; }, false},
      {"TR 16 GR 16", [](Descriptor &d) { d.train_range = 16, d.guard_range = 16; }, true},
      {"TR 17", [](Descriptor &d) { d.train_range = 17; }, false},
      {"RANK 0", [](Descriptor &d) { d.rank = 0; }, false},
      {"RANK 2 TR", [](Descriptor &d) { d.rank = 16; }, true},
      {"RANK 2 TR + 1", [](Descriptor &d) { d.rank = 17; }, false},
      {"GD 7", [](Descriptor &d) { d.guard_doppler = 7, d.train_doppler_log2 = 0; }, true},
      {"GD 8", [](Descriptor &d) { d.guard_doppler = 8, d.train_doppler_log2 = 0; }, false},
      {"TD_LOG2 4", [](Descriptor &d) { d.guard_doppler = 0, d.train_doppler_log2 = 4; }, true},
      {"TD_LOG2 5",
       [](Descriptor &d) {
         d.log2_doppler = 8, d.kept_bins = 16, d.guard_doppler = 0, d.train_doppler_log2 = 5;
       },
       false},
      {"GD + TD below D/2",
       [](Descriptor &d) {
         d.raw_first = 0, d.log2_doppler = 4, d.guard_doppler = 3, d.train_doppler_log2 = 2;
       },
       true},
      {"GD + TD at D/2",
       [](Descriptor &d) {
         d.raw_first = 0, d.log2_doppler = 4, d.guard_doppler = 4, d.train_doppler_log2 = 2;
       },
       false},
      {"log2 A 3", [](Descriptor &d) { d.log2_azimuth = 3; }, false},
      {"log2 A 4", [](Descriptor &d) { d.log2_azimuth = 4; }, true},
      {"log2 A 7", [](Descriptor &d) { d.log2_azimuth = 7; }, true},
      {"log2 A 8", [](Descriptor &d) { d.log2_azimuth = 8; }, false},
      {"AZ_SHIFT 8", [](Descriptor &d) { d.az_shift = 8; }, true},
      {"AZ_SHIFT 9", [](Descriptor &d) { d.az_shift = 9; }, false},
      {"EL_SHIFT 8", [](Descriptor &d) { d.el_shift = 8; }, true},
      {"EL_SHIFT 9", [](Descriptor &d) { d.el_shift = 9; }, false},
      {"list address unaligned", [](Descriptor &d) { d.list_address += 16; }, false},
      {"raw address unaligned", [](Descriptor &d) { d.raw_address += 32; }, false},
      {"RECIPROCAL unchecked", [](Descriptor &d) { d.reciprocal = 0; }, true},
  };
  for (const LimitCase &limit : cases) {
    Descriptor changed = sample_descriptor();
    limit.change(changed);
    check(hr::descriptor_valid(changed, full) == limit.accepted,
          std::string(limit.name) + (limit.accepted ? " accepted" : " refused"));
  }

  // Refuse the reduced build's own maxima
  const LimitCase reduced_cases[] = {
      {"reduced T 4", [](Descriptor &d) { d.tx_count = 4; }, true},
      {"reduced T 5", [](Descriptor &d) { d.tx_count = 5; }, false},
      {"reduced log2 D 7", [](Descriptor &d) { d.log2_doppler = 7; }, false},
      {"reduced log2 N 8", [](Descriptor &d) { d.log2_samples = 8, d.kept_bins = 128; }, true},
      {"reduced log2 N 9", [](Descriptor &d) { d.log2_samples = 9; }, false},
      {"reduced K 144", [](Descriptor &d) { d.log2_samples = 8, d.kept_bins = 144; }, false},
      {"reduced C 1024", [](Descriptor &d) { d.list_capacity = 1024; }, true},
      {"reduced C 1025", [](Descriptor &d) { d.list_capacity = 1025; }, false},
      {"reduced log2 A 6", [](Descriptor &d) { d.log2_azimuth = 6; }, true},
      {"reduced log2 A 7", [](Descriptor &d) { d.log2_azimuth = 7; }, false},
  };
  for (const LimitCase &limit : reduced_cases) {
    Descriptor changed;
    changed.tx_count = 2;
    changed.log2_doppler = 6;
    changed.log2_samples = 7;
    changed.kept_bins = 128;
    limit.change(changed);
    check(hr::descriptor_valid(changed, reduced) == limit.accepted,
          std::string(limit.name) + (limit.accepted ? " accepted" : " refused"));
  }
}

hr::Cube empty_cube(const Descriptor &desc) {
  hr::Cube cube;
  cube.channels = desc.channels();
  cube.doppler = desc.doppler();
  cube.kept = desc.kept_bins;
  cube.data.assign(size_t{cube.channels} * cube.doppler * cube.kept, Cplx{});
  return cube;
}

// Add a point target whose phase advances by 2 pi k / (T D) per chirp
// (c = d T + p), plus a phase of its own per channel
void add_target(hr::Cube &cube, const Descriptor &desc, uint32_t bin, double doppler_bin,
                double amplitude, double (*channel_phase)(uint32_t)) {
  const uint32_t tx = desc.tx_count;
  const double chirps = double(tx * desc.doppler());
  for (uint32_t v = 0; v < desc.channels(); ++v) {
    const uint32_t slot = v / 16;
    for (uint32_t d = 0; d < desc.doppler(); ++d) {
      const double angle =
          2.0 * kPi * doppler_bin * double(d * tx + slot) / chirps + channel_phase(v);
      Cplx &value = cube.at(v, d, bin);
      value.re += std::lround(amplitude * std::cos(angle));
      value.im += std::lround(amplitude * std::sin(angle));
    }
  }
}

double tilted_phase(uint32_t v) { return 0.1 * 2.0 * kPi * v; }

void test_doppler() {
  section("Doppler engine");
  Tables tables = unit_tables();

  // Land a target in its range and Doppler cell, positive and negative Doppler
  Descriptor desc;
  desc.tx_count = 2;
  desc.log2_doppler = 5;
  desc.kept_bins = 16;
  desc.doppler_scale = 0x1F;
  for (uint32_t target_bin : {7u, 29u}) {
    hr::Cube cube = empty_cube(desc);
    const double amplitude = 10000.0;
    add_target(cube, desc, 5, target_bin, amplitude, tilted_phase);
    hr::ChainCounts counts;
    const hr::DopplerOut out = hr::doppler_frame(cube, desc, tables, &counts);
    size_t peak = 0;
    for (size_t i = 0; i < out.map.size(); ++i) {
      if (out.map[i] > out.map[peak]) peak = i;
    }
    check_equal(int64_t(peak / 32), 5, "target range bin");
    check_equal(int64_t(peak % 32), target_bin, "target Doppler bin");
    check_equal(int64_t(counts.doppler_saturation), 0, "target saturation count");

    // Compare every output of the target bin with a float64 DFT
    const double bound = 0.5 * std::sqrt(2.0) + fft_error_bound(5, amplitude + 1.0);
    double worst = 0.0;
    double power = 0.0;
    for (uint32_t v = 0; v < 32; ++v) {
      std::vector<Cplx> column(32);
      for (uint32_t d = 0; d < 32; ++d) column[d] = cube.at(v, d, 5);
      const auto reference = reference_dft(column);
      for (uint32_t k = 0; k < 32; ++k) {
        const std::complex<double> expected = reference[k] * (32767.0 / 32768.0) / 32.0;
        const Cplx &z = out.at(v, 5, k);
        worst =
            std::max(worst, std::abs(std::complex<double>(double(z.re), double(z.im)) - expected));
      }
      power += std::norm(reference[target_bin] * (32767.0 / 32768.0) / 32.0);
    }
    check(worst <= bound, "Doppler output within bound " + std::to_string(worst));

    // Allow the log2 approximation its 0.014 octave plus the power error
    const double octaves = std::log2(power);
    const double relative = 2.0 * bound / amplitude + (bound / amplitude) * (bound / amplitude);
    const double tolerance = 2048.0 * (0.014 + std::log2(1.0 + relative)) + 1.0;
    std::printf("  Doppler bin %u: map %u, float %.1f, worst output error %.2f of %.2f\n",
                target_bin, out.map[peak], 2048.0 * octaves, worst, bound);
    check_near(out.map[peak], 2048.0 * octaves, tolerance, "map value against float log2");
  }

  // Map zero rows to zero output
  hr::Cube zero = empty_cube(desc);
  const hr::DopplerOut quiet = hr::doppler_frame(zero, desc, tables, nullptr);
  int64_t nonzero = 0;
  for (const Cplx &z : quiet.data) nonzero += z.re != 0 || z.im != 0;
  for (uint16_t value : quiet.map) nonzero += value != 0;
  check_equal(nonzero, 0, "zero cube gives zero output and map");

  // Integrate a known DC value. A half window and full scaling give z = x / 2
  // exactly, so |z|^2 = 1000^2 + 600^2 = 1,360,000 and 16 channels give
  // 21,760,000 (1.297 * 2**24). The eleven bits after the leading one are 608
  // and C[4] = 156, so lg = 24 * 2048 + 608 + 156 = 49,916.
  desc = Descriptor{};
  desc.log2_doppler = 4;
  desc.doppler_scale = 0xF;
  desc.bank_doppler_window = true;
  tables.doppler_window[1].fill(16384);
  hr::Cube flat = empty_cube(desc);
  for (uint32_t v = 0; v < 16; ++v) {
    for (uint32_t d = 0; d < 16; ++d) flat.at(v, d, 3) = Cplx{2000, -1200};
  }
  hr::DopplerOut out = hr::doppler_frame(flat, desc, tables, nullptr);
  check_equal(out.at(9, 3, 0).re, 1000, "DC output re");
  check_equal(out.at(9, 3, 0).im, -600, "DC output im");
  check_equal(out.at(9, 3, 1).re, 0, "DC output elsewhere");
  check_equal(out.map[3 * 16], 49916, "integrated map value");
  check_equal(out.map[3 * 16 + 1], 0, "empty cell map value");

  // Lower the map by four octaves, which takes 4 * 2048 off the cell
  desc.map_shift = 4;
  out = hr::doppler_frame(flat, desc, tables, nullptr);
  check_equal(out.map[3 * 16], 20 * 2048 + 608 + 156, "shifted map value");
  check_equal(out.map[3 * 16 + 1], 0, "empty cell with a map shift");

  // Saturate the output conversion on five channels. Each power is 32767**2
  // (0x3FFF0001), and the cell runs (0x0FFFC000, 2), (0x0FFFC000, 3),
  // (0x0BFFD000, 4), (0x0FFFC000, 4) and (0x09FFD800, 5). The leading one sits
  // at bit 27, so the octave is 32, f is 511 and C[3] is 137: lgx is
  // 65536 + 511 + 137 = 66,184, which clamps with one event at shift 0.
  desc = Descriptor{};
  tables = unit_tables();
  hr::Cube loud = empty_cube(desc);
  for (uint32_t v = 0; v < 5; ++v) {
    for (uint32_t d = 0; d < 16; ++d) loud.at(v, d, 0) = Cplx{30000, 0};
  }
  hr::ChainCounts counts;
  out = hr::doppler_frame(loud, desc, tables, &counts);
  check_equal(out.at(0, 0, 0).re, 32767, "saturated Doppler output");
  check_equal(int64_t(counts.doppler_saturation), 5, "one conversion event per channel");
  check_equal(out.map[0], 65535, "cell above the map clamps to 65535");
  check_equal(int64_t(counts.map_clamp), 1, "one map clamp event");
  int64_t quiet_cells = 0;
  for (size_t i = 1; i < out.map.size(); ++i) quiet_cells += out.map[i] == 0;
  check_equal(quiet_cells, int64_t(out.map.size()) - 1, "other cells of the loud cube map to 0");

  // Bring the same cell under the clamp with a shift of 1
  desc.map_shift = 1;
  counts = hr::ChainCounts{};
  out = hr::doppler_frame(loud, desc, tables, &counts);
  check_equal(out.map[0], 66184 - 2048, "loud cell at shift 1");
  check_equal(int64_t(counts.map_clamp), 0, "no clamp event at shift 1");

  // Clamp a weak cell at 0 without an event. One channel of (1, 1) gives z = (16, 16) and a sum of
  // 512, so lgx is 9 * 2048 + 27.
  desc = Descriptor{};
  hr::Cube weak = empty_cube(desc);
  for (uint32_t d = 0; d < 16; ++d) weak.at(0, d, 2) = Cplx{1, 1};
  desc.map_shift = 9;
  counts = hr::ChainCounts{};
  out = hr::doppler_frame(weak, desc, tables, &counts);
  check_equal(out.at(0, 2, 0).re, 16, "weak DC output re");
  check_equal(out.map[2 * 16], 27, "weak cell at shift 9");
  desc.map_shift = 10;
  out = hr::doppler_frame(weak, desc, tables, &counts);
  check_equal(out.map[2 * 16], 0, "weak cell clamps at 0");
  check_equal(int64_t(counts.map_clamp), 0, "clamp at 0 raises no event");

  // Time a whole frame at K 256, D 64, V 64
  desc = Descriptor{};
  desc.tx_count = 4;
  desc.log2_doppler = 6;
  desc.log2_samples = 8;
  desc.kept_bins = 256;
  desc.doppler_scale = 0x3F;
  hr::Cube big = empty_cube(desc);
  std::mt19937 generator(5);
  std::uniform_int_distribution<int> sample(-32768, 32767);
  for (Cplx &value : big.data) value = Cplx{sample(generator), sample(generator)};
  const auto start = std::chrono::steady_clock::now();
  out = hr::doppler_frame(big, desc, tables, nullptr);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  doppler_frame K 256 D 64 V 64: %.3f s\n", seconds);
}

Descriptor cfar_descriptor() {
  Descriptor desc;
  desc.log2_doppler = 5;
  desc.log2_samples = 5;
  desc.kept_bins = 32;
  desc.guard_range = 1;
  desc.train_range = 4;
  desc.rank = 3;
  desc.guard_doppler = 1;
  desc.train_doppler_log2 = 2;
  desc.offset_range = 1000;
  desc.offset_doppler = 1000;
  return desc;
}

struct Cell {
  uint32_t range_bin;
  uint32_t doppler_bin;
  uint32_t snr;
};

void check_detections(const std::vector<hr::Detection> &got, const std::vector<Cell> &expected,
                      const std::string &what) {
  check_equal(int64_t(got.size()), int64_t(expected.size()), what + " detection count");
  for (size_t i = 0; i < std::min(got.size(), expected.size()); ++i) {
    const std::string label = what + " detection " + std::to_string(i);
    check_equal(got[i].range_bin, expected[i].range_bin, label + " range bin");
    check_equal(got[i].doppler_bin, expected[i].doppler_bin, label + " Doppler bin");
    check_equal(got[i].snr, expected[i].snr, label + " SNR");
  }
}

void test_cfar() {
  section("CFAR");
  constexpr uint16_t kFloor = 10000;
  Descriptor desc = cfar_descriptor();
  auto floor_map = [&] { return std::vector<uint16_t>(32 * 32, kFloor); };
  auto at = [](std::vector<uint16_t> &map, uint32_t r, uint32_t k) -> uint16_t & {
    return map[r * 32 + k];
  };

  // Detect one peak two octaves above the floor (SNR 4096 * 24660 / 65536 = 1541.25)
  std::vector<uint16_t> map = floor_map();
  at(map, 12, 9) = kFloor + 4096;
  check_detections(hr::cfar(map, desc), {{12, 9, 1541}}, "single peak");

  // Fill training cells below range 0 with 65535, leaving four of eight in range
  map = floor_map();
  at(map, 0, 9) = kFloor + 4096;
  desc.rank = 4;
  check_detections(hr::cfar(map, desc), {{0, 9, 1541}}, "edge rank 4");
  desc.rank = 5;
  check_detections(hr::cfar(map, desc), {}, "edge rank 5");
  map = floor_map();
  at(map, 12, 9) = kFloor + 4096;
  check_detections(hr::cfar(map, desc), {{12, 9, 1541}}, "middle rank 5");
  map = floor_map();
  at(map, 31, 9) = kFloor + 4096;
  check_detections(hr::cfar(map, desc), {}, "top edge rank 5");

  // Form the range threshold in 17 bits, so 65535 + 1000 is not reached
  map = floor_map();
  at(map, 0, 9) = 65535;
  check_detections(hr::cfar(map, desc), {}, "edge full-scale peak with offset");
  desc.offset_range = 0;
  check_detections(hr::cfar(map, desc), {{0, 9, 0}}, "edge full-scale peak without offset");

  // Wrap the Doppler training set. Cells 29 and 30 belong to cell 0, so
  // ca = (16000 * 2 + 10000 * 2) / 4 = 13000 and SNR = 7000 * 24660 / 65536 = 2633.97.
  desc = cfar_descriptor();
  desc.train_doppler_log2 = 1;
  desc.offset_doppler = 4000;
  map = floor_map();
  at(map, 12, 0) = 20000;
  at(map, 12, 29) = 16000;
  at(map, 12, 30) = 16000;
  check_detections(hr::cfar(map, desc), {{12, 0, 2634}}, "Doppler wraparound");
  desc.offset_doppler = 7001;
  check_detections(hr::cfar(map, desc), {}, "Doppler wraparound threshold");

  // Let equal neighbours pass and a larger one suppress, across the wrap too
  desc = cfar_descriptor();
  map = floor_map();
  at(map, 12, 9) = kFloor + 4096;
  at(map, 13, 9) = kFloor + 4096;
  check_detections(hr::cfar(map, desc), {{12, 9, 1541}, {13, 9, 1541}}, "tied neighbours");
  at(map, 13, 9) = kFloor + 4097;  // 4097 * 24660 / 65536 = 1541.63
  check_detections(hr::cfar(map, desc), {{13, 9, 1542}}, "larger neighbour");
  map = floor_map();
  at(map, 12, 0) = kFloor + 4096;
  at(map, 13, 31) = kFloor + 4097;
  check_detections(hr::cfar(map, desc), {{13, 31, 1542}}, "larger diagonal across the wrap");

  // Report in map order
  map = floor_map();
  at(map, 20, 3) = kFloor + 4096;
  at(map, 4, 25) = kFloor + 4096;
  at(map, 4, 7) = kFloor + 4096;
  check_detections(hr::cfar(map, desc), {{4, 7, 1541}, {4, 25, 1541}, {20, 3, 1541}}, "map order");

  // Pick the smallest training value with rank 1 (SNR 2000 * 24660 / 65536 = 752.56)
  desc.offset_range = 3000;
  map = floor_map();
  at(map, 12, 9) = 12000;
  at(map, 9, 9) = 0;
  check_detections(hr::cfar(map, desc), {}, "rank 3 ignores one low cell");
  desc.rank = 1;
  check_detections(hr::cfar(map, desc), {{12, 9, 753}}, "rank 1 takes the low cell");
}

Descriptor angle_descriptor() {
  Descriptor desc;
  desc.tx_count = 4;
  desc.log2_doppler = 4;
  desc.log2_azimuth = 6;
  desc.az_scale = 0x3F;
  desc.second_threshold = 64;
  desc.reciprocal = 67108864;  // 2**32 / 64
  return desc;
}

// Channel values of plane waves over the array, each a (bin, amplitude) pair,
// with the TDM phase of Doppler bin ks on slot p
std::vector<std::complex<double>> plane_waves(const std::vector<std::pair<double, double>> &waves,
                                              uint32_t channels, uint32_t columns, double ks,
                                              uint32_t chirps) {
  std::vector<std::complex<double>> values(channels);
  for (uint32_t v = 0; v < channels; ++v) {
    const double slot_phase = 2.0 * kPi * ks * double(v / 16) / double(chirps);
    for (const auto &[bin, amplitude] : waves) {
      values[v] +=
          std::polar(amplitude, 2.0 * kPi * bin * double(v) / double(columns) + slot_phase);
    }
  }
  return values;
}

std::vector<Cplx> quantize(const std::vector<std::complex<double>> &values) {
  std::vector<Cplx> result(values.size());
  for (size_t i = 0; i < values.size(); ++i) {
    result[i] = Cplx{std::lround(values[i].real()), std::lround(values[i].imag())};
  }
  return result;
}

// Float64 azimuth of the straight array, the largest DFT power plus its parabolic fraction
double float_azimuth(const std::vector<std::complex<double>> &values, uint32_t columns) {
  std::vector<double> power(columns);
  for (uint32_t a = 0; a < columns; ++a) {
    std::complex<double> sum = 0;
    for (uint32_t v = 0; v < values.size(); ++v) {
      sum += values[v] * std::polar(1.0, -2.0 * kPi * double(a) * double(v) / double(columns));
    }
    power[a] = std::norm(sum / double(columns));
  }
  uint32_t peak = 0;
  for (uint32_t a = 1; a < columns; ++a) {
    if (power[a] > power[peak]) peak = a;
  }
  const double below = power[(peak + columns - 1) % columns];
  const double above = power[(peak + 1) % columns];
  const double fraction = (above - below) / (2.0 * (2.0 * power[peak] - below - above));
  const double bin = peak >= columns / 2 ? double(peak) - columns : double(peak);
  return bin + fraction;
}

void test_angle() {
  section("angle engine");
  Tables tables = unit_tables();
  Descriptor desc = angle_descriptor();
  hr::Detection det;
  det.range_bin = 7;
  det.doppler_bin = 0;
  det.snr = 1234;

  // Sweep a plane wave through bin 10 and bin -14. The parabola on power of
  // an unpadded array barely moves within 0.1 bin of the centre, so the
  // fraction must not fall and must take the offset's sign from 0.25 bin.
  for (double centre : {10.0, 50.0}) {
    int64_t previous = -100000;
    int64_t lowest = 0;
    for (double offset : {-0.4, -0.25, -0.1, 0.0, 0.1, 0.25, 0.4}) {
      const auto ideal = plane_waves({{centre + offset, 8000.0}}, 64, 64, 0.0, 64);
      const std::vector<hr::Record> records = hr::angle(quantize(ideal), det, desc, tables);
      const std::string label = "plane wave " + std::to_string(centre + offset);
      check_equal(int64_t(records.size()), 1, label + " record count");
      if (records.empty()) continue;
      const hr::Record &rec = records[0];
      const double expected_bin = centre >= 32 ? centre - 64 : centre;
      check_equal((rec.azimuth + 128) >> 8, int64_t(expected_bin), label + " azimuth bin");
      if (std::fabs(offset) >= 0.25) {
        check((rec.azimuth > expected_bin * 256) == (offset > 0), label + " fraction sign");
      }
      check(rec.azimuth >= previous, label + " fraction never falls as the angle rises");
      if (offset < -0.3) lowest = rec.azimuth;
      if (offset > 0.3) check(rec.azimuth - lowest >= 32, label + " sweep spans at least 1/8 bin");
      previous = rec.azimuth;
      check_near(rec.azimuth / 256.0, float_azimuth(ideal, 64), 0.05, label + " against float64");
      check_equal(rec.elevation, 0, label + " elevation of a single row");
      check_equal(rec.range_bin, 7, label + " range bin");
      check_equal(rec.snr, 1234, label + " SNR");
      check_equal(rec.flags, 0, label + " flags");
    }
  }

  // Remove the TDM phase for a positive and a negative Doppler bin
  for (uint32_t bin : {6u, 11u}) {
    const double ks = bin >= 8 ? double(bin) - 16.0 : double(bin);
    const auto ideal = plane_waves({{20.3, 8000.0}}, 64, 64, ks, 64);
    det.doppler_bin = bin;
    std::vector<hr::Record> records = hr::angle(quantize(ideal), det, desc, tables);
    const std::string label = "Doppler bin " + std::to_string(bin);
    check_equal(int64_t(records.size()), 1, label + " record count");
    if (!records.empty()) {
      check_near(records[0].azimuth / 256.0,
                 float_azimuth(plane_waves({{20.3, 8000.0}}, 64, 64, 0.0, 64), 64), 0.05,
                 label + " corrected azimuth");
      check_equal(records[0].doppler_bin, bin, label + " record Doppler bin");
    }
    Descriptor uncorrected = desc;
    uncorrected.reciprocal = 0;
    records = hr::angle(quantize(ideal), det, uncorrected, tables);
    check(!records.empty() && std::fabs(records[0].azimuth / 256.0 - 20.3) > 0.1,
          label + " azimuth is off without the correction");
  }
  det.doppler_bin = 0;

  // Cancel a per-channel phase error with the virtual-array calibration
  std::mt19937 generator(3);
  std::uniform_real_distribution<double> turn(-kPi, kPi);
  auto ideal = plane_waves({{-7.2, 8000.0}}, 64, 64, 0.0, 64);
  std::vector<std::complex<double>> skewed(64);
  tables.va_cal[1] = tables.va_cal[0];
  for (uint32_t v = 0; v < 64; ++v) {
    const double error = turn(generator);
    skewed[v] = ideal[v] * std::polar(1.0, error);
    tables.va_cal[1][v] =
        Cplx{std::lround(16384.0 * std::cos(-error)), std::lround(16384.0 * std::sin(-error))};
  }
  desc.bank_va_cal = true;
  std::vector<hr::Record> records = hr::angle(quantize(skewed), det, desc, tables);
  check(
      !records.empty() && std::fabs(records[0].azimuth / 256.0 - float_azimuth(ideal, 64)) <= 0.05,
      "calibrated azimuth against float64");
  desc.bank_va_cal = false;
  records = hr::angle(quantize(skewed), det, desc, tables);
  check(!records.empty() && std::fabs(records[0].azimuth / 256.0 + 7.2) > 0.5,
        "uncalibrated azimuth is off");

  // Keep a second peak by the threshold (power ratio (4200 / 6000)**2 = 0.49)
  ideal = plane_waves({{10.0, 6000.0}, {30.0, 4200.0}}, 64, 64, 0.0, 64);
  for (const auto &[threshold, kept] :
       std::vector<std::pair<uint32_t, bool>>{{0, false}, {64, true}, {124, true}, {128, false}}) {
    desc.second_threshold = threshold;
    records = hr::angle(quantize(ideal), det, desc, tables);
    const std::string label = "second threshold " + std::to_string(threshold);
    check_equal(int64_t(records.size()), kept ? 2 : 1, label + " record count");
    if (records.empty()) continue;
    check_equal(records[0].azimuth, 2560, label + " first peak azimuth");
    check_equal(records[0].flags, kept ? 2 : 0, label + " first peak flags");
    check_near(records[0].magnitude, 36e6, 36e6 * 0.002, label + " first peak power");
    if (records.size() == 2) {
      check_equal(records[1].azimuth, 7680, label + " second peak azimuth");
      check_equal(records[1].flags, 3, label + " second peak flags");
      check_near(records[1].magnitude, 4200.0 * 4200.0, 4200.0 * 4200.0 * 0.003,
                 label + " second peak power");
    }
  }

  // Refuse a second peak next to the first, also across the wrap
  desc.second_threshold = 64;
  for (const auto &[bin, kept] :
       std::vector<std::pair<double, bool>>{{11.0, false}, {12.0, true}}) {
    records = hr::angle(quantize(plane_waves({{10.0, 6000.0}, {bin, 5000.0}}, 64, 64, 0.0, 64)),
                        det, desc, tables);
    check_equal(int64_t(records.size()), kept ? 2 : 1,
                "second peak at bin " + std::to_string(int(bin)));
  }
  for (const auto &[bin, kept] :
       std::vector<std::pair<double, bool>>{{63.0, false}, {62.0, true}}) {
    records = hr::angle(quantize(plane_waves({{0.0, 6000.0}, {bin, 5000.0}}, 64, 64, 0.0, 64)), det,
                        desc, tables);
    check_equal(int64_t(records.size()), kept ? 2 : 1,
                "wrapped second peak at bin " + std::to_string(int(bin)));
    if (kept && records.size() == 2)
      check_equal(records[1].azimuth, -512, "wrapped second peak azimuth");
  }

  // Resolve elevation on a 16 by 4 grid at azimuth 3 and elevation 2 or -3
  Tables grid_tables = unit_tables();
  for (uint16_t v = 0; v < 64; ++v)
    grid_tables.antenna[0][v] = uint16_t(0x8000 | (v % 16) << 4 | v / 16);
  Descriptor grid_desc = angle_descriptor();
  grid_desc.log2_azimuth = 4;
  grid_desc.az_scale = 0xF;
  grid_desc.el_shift = 2;
  for (double rise : {2.0, -3.0}) {
    std::vector<std::complex<double>> values(64);
    for (uint32_t v = 0; v < 64; ++v) {
      values[v] = std::polar(4000.0, 2.0 * kPi * (3.0 * (v % 16) + rise * (v / 16)) / 16.0);
    }
    records = hr::angle(quantize(values), det, grid_desc, grid_tables);
    const std::string label = "elevation " + std::to_string(int(rise));
    check_equal(int64_t(records.size()), 1, label + " record count");
    if (records.empty()) continue;
    check_equal((records[0].azimuth + 128) >> 8, 3, label + " azimuth bin");
    check_equal((records[0].elevation + 128) >> 8, int64_t(rise), label + " elevation bin");
    check(std::abs(records[0].elevation - int(rise) * 256) <= 2,
          label + " symmetric neighbours give no fraction");
  }

  // Interpolate elevation between rows against float64 (4 rows padded to 16),
  // with a common phase of one radian
  for (double rise : {2.3, -1.4}) {
    std::vector<std::complex<double>> values(64);
    for (uint32_t v = 0; v < 64; ++v) {
      values[v] = std::polar(4000.0, 2.0 * kPi * (3.0 * (v % 16) + rise * (v / 16)) / 16.0 + 1.0);
    }
    std::vector<std::complex<double>> column(4);
    for (uint32_t e = 0; e < 4; ++e) column[e] = values[16 * e + 3];
    records = hr::angle(quantize(values), det, grid_desc, grid_tables);
    check(!records.empty() &&
              std::fabs(records[0].elevation / 256.0 - float_azimuth(column, 16)) <= 0.05,
          "fractional elevation " + std::to_string(rise) + " against float64");
  }

  // Use the full azimuth length of 128 with channels up to column 127
  Descriptor long_desc = angle_descriptor();
  long_desc.tx_count = 8;
  long_desc.log2_azimuth = 7;
  long_desc.az_scale = 0x7F;
  long_desc.reciprocal = 33554432;  // 2**32 / 128
  for (double bin : {100.0, 37.25}) {
    const auto waves = plane_waves({{bin, 8000.0}}, 128, 128, 0.0, 128);
    records = hr::angle(quantize(waves), det, long_desc, tables);
    check(!records.empty() &&
              std::fabs(records[0].azimuth / 256.0 - float_azimuth(waves, 128)) <= 0.05,
          "azimuth " + std::to_string(bin) + " of 128 against float64");
  }

  // Clamp the fraction at 127 when two bins saturate the profile together.
  // Twelve rows of a tone at bin 5.5, scaled from 2,000 to 16,000, give
  // |Z|**2 near 4.2e8 per row at bins 5 and 6 but only 4.6e7 at bins 4 and 7,
  // so P[5] = P[6] = 2**32 - 1 and q = 256 (P[5] - P[4]) / (2 (P[5] - P[4])) = 128.
  Tables wide_tables = unit_tables();
  for (uint16_t v = 0; v < 192; ++v)
    wide_tables.antenna[0][v] = uint16_t(0x8000 | (v % 16) << 4 | v / 16);
  Descriptor wide_desc = angle_descriptor();
  wide_desc.tx_count = 12;
  wide_desc.log2_azimuth = 4;
  wide_desc.az_scale = 0;
  wide_desc.az_shift = 3;
  wide_desc.el_scale = 0xF;
  wide_desc.second_threshold = 0;
  std::vector<std::complex<double>> wide(192);
  for (uint32_t v = 0; v < 192; ++v)
    wide[v] = std::polar(2000.0, 2.0 * kPi * 5.5 * (v % 16) / 16.0);
  uint64_t events = 0;
  records = hr::angle(quantize(wide), det, wide_desc, wide_tables, &events);
  check(records.size() == 1 && records[0].magnitude == 67108864u,
        "saturated azimuth power with the exponent 3 undone");
  if (!records.empty()) check_equal(records[0].azimuth, 5 * 256 + 127, "fraction clamped at 127");
  check_equal(int64_t(events), 2, "saturation events of two clamped powers");
}

// One detection on a grid of a single point, every channel at the fill value unless given
struct PointCase {
  std::string name;
  Cplx fill;
  std::vector<std::pair<uint32_t, Cplx>> values;
  std::vector<std::pair<uint32_t, uint16_t>> antenna;
  uint16_t other_entry;
  uint32_t az_scale;
  uint32_t az_shift;
  int64_t magnitude;
  int64_t events;
};

void test_block_scaling() {
  section("angle block scaling");
  hr::Detection det;
  det.range_bin = 3;

  // Exponent from the largest part, the rounding at -1, the power field and the grid sums
  const std::vector<PointCase> cases = {
      {"largest part 32767 and -32768", {}, {{0, {32767, -32768}}}, {{0, 0x8000}}, 0, 0, 0, 2147483648, 0},
      {"part -16385 halves to -8192", {}, {{0, {-16385, 0}}}, {{0, 0x8000}}, 0, 0, 0, 268435456, 0},
      {"part -16383 keeps exponent 0", {}, {{0, {-16383, 0}}}, {{0, 0x8000}}, 0, 0, 0, 268402689, 0},
      {"part 1 takes exponent 13", {}, {{0, {1, 0}}}, {{0, 0x8000}}, 0, 0, 0, 1, 0},
      {"part -1 alone takes exponent 0", {}, {{0, {0, -1}}}, {{0, 0x8000}}, 0, 0, 0, 1, 0},
      {"part -2 takes exponent 13", {}, {{0, {0, -2}}}, {{0, 0x8000}}, 0, 0, 0, 4, 0},
      {"power field rounds a tie to even", {}, {{0, {4097, 4097}}}, {{0, 0x8000}}, 0, 0, 1, 8392704, 0},
      {"disabled channel sets the exponent", {}, {{0, {101, 0}}, {1, {20000, 0}}}, {{0, 0x8000}}, 0, 0, 0, 10000, 0},
      {"two channels on one point", {}, {{0, {300, 0}}, {1, {100, 0}}}, {{0, 0x8000}, {1, 0x8000}}, 0, 0, 0,
       160000, 0},
      {"column 64 folds onto column 0", {}, {{0, {300, 0}}, {1, {300, 0}}},
       {{0, uint16_t(0x8000 | 64 << 4)}, {1, 0x8000}}, 0, 0, 0, 360000, 0},
      {"disabled channels leave the grid empty", {}, {{0, {300, 0}}}, {}, 0, 0, 0, 0, 0},
      {"64 channels clamp the grid point 61 times", {600, 0}, {}, {}, 0x8000, 0, 0, 4194048, 61},
      {"power field clamps at exponent -1", {32767, 32767}, {}, {}, 0x8000, 0, 0, 0xFFFFFFFF, 64},
  };
  for (const PointCase &point : cases) {
    Tables tables = unit_tables();
    tables.antenna[0].fill(point.other_entry);
    for (const auto &[v, entry] : point.antenna) tables.antenna[0][v] = entry;
    std::vector<Cplx> values(64, point.fill);
    for (const auto &[v, value] : point.values) values[v] = value;
    Descriptor desc = angle_descriptor();
    desc.az_scale = point.az_scale;
    desc.az_shift = point.az_shift;
    uint64_t events = 0;
    const std::vector<hr::Record> records = hr::angle(values, det, desc, tables, &events);
    check_equal(int64_t(records.size()), 1, point.name + " record count");
    if (!records.empty()) {
      check_equal(records[0].magnitude, point.magnitude, point.name + " power field");
      check_equal(records[0].azimuth, 0, point.name + " flat profile azimuth");
    }
    check_equal(int64_t(events), point.events, point.name + " saturation events");
  }

  // Count a calibration clamp, also on a channel that the antenna table disables
  for (const uint16_t entry : {uint16_t(0x8000), uint16_t(0x0000)}) {
    Tables tables = unit_tables();
    tables.antenna[0].fill(entry);
    tables.va_cal[0][0] = Cplx{32767, 32767};
    std::vector<Cplx> values(64);
    values[0] = Cplx{16383, 16383};
    uint64_t events = 0;
    hr::angle(values, det, angle_descriptor(), tables, &events);
    check_equal(int64_t(events), 1, std::string("calibration clamp, channel ") +
                                        (entry ? "enabled" : "disabled"));
  }

  // Sixteen rows of one value: clamp Z at the DC bin, then H and P
  Tables rows_tables = unit_tables();
  for (uint16_t v = 0; v < 16; ++v) rows_tables.antenna[0][v] = uint16_t(0x8000 | v);
  Descriptor rows_desc = angle_descriptor();
  rows_desc.tx_count = 1;
  rows_desc.log2_azimuth = 4;
  rows_desc.az_scale = 0;
  rows_desc.reciprocal = 268435456;  // 2**32 / 16
  struct RowsCase {
    std::string name;
    Cplx value;
    uint32_t el_shift;
    int64_t events;
  };
  for (const RowsCase &rows : std::vector<RowsCase>{{"H of 16 rows", {16383, 0}, 0, 1},
                                                    {"H of 16 rows shifted", {16383, 0}, 3, 0},
                                                    {"P and H of 16 rows", {16383, 16383}, 0, 17},
                                                    {"P of 16 rows", {16383, 16383}, 4, 16}}) {
    rows_desc.el_shift = rows.el_shift;
    uint64_t events = 0;
    const std::vector<hr::Record> records =
        hr::angle(std::vector<Cplx>(16, rows.value), det, rows_desc, rows_tables, &events);
    check_equal(int64_t(records.size()), 1, rows.name + " record count");
    check_equal(int64_t(events), rows.events, rows.name + " saturation events");
  }

  // Clamp Z of one row of 16 equal channels at the DC bin
  Tables row_tables = unit_tables();
  for (uint16_t v = 0; v < 16; ++v) row_tables.antenna[0][v] = uint16_t(0x8000 | v << 4);
  uint64_t events = 0;
  hr::angle(std::vector<Cplx>(16, Cplx{16383, 0}), det, rows_desc, row_tables, &events);
  check_equal(int64_t(events), 1, "Z of one row at the DC bin");

  // Count H of a second peak only when it is kept. Twelve rows sum to 60,000 and 48,000 at
  // elevation 0, so each kept peak clamps exactly one H value.
  Tables grid_tables = unit_tables();
  for (uint16_t v = 0; v < 192; ++v)
    grid_tables.antenna[0][v] = uint16_t(0x8000 | (v % 16) << 4 | v / 16);
  Descriptor grid_desc = angle_descriptor();
  grid_desc.tx_count = 12;
  grid_desc.log2_azimuth = 4;
  grid_desc.az_scale = 0xF;
  std::vector<std::complex<double>> pair(192);
  for (uint32_t v = 0; v < 192; ++v) {
    pair[v] = std::polar(5000.0, 2.0 * kPi * 3.0 * (v % 16) / 16.0) +
              std::polar(4000.0, 2.0 * kPi * 9.0 * (v % 16) / 16.0);
  }
  uint64_t one_peak = 0;
  uint64_t two_peaks = 0;
  grid_desc.second_threshold = 0;
  const size_t first_count = hr::angle(quantize(pair), det, grid_desc, grid_tables, &one_peak).size();
  grid_desc.second_threshold = 64;
  const size_t second_count = hr::angle(quantize(pair), det, grid_desc, grid_tables, &two_peaks).size();
  check(first_count == 1 && second_count == 2, "second peak kept only with a threshold");
  check_equal(int64_t(one_peak), 1, "H events of the first peak alone");
  check_equal(int64_t(two_peaks), 2, "H events of two kept peaks");
}

Descriptor scene_descriptor() {
  Descriptor desc;
  desc.tx_count = 2;
  desc.log2_doppler = 5;
  desc.log2_samples = 6;
  desc.kept_bins = 32;
  desc.range_scale = 0x3F;
  desc.doppler_scale = 0x1F;
  desc.map_shift = 8;
  desc.list_capacity = 16;
  desc.guard_range = 1;
  desc.train_range = 4;
  desc.rank = 3;
  desc.guard_doppler = 1;
  desc.train_doppler_log2 = 2;
  desc.offset_range = 2048;
  desc.offset_doppler = 2048;
  desc.log2_azimuth = 5;
  desc.az_scale = 0x1F;
  desc.second_threshold = 64;
  desc.reciprocal = 67108864;  // 2**32 / 64
  return desc;
}

struct Target {
  uint32_t range_bin;
  uint32_t doppler_bin;
  std::vector<std::pair<double, double>> waves;  // azimuth bin and amplitude
};

// Cube of point targets on integer range, Doppler and azimuth bins over the
// straight 32-column array. The chirp phase follows the signed Doppler bin,
// because TDM slots alias a Doppler beyond D / 2 onto another azimuth.
hr::Cube scene_cube(const Descriptor &desc, const std::vector<Target> &targets) {
  hr::Cube cube = empty_cube(desc);
  const uint32_t chirps = desc.chirps();
  for (const Target &target : targets) {
    const double doppler = target.doppler_bin >= desc.doppler() / 2
                               ? double(target.doppler_bin) - desc.doppler()
                               : double(target.doppler_bin);
    for (uint32_t v = 0; v < desc.channels(); ++v) {
      for (uint32_t d = 0; d < desc.doppler(); ++d) {
        const uint32_t c = d * desc.tx_count + v / 16;
        std::complex<double> value = 0;
        for (const auto &[bin, amplitude] : target.waves) {
          value += std::polar(amplitude, 2.0 * kPi * (doppler * c / chirps + bin * v / 32.0));
        }
        cube.at(v, d, target.range_bin) =
            Cplx{std::lround(value.real()), std::lround(value.imag())};
      }
    }
  }
  return cube;
}

struct Expected {
  uint32_t range_bin;
  uint32_t doppler_bin;
  int azimuth_bin;
  uint16_t flags;
};

void check_records(const std::vector<hr::Record> &got, const std::vector<Expected> &expected,
                   const std::string &what) {
  check_equal(int64_t(got.size()), int64_t(expected.size()), what + " record count");
  for (size_t i = 0; i < std::min(got.size(), expected.size()); ++i) {
    const std::string label = what + " record " + std::to_string(i);
    check_equal(got[i].range_bin, expected[i].range_bin, label + " range bin");
    check_equal(got[i].doppler_bin, expected[i].doppler_bin, label + " Doppler bin");
    check_equal((got[i].azimuth + 128) >> 8, expected[i].azimuth_bin, label + " azimuth bin");
    check_equal(got[i].flags, expected[i].flags, label + " flags");
  }
}

void test_report() {
  section("report");
  const Tables tables = unit_tables();
  Descriptor desc = scene_descriptor();

  // Report two targets in CFAR order, the nearer one first
  const std::vector<Target> two = {{20, 25, {{-6.0, 3000.0}}}, {5, 7, {{4.0, 6000.0}}}};
  hr::DopplerOut out = hr::doppler_frame(scene_cube(desc, two), desc, tables, nullptr);
  hr::ReportResult result = hr::report(out, desc, tables);
  check_records(result.records, {{5, 7, 4, 0}, {20, 25, -6, 0}}, "two targets");
  check_equal(result.detections, 2, "two targets detections");
  check_equal(result.not_forwarded + result.dropped, 0, "two targets overflow");

  // Compare SNR with the integrated power over an empty floor
  // (32 * 6000**2 / 256 is 66.53 dB)
  if (!result.records.empty()) {
    const double snr_db = result.records[0].snr / 256.0;
    const double expected_db = 10.0 * std::log10(32.0 * 6000.0 * 6000.0 / 256.0);
    std::printf("  SNR %.3f dB against %.3f dB\n", snr_db, expected_db);
    check_near(snr_db, expected_db, 0.06, "SNR of the strong target");
  }

  // Put the stronger of two angles first in one cell
  const std::vector<Target> split = {{9, 3, {{3.0, 4000.0}, {12.0, 6000.0}}}};
  out = hr::doppler_frame(scene_cube(desc, split), desc, tables, nullptr);
  result = hr::report(out, desc, tables);
  check_records(result.records, {{9, 3, 12, 2}, {9, 3, 3, 3}}, "two angles in one cell");

  // Stop forwarding at C detections
  desc.list_capacity = 1;
  out = hr::doppler_frame(scene_cube(desc, two), desc, tables, nullptr);
  result = hr::report(out, desc, tables);
  check_records(result.records, {{5, 7, 4, 0}}, "capacity 1");
  check_equal(result.detections, 2, "capacity 1 detections");
  check_equal(result.not_forwarded, 1, "capacity 1 not forwarded");
  check_equal(result.dropped, 0, "capacity 1 dropped");

  // Drop records beyond C in order, second peaks included
  const std::vector<Target> doubles = {{5, 7, {{4.0, 6000.0}, {-8.0, 5000.0}}},
                                       {20, 25, {{-6.0, 6000.0}, {10.0, 5000.0}}}};
  desc.list_capacity = 3;
  out = hr::doppler_frame(scene_cube(desc, doubles), desc, tables, nullptr);
  result = hr::report(out, desc, tables);
  check_records(result.records, {{5, 7, 4, 2}, {5, 7, -8, 3}, {20, 25, -6, 2}}, "capacity 3");
  check_equal(result.not_forwarded, 0, "capacity 3 not forwarded");
  check_equal(result.dropped, 1, "capacity 3 dropped");
  desc.list_capacity = 2;
  result = hr::report(out, desc, tables);
  check_records(result.records, {{5, 7, 4, 2}, {5, 7, -8, 3}}, "capacity 2");
  check_equal(result.not_forwarded, 0, "capacity 2 not forwarded");
  check_equal(result.dropped, 2, "capacity 2 dropped");

  // Count the angle events of every forwarded detection, dropped records included
  desc.az_scale = 0;
  desc.az_shift = 0;
  uint64_t events = 0;
  std::vector<Cplx> gathered(desc.channels());
  for (const hr::Detection &det : hr::cfar(out.map, desc)) {
    for (uint32_t v = 0; v < desc.channels(); ++v) gathered[v] = out.at(v, det.range_bin, det.doppler_bin);
    hr::angle(gathered, det, desc, tables, &events);
  }
  desc.list_capacity = 2;
  result = hr::report(out, desc, tables);
  check(events > 0, "unscaled azimuth transform saturates");
  check_equal(result.dropped, 2, "records dropped while the events count");
  check_equal(int64_t(result.angle_saturation), int64_t(events), "angle events with records dropped");
  desc.list_capacity = 16;
  result = hr::report(out, desc, tables);
  check_equal(int64_t(result.angle_saturation), int64_t(events), "angle events with every record kept");
}

void test_pack() {
  section("record packing");
  hr::Record rec;
  rec.range_bin = 0x1234;
  rec.doppler_bin = 0x00AB;
  rec.azimuth = -2;
  rec.elevation = 0x0180;
  rec.snr = 0x4321;
  rec.flags = 3;
  rec.magnitude = 0xDEADBEEF;
  uint8_t bytes[16];
  hr::pack_record(rec, bytes);
  const uint8_t expected[16] = {0x34, 0x12, 0xAB, 0x00, 0xFE, 0xFF, 0x80, 0x01,
                                0x21, 0x43, 0x03, 0x00, 0xEF, 0xBE, 0xAD, 0xDE};
  for (int i = 0; i < 16; ++i)
    check_equal(bytes[i], expected[i], "record byte " + std::to_string(i));
}

void test_frame() {
  section("whole frame");
  const Tables tables = unit_tables();
  const Descriptor desc = scene_descriptor();

  // Synthesize a target at range bin 11, Doppler bin 21 (-11) and azimuth bin -5
  hr::RawFrame raw;
  raw.resize(desc.chirps(), desc.samples());
  for (uint32_t c = 0; c < desc.chirps(); ++c) {
    for (uint32_t rx = 0; rx < 16; ++rx) {
      const uint32_t v = 16 * (c % desc.tx_count) + rx;
      for (uint32_t n = 0; n < desc.samples(); ++n) {
        const double phase = 2.0 * kPi * (11.0 * n / 64.0 - 11.0 * c / 64.0 - 5.0 * v / 32.0);
        raw.at(c, rx, n) =
            Cplx{std::lround(4000.0 * std::cos(phase)), std::lround(4000.0 * std::sin(phase))};
      }
    }
  }

  // Drop MMIC 2 of chirp 9 and MMIC 0 of chirp 40
  raw.good[4 * 9 + 2] = 0;
  raw.good[4 * 40 + 0] = 0;
  hr::ChainCounts counts;
  const hr::Cube cube = hr::ingest_frame(raw, desc, tables, &counts);
  int64_t missing = 0;
  for (uint32_t rx = 0; rx < 16; ++rx) {
    for (uint32_t bin = 0; bin < 32; ++bin) {
      const Cplx &first = cube.at(16 + rx, 4, bin);  // chirp 9 is slot 1 of period 4
      const Cplx &second = cube.at(rx, 20, bin);     // chirp 40 is slot 0 of period 20
      if (rx / 4 == 2) missing += first.re != 0 || first.im != 0;
      if (rx / 4 == 0) missing += second.re != 0 || second.im != 0;
    }
  }
  check_equal(missing, 0, "rows of missing fragments are zero");
  check(cabs(cube.at(16 + 5, 4, 11)) > 3900.0,
        "good row of a partly missing chirp holds the target");
  check(cabs(cube.at(16 + 5, 4, 10)) < 4.0, "range neighbour of the target is empty");

  // Find the target through the post stage
  hr::DopplerOut out = hr::doppler_frame(cube, desc, tables, &counts);
  const hr::ReportResult result = hr::report(out, desc, tables);
  check_records(result.records, {{11, 21, -5, 0}}, "whole frame");
  check_equal(int64_t(counts.cal_saturation + counts.range_saturation + counts.doppler_saturation),
              0, "whole frame saturation");
}

template <typename Call>
bool throws(Call call) {
  try {
    call();
  } catch (const std::invalid_argument &) {
    return true;
  }
  return false;
}

void test_arguments() {
  section("argument checks");
  const Tables tables = unit_tables();
  const Descriptor desc = scene_descriptor();
  check(throws([&] { hr::condition_channel(std::vector<Cplx>(63), 0, desc, tables, nullptr); }),
        "conditioner refuses a wrong sample count");
  check(throws([&] { hr::condition_channel(std::vector<Cplx>(64), 16, desc, tables, nullptr); }),
        "conditioner refuses RX 16");
  check(throws([&] { hr::range_channel(std::vector<Cplx>(32), desc, nullptr); }),
        "range FFT refuses a wrong sample count");
  Descriptor other = desc;
  other.tx_count = 1;
  check(throws([&] { hr::doppler_frame(empty_cube(other), desc, tables, nullptr); }),
        "Doppler engine refuses a cube of another shape");
  check(throws([&] { hr::cfar(std::vector<uint16_t>(100), desc); }),
        "CFAR refuses a map of another size");
  check(throws([&] { hr::angle(std::vector<Cplx>(16), hr::Detection{}, desc, tables); }),
        "angle engine refuses a wrong channel count");
  hr::RawFrame raw;
  raw.resize(desc.chirps() - 1, desc.samples());
  check(throws([&] { hr::ingest_frame(raw, desc, tables, nullptr); }),
        "ingest refuses a short frame");
}
}  // namespace

int main() {
  try {
    test_conditioner();
    test_interference();
    test_range();
    test_descriptor();
    test_doppler();
    test_cfar();
    test_angle();
    test_block_scaling();
    test_report();
    test_pack();
    test_frame();
    test_arguments();
  } catch (const std::exception &error) {
    std::printf("FAIL model: exception %s\n", error.what());
    return 1;
  }

  if (failures) {
    std::printf("FAIL model: %d of %d checks\n", failures, checks);
    return 1;
  }
  std::printf("PASS model: %d checks\n", checks);
  return 0;
}
