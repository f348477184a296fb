// Reference model of the Hatchel-RSP chain
#include "hr_model.h"

#include <algorithm>
#include <stdexcept>

namespace hr {

namespace {

constexpr int kSampleWidth = 16;
constexpr uint32_t kTaperReach = 7;
constexpr int kElevationLog2 = 4;
constexpr uint32_t kElevationLength = 1u << kElevationLog2;

void require(bool condition, const char *message) {
  if (!condition) throw std::invalid_argument(message);
}

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

// Round and saturate both parts, one event per complex value
Cplx round_sat(const Cplx &value, int shift, int width, uint64_t *events) {
  bool event = false;
  Cplx result;
  result.re = sat(rnd(value.re, shift), width, &event);
  result.im = sat(rnd(value.im, shift), width, &event);
  if (event && events) ++*events;
  return result;
}

Cplx scale(const Cplx &value, int64_t factor) { return {value.re * factor, value.im * factor}; }

uint32_t field(uint32_t word, int low, int width) {
  return (word >> low) & ((uint32_t{1} << width) - 1);
}

void place(uint32_t &word, uint64_t value, int low, int width) {
  const uint32_t mask = (uint32_t{1} << width) - 1;
  word |= (static_cast<uint32_t>(value) & mask) << low;
}

bool fits(uint64_t value, int width) { return value < (uint64_t{1} << width); }

uint32_t floor_log2(uint32_t value) {
  uint32_t result = 0;
  while (value >>= 1) ++result;
  return result;
}

// First index of the largest value
uint32_t largest(const std::vector<int64_t> &values) {
  uint32_t best = 0;
  for (uint32_t i = 1; i < values.size(); ++i) {
    if (values[i] > values[best]) best = i;
  }
  return best;
}

// Parabolic fraction of a peak in 1/256 bin, neighbours taken modulo the length
int64_t interpolate(const std::vector<int64_t> &values, uint32_t index) {
  const uint32_t length = static_cast<uint32_t>(values.size());
  const int64_t below = values[(index + length - 1) % length];
  const int64_t centre = values[index];
  const int64_t above = values[(index + 1) % length];
  const int64_t num = above - below;
  const int64_t den = 2 * (2 * centre - below - above);
  if (den == 0) return 0;

  // A peak never has a negative curvature term, so the divider sees unsigned operands
  if (den < 0) throw std::logic_error("interpolate: peak below its neighbours");
  const int64_t quotient = static_cast<int64_t>(
      udiv(static_cast<uint64_t>(256 * magnitude(num)), static_cast<uint64_t>(den), 8));
  const int64_t fraction = std::min<int64_t>(quotient, 127);
  return num < 0 ? -fraction : fraction;
}

int64_t signed_bin(uint32_t index, uint32_t length) {
  return index >= length / 2 ? int64_t{index} - length : int64_t{index};
}

}  // namespace

std::vector<Cplx> condition_channel(const std::vector<Cplx> &raw, uint32_t rx,
                                    const Descriptor &desc, const Tables &tables,
                                    ChainCounts *counts) {
  const uint32_t length = desc.samples();
  require(raw.size() == length, "condition_channel: sample count differs from N");
  require(rx < 16, "condition_channel: rx out of range");
  ChainCounts unused;
  ChainCounts &count = counts ? *counts : unused;

  // Remove DC
  Cplx sum;
  for (const Cplx &x : raw) {
    sum.re += x.re;
    sum.im += x.im;
  }
  const Cplx mean{rnd(sum.re, desc.log2_samples), rnd(sum.im, desc.log2_samples)};

  // Calibrate
  const Cplx &cal = tables.rx_cal[desc.bank_rx_cal][rx];
  std::vector<Cplx> calibrated(length);
  for (uint32_t n = 0; n < length; ++n) {
    const Cplx centred{raw[n].re - mean.re, raw[n].im - mean.im};
    calibrated[n] = round_sat(cmul(centred, cal), 14, kSampleWidth, &count.cal_saturation);
  }

  // Flag ADC saturation and interference
  std::vector<uint8_t> flagged(length, 0);
  if (desc.intf_enable) {
    const int64_t level = desc.adc_level;
    int64_t estimate = desc.est_init;
    for (uint32_t n = 0; n < length; ++n) {
      const Cplx &x = raw[n];
      const Cplx &x2 = calibrated[n];
      const bool adc = x.re >= level || x.re <= -level || x.im >= level || x.im <= -level;
      const int64_t larger = std::max(magnitude(x2.re), magnitude(x2.im));
      const int64_t smaller = std::min(magnitude(x2.re), magnitude(x2.im));
      const int64_t envelope = larger + (smaller >> 1);
      const bool burst = 16 * envelope > estimate * int64_t{desc.intf_ratio};
      if (adc || burst) {
        flagged[n] = 1;
        ++count.intf_flagged;
        ++count.lane_flagged[rx / 8];
        if (adc) ++count.adc_saturated;
        if (adc) ++count.lane_adc_saturated[rx / 8];
      } else {
        estimate += (envelope - estimate) >> desc.intf_tc;
      }
    }
  }

  // Measure distance to the nearest flagged sample
  std::vector<uint32_t> distance(length, kTaperReach + 1);
  uint32_t since = kTaperReach + 1;
  for (uint32_t n = 0; n < length; ++n) {
    since = flagged[n] ? 0 : std::min(since + 1, kTaperReach + 1);
    distance[n] = since;
  }
  since = kTaperReach + 1;
  for (uint32_t n = length; n-- > 0;) {
    since = flagged[n] ? 0 : std::min(since + 1, kTaperReach + 1);
    distance[n] = std::min(distance[n], since);
  }

  // Zero, taper and window
  const auto &window = tables.range_window[desc.bank_range_window];
  std::vector<Cplx> result(length);
  for (uint32_t n = 0; n < length; ++n) {
    Cplx x3 = calibrated[n];
    if (distance[n] == 0) {
      x3 = Cplx{};
    } else if (distance[n] <= kTaperReach) {
      x3 = round_sat(scale(x3, 4096 * int64_t{distance[n]}), 15, kSampleWidth, nullptr);
    }

    // Saturation at the window raises no event
    result[n] = round_sat(scale(x3, window[n]), 15, kSampleWidth, nullptr);
  }
  return result;
}

std::vector<Cplx> range_channel(const std::vector<Cplx> &conditioned, const Descriptor &desc,
                                ChainCounts *counts) {
  const uint32_t length = desc.samples();
  require(conditioned.size() == length, "range_channel: sample count differs from N");
  require(desc.kept_bins <= length, "range_channel: K exceeds N");
  ChainCounts unused;
  ChainCounts &count = counts ? *counts : unused;

  // Transform
  const int log2n = static_cast<int>(desc.log2_samples);
  const FftResult spectrum = fft(conditioned, log2n, desc.range_scale);
  count.range_saturation += spectrum.sat_events;
  count.range_fft_saturation += spectrum.sat_events;

  // Convert kept bins for the cube
  std::vector<Cplx> kept(desc.kept_bins);
  const uint64_t before = count.range_saturation;
  for (uint32_t k = 0; k < desc.kept_bins; ++k) {
    kept[k] = round_sat(spectrum.out[bitrev(k, log2n)], static_cast<int>(desc.range_shift),
                        kSampleWidth, &count.range_saturation);
  }
  count.cube_saturation += count.range_saturation - before;
  return kept;
}

Descriptor decode_descriptor(const uint32_t words[16]) {
  Descriptor desc;

  // Sizes and banks
  desc.tx_count = field(words[0], 0, 4);
  desc.log2_doppler = field(words[0], 4, 4);
  desc.log2_samples = field(words[0], 8, 4);
  desc.kept_bins = field(words[0], 12, 10);
  desc.repeat = field(words[0], 22, 1);
  desc.bank_range_window = field(words[0], 23, 1);
  desc.bank_rx_cal = field(words[0], 24, 1);
  desc.bank_doppler_window = field(words[0], 25, 1);
  desc.bank_va_cal = field(words[0], 26, 1);
  desc.bank_antenna = field(words[0], 27, 1);

  // TX slot sequence
  for (int p = 0; p < 12; ++p) desc.tx_sequence[p] = field(words[1 + p / 8], 4 * (p % 8), 4);

  // Scaling
  desc.range_scale = field(words[3], 0, 10);
  desc.range_shift = field(words[3], 10, 4);
  desc.doppler_scale = field(words[3], 14, 8);
  desc.doppler_shift = field(words[3], 22, 4);
  desc.map_shift = field(words[3], 26, 5);

  // List and raw capture
  desc.list_address = (words[4] & ~uint32_t{0x1F}) | uint64_t{field(words[5], 0, 8)} << 32;
  desc.list_capacity = field(words[5], 8, 13);
  desc.raw_address = (words[6] & ~uint32_t{0xFFF}) | uint64_t{field(words[7], 0, 8)} << 32;
  desc.raw_first = field(words[7], 8, 10);
  desc.raw_count = field(words[7], 18, 5);

  // Timeouts and interference detector
  desc.chirp_timeout = field(words[8], 0, 20);
  desc.frame_timeout = field(words[9], 0, 24);
  desc.intf_ratio = field(words[10], 0, 8);
  desc.intf_tc = field(words[10], 8, 4);
  desc.intf_enable = field(words[10], 12, 1);
  desc.adc_level = field(words[10], 16, 16);
  desc.est_init = field(words[11], 0, 16);

  // CFAR
  desc.guard_range = field(words[12], 0, 5);
  desc.train_range = field(words[12], 5, 5);
  desc.rank = field(words[12], 10, 6);
  desc.guard_doppler = field(words[12], 16, 3);
  desc.train_doppler_log2 = field(words[12], 19, 3);
  desc.offset_range = field(words[13], 0, 16);
  desc.offset_doppler = field(words[13], 16, 16);

  // Angle
  desc.log2_azimuth = field(words[14], 0, 4);
  desc.az_scale = field(words[14], 4, 7);
  desc.az_shift = field(words[14], 11, 4);
  desc.el_scale = field(words[14], 15, 4);
  desc.el_shift = field(words[14], 19, 4);
  desc.second_threshold = field(words[14], 23, 8);
  desc.reciprocal = words[15];
  desc.tag = field(words[2], 16, 16);
  return desc;
}

void encode_descriptor(const Descriptor &desc, uint32_t words[16]) {
  for (int i = 0; i < 16; ++i) words[i] = 0;

  // Sizes and banks
  place(words[0], desc.tx_count, 0, 4);
  place(words[0], desc.log2_doppler, 4, 4);
  place(words[0], desc.log2_samples, 8, 4);
  place(words[0], desc.kept_bins, 12, 10);
  place(words[0], desc.repeat, 22, 1);
  place(words[0], desc.bank_range_window, 23, 1);
  place(words[0], desc.bank_rx_cal, 24, 1);
  place(words[0], desc.bank_doppler_window, 25, 1);
  place(words[0], desc.bank_va_cal, 26, 1);
  place(words[0], desc.bank_antenna, 27, 1);

  // TX slot sequence
  for (int p = 0; p < 12; ++p) place(words[1 + p / 8], desc.tx_sequence[p], 4 * (p % 8), 4);

  // Scaling
  place(words[3], desc.range_scale, 0, 10);
  place(words[3], desc.range_shift, 10, 4);
  place(words[3], desc.doppler_scale, 14, 8);
  place(words[3], desc.doppler_shift, 22, 4);
  place(words[3], desc.map_shift, 26, 5);

  // List and raw capture
  words[4] = static_cast<uint32_t>(desc.list_address) & ~uint32_t{0x1F};
  place(words[5], desc.list_address >> 32, 0, 8);
  place(words[5], desc.list_capacity, 8, 13);
  words[6] = static_cast<uint32_t>(desc.raw_address) & ~uint32_t{0xFFF};
  place(words[7], desc.raw_address >> 32, 0, 8);
  place(words[7], desc.raw_first, 8, 10);
  place(words[7], desc.raw_count, 18, 5);

  // Timeouts and interference detector
  place(words[8], desc.chirp_timeout, 0, 20);
  place(words[9], desc.frame_timeout, 0, 24);
  place(words[10], desc.intf_ratio, 0, 8);
  place(words[10], desc.intf_tc, 8, 4);
  place(words[10], desc.intf_enable, 12, 1);
  place(words[10], desc.adc_level, 16, 16);
  place(words[11], desc.est_init, 0, 16);

  // CFAR
  place(words[12], desc.guard_range, 0, 5);
  place(words[12], desc.train_range, 5, 5);
  place(words[12], desc.rank, 10, 6);
  place(words[12], desc.guard_doppler, 16, 3);
  place(words[12], desc.train_doppler_log2, 19, 3);
  place(words[13], desc.offset_range, 0, 16);
  place(words[13], desc.offset_doppler, 16, 16);

  // Angle
  place(words[14], desc.log2_azimuth, 0, 4);
  place(words[14], desc.az_scale, 4, 7);
  place(words[14], desc.az_shift, 11, 4);
  place(words[14], desc.el_scale, 15, 4);
  place(words[14], desc.el_shift, 19, 4);
  place(words[14], desc.second_threshold, 23, 8);

  // Reciprocal and tag
  words[15] = desc.reciprocal;
  place(words[2], desc.tag, 16, 16);
}

bool descriptor_valid(const Descriptor &desc, const Limits &limits) {
  // Refuse values that no descriptor word can hold
  const bool encodable =
      fits(desc.tx_count, 4) && fits(desc.log2_doppler, 4) && fits(desc.log2_samples, 4) &&
      fits(desc.kept_bins, 10) && fits(desc.range_scale, 10) && fits(desc.range_shift, 4) &&
      fits(desc.doppler_scale, 8) && fits(desc.doppler_shift, 4) && fits(desc.map_shift, 5) &&
      fits(desc.list_address, 40) && (desc.list_address & 0x1F) == 0 &&
      fits(desc.list_capacity, 13) && fits(desc.raw_address, 40) &&
      (desc.raw_address & 0xFFF) == 0 && fits(desc.raw_first, 10) && fits(desc.raw_count, 5) &&
      fits(desc.chirp_timeout, 20) && fits(desc.frame_timeout, 24) && fits(desc.intf_ratio, 8) &&
      fits(desc.intf_tc, 4) && fits(desc.adc_level, 16) && fits(desc.est_init, 16) &&
      fits(desc.guard_range, 5) && fits(desc.train_range, 5) && fits(desc.rank, 6) &&
      fits(desc.guard_doppler, 3) && fits(desc.train_doppler_log2, 3) &&
      fits(desc.offset_range, 16) && fits(desc.offset_doppler, 16) && fits(desc.log2_azimuth, 4) &&
      fits(desc.az_scale, 7) && fits(desc.az_shift, 4) && fits(desc.el_scale, 4) &&
      fits(desc.el_shift, 4) && fits(desc.second_threshold, 8);
  if (!encodable) return false;
  for (uint32_t index : desc.tx_sequence) {
    if (!fits(index, 4)) return false;
  }

  // Sizes
  if (desc.tx_count < 1 || desc.tx_count > limits.tx_max) return false;
  if (desc.log2_doppler < 4 || desc.log2_doppler > floor_log2(limits.doppler_len_max)) return false;
  if (desc.log2_samples < 4 || desc.log2_samples > floor_log2(limits.range_len_max)) return false;
  const uint64_t kept_max = std::min(desc.samples(), limits.kept_bins_max);
  if (desc.kept_bins < 16 || desc.kept_bins > kept_max || desc.kept_bins % 16 != 0) return false;
  if (uint64_t{desc.kept_bins} * desc.doppler() > limits.map_cells_max) return false;
  const uint64_t chirps = uint64_t{desc.tx_count} * desc.doppler();
  if (chirps > 1024) return false;

  // TX indices of the slots in use
  for (uint32_t p = 0; p < desc.tx_count; ++p) {
    if (desc.tx_sequence[p] >= 12) return false;
  }

  // Scaling, list and capture
  if (desc.range_shift > 8 || desc.doppler_shift > 8 || desc.map_shift > 31) return false;
  if (desc.list_capacity < 1 || desc.list_capacity > limits.list_records_max) return false;
  if (desc.raw_first >= chirps || desc.raw_count > 16) return false;
  if (uint64_t{desc.raw_first} + desc.raw_count > chirps) return false;

  // Timeouts and detector
  if (desc.chirp_timeout < 1 || desc.frame_timeout < 1) return false;
  if (desc.adc_level < 1 || desc.adc_level > 32768) return false;

  // CFAR
  if (desc.guard_range > 16 || desc.train_range < 1 || desc.train_range > 16) return false;
  if (desc.guard_range + desc.train_range > 32) return false;
  if (desc.rank < 1 || desc.rank > 2 * desc.train_range) return false;
  if (desc.guard_doppler > 7 || desc.train_doppler_log2 > 4) return false;
  if (desc.guard_doppler + (1u << desc.train_doppler_log2) >= desc.doppler() / 2) return false;

  // Angle
  if (desc.log2_azimuth < 4 || desc.log2_azimuth > floor_log2(limits.azimuth_len_max)) return false;
  if (desc.az_shift > 8 || desc.el_shift > 8) return false;
  return true;
}

DopplerOut doppler_frame(const Cube &cube, const Descriptor &desc, const Tables &tables,
                         ChainCounts *counts) {
  const uint32_t channels = desc.channels();
  const uint32_t length = desc.doppler();
  const uint32_t kept = desc.kept_bins;
  require(cube.channels == channels && cube.doppler == length && cube.kept == kept,
          "doppler_frame: cube shape differs from the descriptor");
  require(cube.data.size() == size_t{channels} * length * kept, "doppler_frame: cube data size");
  ChainCounts unused;
  ChainCounts &count = counts ? *counts : unused;

  DopplerOut out;
  out.channels = channels;
  out.doppler = length;
  out.kept = kept;
  out.data.resize(size_t{channels} * length * kept);
  out.map.assign(size_t{length} * kept, 0);

  const int log2d = static_cast<int>(desc.log2_doppler);
  const int shift = static_cast<int>(desc.doppler_shift);
  const auto &window = tables.doppler_window[desc.bank_doppler_window];
  std::vector<uint32_t> order(length);
  for (uint32_t k = 0; k < length; ++k) order[k] = bitrev(k, log2d);
  std::vector<Cplx> row(length);

  // Walk the cube a range group at a time, so each channel's rows stay in cache
  constexpr uint32_t kGroup = 16;
  std::vector<uint32_t> cells(size_t{kGroup} * length);
  for (uint32_t first = 0; first < kept; first += kGroup) {
    const uint32_t bins = std::min(kGroup, kept - first);
    for (uint32_t v = 0; v < channels; ++v) {
      for (uint32_t b = 0; b < bins; ++b) {
        const uint32_t bin = first + b;

        // Window the channel's chirps
        for (uint32_t d = 0; d < length; ++d) {
          row[d] = round_sat(scale(cube.at(v, d, bin), window[d]), 15, kSampleWidth, nullptr);
        }

        // Transform and convert
        const FftResult spectrum = fft(row, log2d, desc.doppler_scale);
        count.doppler_saturation += spectrum.sat_events;
        for (uint32_t k = 0; k < length; ++k) {
          const Cplx z =
              round_sat(spectrum.out[order[k]], shift, kSampleWidth, &count.doppler_saturation);
          out.data[(size_t{bin} * length + k) * channels + v] = z;

          // Integrate power over the channels
          const uint64_t q = static_cast<uint64_t>(z.re * z.re + z.im * z.im);
          uint32_t &cell = cells[size_t{b} * length + k];
          cell = v == 0 ? acc_first(q) : acc_add(cell, q);
        }
      }
    }

    // Write the log2 map rows of the group
    for (uint32_t b = 0; b < bins; ++b) {
      for (uint32_t k = 0; k < length; ++k) {
        bool clamped = false;
        out.map[size_t{first + b} * length + k] = map_value(cells[size_t{b} * length + k], desc.map_shift, &clamped);
        count.map_clamp += clamped ? 1 : 0;
      }
    }
  }
  return out;
}

std::vector<Detection> cfar(const std::vector<uint16_t> &map, const Descriptor &desc) {
  const int64_t kept = desc.kept_bins;
  const int64_t length = desc.doppler();
  require(map.size() == size_t(kept * length), "cfar: map size differs from K D");
  require(desc.train_range >= 1 && desc.rank >= 1 && desc.rank <= 2 * desc.train_range,
          "cfar: rank outside the training set");
  const int64_t guard_range = desc.guard_range;
  const int64_t train_range = desc.train_range;
  const int64_t guard_doppler = desc.guard_doppler;
  const int64_t train_doppler = int64_t{1} << desc.train_doppler_log2;
  constexpr int64_t kOutside = 65535;

  auto cell = [&](int64_t r, int64_t k) -> int64_t {
    return map[size_t(r * length + ((k % length) + length) % length)];
  };

  std::vector<Detection> detections;
  std::vector<int64_t> training(size_t(2 * train_range));
  for (int64_t r = 0; r < kept; ++r) {
    for (int64_t k = 0; k < length; ++k) {
      const int64_t value = cell(r, k);

      // Rank the range training cells
      for (int64_t i = 0; i < train_range; ++i) {
        const int64_t below = r - guard_range - train_range + i;
        const int64_t above = r + guard_range + 1 + i;
        training[size_t(i)] = below >= 0 ? cell(below, k) : kOutside;
        training[size_t(train_range + i)] = above < kept ? cell(above, k) : kOutside;
      }
      const auto ranked = training.begin() + (desc.rank - 1);
      std::nth_element(training.begin(), ranked, training.end());
      const int64_t os = *ranked;

      // Average the Doppler training cells with wraparound
      int64_t sum = 0;
      for (int64_t i = 1; i <= train_doppler; ++i) {
        sum += cell(r, k - guard_doppler - i) + cell(r, k + guard_doppler + i);
      }
      const int64_t ca = sum >> (desc.train_doppler_log2 + 1);

      // Test both thresholds and the 3x3 peak
      if (value < os + desc.offset_range || value < ca + desc.offset_doppler) continue;
      bool peak = true;
      for (int64_t dr = -1; dr <= 1 && peak; ++dr) {
        if (r + dr < 0 || r + dr >= kept) continue;
        for (int64_t dk = -1; dk <= 1; ++dk) {
          if ((dr != 0 || dk != 0) && cell(r + dr, k + dk) > value) peak = false;
        }
      }
      if (!peak) continue;

      Detection det;
      det.range_bin = static_cast<uint32_t>(r);
      det.doppler_bin = static_cast<uint32_t>(k);
      det.snr = static_cast<uint32_t>(usat(rnd((value - std::max(os, ca)) * 24660, 16), 16));
      detections.push_back(det);
    }
  }
  return detections;
}

std::vector<Record> angle(const std::vector<Cplx> &channels, const Detection &det,
                          const Descriptor &desc, const Tables &tables, uint64_t *saturation) {
  const uint32_t count = desc.channels();
  const uint32_t length = desc.doppler();
  const uint32_t columns = desc.azimuth();
  require(channels.size() == count, "angle: channel count differs from V");
  require(det.doppler_bin < length, "angle: Doppler bin out of range");
  uint64_t events = 0;

  // Find the block exponent over every gathered part, disabled channels included
  int64_t largest_part = 0;
  for (const Cplx &value : channels) {
    for (const int64_t part : {value.re, value.im}) {
      require(part == sat(part, kSampleWidth), "angle: channel value wider than 16 bits");
      largest_part = std::max(largest_part, part >= 0 ? part : -1 - part);
    }
  }
  const int exponent =
      largest_part == 0 ? 0 : 13 - static_cast<int>(floor_log2(static_cast<uint32_t>(largest_part)));
  auto block_scale = [exponent](int64_t part) {
    return exponent >= 0 ? part * (int64_t{1} << exponent) : rnd(part, 1);
  };

  // Correct the Doppler phase of each slot position
  const int64_t signed_doppler =
      det.doppler_bin >= length / 2 ? int64_t{det.doppler_bin} - length : int64_t{det.doppler_bin};
  const uint32_t step = static_cast<uint32_t>(signed_doppler) * desc.reciprocal;
  std::vector<Cplx> corrected(count);
  uint32_t phase = 0;
  for (uint32_t p = 0; p < desc.tx_count; ++p) {
    const Cplx rotation = twiddle(1024, phase >> 22);
    for (uint32_t rx = 0; rx < 16; ++rx) {
      const uint32_t v = 16 * p + rx;
      const Cplx scaled{block_scale(channels[v].re), block_scale(channels[v].im)};
      const Cplx y = round_sat(cmul(scaled, rotation), 16, kSampleWidth, &events);
      corrected[v] =
          round_sat(cmul(y, tables.va_cal[desc.bank_va_cal][v]), 14, kSampleWidth, &events);
    }
    phase += step;
  }

  // Map channels onto the grid
  std::vector<std::vector<Cplx>> grid(kElevationLength, std::vector<Cplx>(columns));
  std::vector<bool> occupied(kElevationLength, false);
  for (uint32_t v = 0; v < count; ++v) {
    const uint16_t entry = tables.antenna[desc.bank_antenna][v];
    if (!(entry & 0x8000)) continue;
    const uint32_t row = entry & 0xF;

    // Keep the low log2 A bits of a column beyond A
    const uint32_t column = ((entry >> 4) & 0x7F) & (columns - 1);
    Cplx &point = grid[row][column];
    bool clamped = false;
    point.re = sat(point.re + corrected[v].re, kSampleWidth, &clamped);
    point.im = sat(point.im + corrected[v].im, kSampleWidth, &clamped);
    if (clamped) ++events;
    occupied[row] = true;
  }

  // Transform occupied rows and form the power profile
  const int log2a = static_cast<int>(desc.log2_azimuth);
  std::vector<std::vector<Cplx>> spectrum(kElevationLength, std::vector<Cplx>(columns));
  std::vector<int64_t> power(columns, 0);
  for (uint32_t e = 0; e < kElevationLength; ++e) {
    if (!occupied[e]) continue;
    const FftResult row = fft(grid[e], log2a, desc.az_scale);
    events += row.sat_events;
    for (uint32_t a = 0; a < columns; ++a) {
      const Cplx z = round_sat(row.out[bitrev(a, log2a)], static_cast<int>(desc.az_shift),
                               kSampleWidth, &events);
      spectrum[e][a] = z;
      power[a] += z.re * z.re + z.im * z.im;
    }
  }
  for (int64_t &value : power) {
    bool clamped = false;
    value = usat(value, 32, &clamped);
    if (clamped) ++events;
  }

  // Find the first peak and the strongest separate local peak
  const uint32_t first = largest(power);
  bool found = false;
  uint32_t second = 0;
  for (uint32_t a = 0; a < columns; ++a) {
    const uint32_t below = (a + columns - 1) % columns;
    const uint32_t above = (a + 1) % columns;
    if (a == first || below == first || above == first) continue;
    if (!(power[a] > power[below] && power[a] >= power[above])) continue;
    if (!found || power[a] > power[second]) second = a;
    found = true;
  }
  const bool keep_second = found && desc.second_threshold != 0 &&
                           256 * power[second] >= int64_t{desc.second_threshold} * power[first];

  // Estimate elevation and build one record per kept peak
  std::vector<uint32_t> peaks{first};
  if (keep_second) peaks.push_back(second);
  std::vector<Record> records;
  for (size_t i = 0; i < peaks.size(); ++i) {
    const uint32_t peak = peaks[i];
    std::vector<Cplx> column(kElevationLength);
    for (uint32_t e = 0; e < kElevationLength; ++e) column[e] = spectrum[e][peak];
    const FftResult lifted = fft(column, kElevationLog2, desc.el_scale);
    events += lifted.sat_events;
    std::vector<int64_t> elevation_power(kElevationLength);
    for (uint32_t e = 0; e < kElevationLength; ++e) {
      const Cplx h = round_sat(lifted.out[bitrev(e, kElevationLog2)],
                               static_cast<int>(desc.el_shift), kSampleWidth, &events);
      elevation_power[e] = h.re * h.re + h.im * h.im;
    }
    const uint32_t row = largest(elevation_power);

    // Undo the block exponent in the power field
    bool clamped = false;
    const int64_t magnitude_field =
        exponent >= 0 ? rnd(power[peak], 2 * exponent) : usat(4 * power[peak], 32, &clamped);
    if (clamped) ++events;

    Record rec;
    rec.range_bin = static_cast<uint16_t>(det.range_bin);
    rec.doppler_bin = static_cast<uint16_t>(det.doppler_bin);
    rec.azimuth = static_cast<int16_t>(256 * signed_bin(peak, columns) + interpolate(power, peak));
    rec.elevation = static_cast<int16_t>(256 * signed_bin(row, kElevationLength) +
                                         interpolate(elevation_power, row));
    rec.snr = static_cast<uint16_t>(det.snr);
    rec.flags = static_cast<uint16_t>((i == 1 ? 1 : 0) | (keep_second ? 2 : 0));
    rec.magnitude = static_cast<uint32_t>(magnitude_field);
    records.push_back(rec);
  }
  if (saturation) *saturation += events;
  return records;
}

ReportResult report(const DopplerOut &out, const Descriptor &desc, const Tables &tables) {
  const uint32_t channels = desc.channels();
  require(out.channels == channels && out.doppler == desc.doppler() && out.kept == desc.kept_bins,
          "report: Doppler output shape differs from the descriptor");
  ReportResult result;

  // Forward at most C detections
  const std::vector<Detection> detections = cfar(out.map, desc);
  const size_t capacity = desc.list_capacity;
  const size_t forwarded = std::min(detections.size(), capacity);
  result.detections = static_cast<uint32_t>(detections.size());
  result.not_forwarded = static_cast<uint32_t>(detections.size() - forwarded);

  // Gather, estimate angles and keep the first C records
  std::vector<Cplx> gathered(channels);
  for (size_t i = 0; i < forwarded; ++i) {
    const Detection &det = detections[i];
    for (uint32_t v = 0; v < channels; ++v) gathered[v] = out.at(v, det.range_bin, det.doppler_bin);
    for (const Record &rec : angle(gathered, det, desc, tables, &result.angle_saturation)) {
      if (result.records.size() < capacity) {
        result.records.push_back(rec);
      } else {
        ++result.dropped;
      }
    }
  }
  return result;
}

void pack_record(const Record &rec, uint8_t bytes[16]) {
  const uint16_t halves[6] = {rec.range_bin,
                              rec.doppler_bin,
                              static_cast<uint16_t>(rec.azimuth),
                              static_cast<uint16_t>(rec.elevation),
                              rec.snr,
                              rec.flags};
  for (int i = 0; i < 6; ++i) {
    bytes[2 * i] = static_cast<uint8_t>(halves[i]);
    bytes[2 * i + 1] = static_cast<uint8_t>(halves[i] >> 8);
  }
  for (int i = 0; i < 4; ++i) bytes[12 + i] = static_cast<uint8_t>(rec.magnitude >> (8 * i));
}

Cube ingest_frame(const RawFrame &raw, const Descriptor &desc, const Tables &tables,
                  ChainCounts *counts) {
  const uint32_t chirps = desc.chirps();
  const uint32_t length = desc.samples();
  require(raw.chirps == chirps && raw.samples == length,
          "ingest_frame: raw frame shape differs from the descriptor");
  require(raw.data.size() == size_t{chirps} * 16 * length && raw.good.size() == size_t{chirps} * 4,
          "ingest_frame: raw frame data size");

  Cube cube;
  cube.channels = desc.channels();
  cube.doppler = desc.doppler();
  cube.kept = desc.kept_bins;
  cube.data.assign(size_t{cube.channels} * cube.doppler * cube.kept, Cplx{});

  // Process the good fragments of every chirp, leaving missing rows zero
  std::vector<Cplx> samples(length);
  for (uint32_t c = 0; c < chirps; ++c) {
    const uint32_t slot = c % desc.tx_count;
    const uint32_t d = c / desc.tx_count;
    for (uint32_t rx = 0; rx < 16; ++rx) {
      if (!raw.good[size_t{c} * 4 + rx / 4]) continue;
      for (uint32_t n = 0; n < length; ++n) samples[n] = raw.at(c, rx, n);
      const std::vector<Cplx> row =
          range_channel(condition_channel(samples, rx, desc, tables, counts), desc, counts);
      for (uint32_t bin = 0; bin < cube.kept; ++bin) cube.at(16 * slot + rx, d, bin) = row[bin];
    }
  }
  return cube;
}

}  // namespace hr
