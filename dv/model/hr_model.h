// Reference model of the Hatchel-RSP processing chain
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "hr_model_arith.h"

namespace hr {

// Build maxima
struct Limits {
  uint32_t range_len_max = 1024;
  uint32_t kept_bins_max = 512;
  uint32_t doppler_len_max = 256;
  uint32_t tx_max = 12;
  uint32_t azimuth_len_max = 128;
  uint32_t map_cells_max = 65536;
  uint32_t list_records_max = 4096;
};

// Decoded descriptor, field names as in the specification
struct Descriptor {
  uint32_t tx_count = 1;
  uint32_t log2_doppler = 4;
  uint32_t log2_samples = 4;
  uint32_t kept_bins = 16;
  bool repeat = false;
  bool bank_range_window = false;
  bool bank_rx_cal = false;
  bool bank_doppler_window = false;
  bool bank_va_cal = false;
  bool bank_antenna = false;
  std::array<uint32_t, 12> tx_sequence{};
  uint32_t range_scale = 0;
  uint32_t range_shift = 0;
  uint32_t doppler_scale = 0;
  uint32_t doppler_shift = 0;
  uint32_t map_shift = 0;
  uint64_t list_address = 0;
  uint32_t list_capacity = 1;
  uint64_t raw_address = 0;
  uint32_t raw_first = 0;
  uint32_t raw_count = 0;
  uint32_t chirp_timeout = 1;
  uint32_t frame_timeout = 1;
  uint32_t intf_ratio = 0;
  uint32_t intf_tc = 0;
  bool intf_enable = false;
  uint32_t adc_level = 32768;
  uint32_t est_init = 0;
  uint32_t guard_range = 0;
  uint32_t train_range = 1;
  uint32_t rank = 1;
  uint32_t guard_doppler = 0;
  uint32_t train_doppler_log2 = 0;
  uint32_t offset_range = 0;
  uint32_t offset_doppler = 0;
  uint32_t log2_azimuth = 4;
  uint32_t az_scale = 0;
  uint32_t az_shift = 0;
  uint32_t el_scale = 0;
  uint32_t el_shift = 0;
  uint32_t second_threshold = 0;
  uint32_t reciprocal = 0;
  uint32_t tag = 0;

  uint32_t samples() const { return 1u << log2_samples; }
  uint32_t doppler() const { return 1u << log2_doppler; }
  uint32_t chirps() const { return tx_count * doppler(); }
  uint32_t channels() const { return 16 * tx_count; }
  uint32_t groups() const { return kept_bins / 16; }
  uint32_t azimuth() const { return 1u << log2_azimuth; }
};

// Descriptor words (16) to fields and back
Descriptor decode_descriptor(const uint32_t words[16]);
void encode_descriptor(const Descriptor &desc, uint32_t words[16]);

// True when the descriptor keeps every limit of the specification
bool descriptor_valid(const Descriptor &desc, const Limits &limits);

// Table contents of both banks, as written through APB
struct Tables {
  std::array<std::array<int16_t, 1024>, 2> range_window{};
  std::array<std::array<int16_t, 256>, 2> doppler_window{};
  std::array<std::array<Cplx, 16>, 2> rx_cal{};
  std::array<std::array<Cplx, 192>, 2> va_cal{};
  std::array<std::array<uint16_t, 192>, 2> antenna{};
};

// Saturation and detector counts of one step
struct ChainCounts {
  uint64_t cal_saturation = 0;
  uint64_t range_saturation = 0;      // FFT plus cube conversion
  uint64_t doppler_saturation = 0;    // FFT plus output conversion
  uint64_t map_clamp = 0;             // map cells above 65535 before the clamp
  uint64_t intf_flagged = 0;
  uint64_t adc_saturated = 0;

  // Range saturation split by step, and detector counts by lane (RX 0 to 7, RX 8 to 15)
  uint64_t range_fft_saturation = 0;
  uint64_t cube_saturation = 0;
  std::array<uint64_t, 2> lane_flagged{};
  std::array<uint64_t, 2> lane_adc_saturated{};
};

// Conditioner: raw samples of one RX of one chirp (N values, 16-bit) to
// windowed samples (16-bit)
std::vector<Cplx> condition_channel(const std::vector<Cplx> &raw, uint32_t rx,
                                    const Descriptor &desc, const Tables &tables,
                                    ChainCounts *counts);

// Range FFT and cube conversion of conditioned samples: K 16-bit values in
// natural bin order
std::vector<Cplx> range_channel(const std::vector<Cplx> &conditioned, const Descriptor &desc,
                                ChainCounts *counts);

// Radar cube as stored in a buffer: value at [v][d][bin]; a row of a missing
// fragment is zero
struct Cube {
  uint32_t channels = 0, doppler = 0, kept = 0;
  std::vector<Cplx> data;
  Cplx &at(uint32_t v, uint32_t d, uint32_t bin) { return data[(size_t(v) * doppler + d) * kept + bin]; }
  const Cplx &at(uint32_t v, uint32_t d, uint32_t bin) const {
    return data[(size_t(v) * doppler + d) * kept + bin];
  }
};

// Doppler output value at [v][bin][k] and the log2 map at [bin * D + k]
struct DopplerOut {
  uint32_t channels = 0, doppler = 0, kept = 0;
  std::vector<Cplx> data;
  std::vector<uint16_t> map;
  const Cplx &at(uint32_t v, uint32_t bin, uint32_t k) const {
    return data[(size_t(bin) * doppler + k) * channels + v];
  }
};

DopplerOut doppler_frame(const Cube &cube, const Descriptor &desc, const Tables &tables,
                         ChainCounts *counts);

struct Detection {
  uint32_t range_bin = 0;
  uint32_t doppler_bin = 0;
  uint32_t snr = 0;
};

// CFAR over a whole map; returns every detection in CFAR order (the caller
// applies the capacity)
std::vector<Detection> cfar(const std::vector<uint16_t> &map, const Descriptor &desc);

struct Record {
  uint16_t range_bin = 0;
  uint16_t doppler_bin = 0;
  int16_t azimuth = 0;
  int16_t elevation = 0;
  uint16_t snr = 0;
  uint16_t flags = 0;
  uint32_t magnitude = 0;
};

// Angle estimation of one detection from its V channel values (Doppler
// output order v = 0 .. V-1); one or two records. The detection's saturation
// events are added to *saturation.
std::vector<Record> angle(const std::vector<Cplx> &channels, const Detection &det,
                          const Descriptor &desc, const Tables &tables,
                          uint64_t *saturation = nullptr);

// Records of a frame after the capacity rule, and the overflow count
struct ReportResult {
  std::vector<Record> records;
  uint32_t detections = 0;       // CFAR detections including those not forwarded
  uint32_t not_forwarded = 0;    // beyond capacity at CFAR
  uint32_t dropped = 0;          // records dropped at the list capacity
  uint64_t angle_saturation = 0; // events of every forwarded detection
};
ReportResult report(const DopplerOut &out, const Descriptor &desc, const Tables &tables);

// Packing of a record into 16 bytes
void pack_record(const Record &rec, uint8_t bytes[16]);

// Raw samples of a frame as read out of the aligner, value at [c][rx][n], and
// its fragment map, bit 4 c + m at good[4 c + m]
struct RawFrame {
  uint32_t chirps = 0, samples = 0;
  std::vector<Cplx> data;
  std::vector<uint8_t> good;
  void resize(uint32_t chirp_count, uint32_t sample_count) {
    chirps = chirp_count;
    samples = sample_count;
    data.assign(size_t(chirps) * 16 * samples, Cplx{});
    good.assign(size_t(chirps) * 4, 1);
  }
  Cplx &at(uint32_t c, uint32_t rx, uint32_t n) {
    return data[(size_t(c) * 16 + rx) * samples + n];
  }
  const Cplx &at(uint32_t c, uint32_t rx, uint32_t n) const {
    return data[(size_t(c) * 16 + rx) * samples + n];
  }
};

// Sample chain over every good fragment of a frame. Rows of missing fragments
// stay zero, as in the cube that the post stage sees.
Cube ingest_frame(const RawFrame &raw, const Descriptor &desc, const Tables &tables,
                  ChainCounts *counts);

}  // namespace hr
