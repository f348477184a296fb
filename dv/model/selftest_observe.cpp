// Self-test of the statistics, log, histogram and capture model
#include <cstdio>
#include <string>
#include <vector>

#include "hr_model_observe.h"

namespace {

int checks = 0;
int failures = 0;

void check_equal(int64_t got, int64_t expected, const std::string &what) {
  ++checks;
  if (got != expected) {
    ++failures;
    std::printf("  mismatch: %s: got %lld, expected %lld\n", what.c_str(), static_cast<long long>(got),
                static_cast<long long>(expected));
  }
}

void test_statistics() {
  std::printf("statistics block\n");

  // Chirp outcomes: complete, one fragment missing, empty
  hr::FrameCounts counts;
  std::vector<uint8_t> good = {1, 1, 1, 1, 1, 0, 1, 1, 0, 0, 0, 0};
  hr::count_chirps(good, 3, &counts);
  counts.aligner_late = {1, 0, 2, 0};
  counts.flagged = {5, 7};
  counts.adc_flagged = {1, 2};
  counts.range_fft_saturation = 3;
  counts.cube_saturation = 4;
  counts.cal_saturation = 9;
  counts.angle_saturation = 11;
  counts.map_clamp = 13;
  counts.bad_header[2] = uint64_t{1} << 33;
  counts.frame = 0x1FFFF;
  counts.tag = 0x5A01;
  const auto words = hr::statistics_block(counts);
  check_equal(words[0], 1, "complete chirps");
  check_equal(words[1], 2, "chirps with a missing fragment, empty included");
  check_equal(words[2], 1, "empty chirps");
  check_equal(words[5], 0xFFFFFFFF, "saturating count");
  check_equal(words[23], 3, "aligner late sum");
  check_equal(words[24], 7, "range saturation sum");
  check_equal(words[26], 12, "flagged sum");
  check_equal(words[27], 3, "ADC flagged sum");
  check_equal(words[34], 2, "good fragments of MMIC 0");
  check_equal(words[35], 1, "good fragments of MMIC 1");
  check_equal(words[46], 9, "calibration saturation");
  check_equal(words[49], 5, "flagged lane 0");
  check_equal(words[52], 2, "ADC flagged lane 1");
  check_equal(words[53], 0xFFFF, "frame number");
  check_equal(words[54], 0x5A01, "descriptor tag");
  check_equal(words[59], 11, "angle saturation");
  check_equal(words[60], 13, "map clamp events");
  for (uint32_t word = 61; word < 64; ++word) check_equal(words[word], 0, "reserved word " + std::to_string(word));

  // Add the angle events of a report to the frame
  hr::FrameCounts added;
  hr::ReportResult report;
  report.angle_saturation = uint64_t{1} << 32;
  hr::add_chain_counts(hr::ChainCounts{}, hr::ChainCounts{}, report, &added);
  hr::add_chain_counts(hr::ChainCounts{}, hr::ChainCounts{}, report, &added);
  check_equal(hr::statistics_block(added)[59], 0xFFFFFFFF, "angle saturation saturates");

  // Take the map clamp events from the post chain, apart from the Doppler saturation
  hr::ChainCounts post;
  post.map_clamp = 5;
  post.doppler_saturation = 2;
  hr::FrameCounts clamped;
  hr::add_chain_counts(hr::ChainCounts{}, post, hr::ReportResult{}, &clamped);
  const auto clamped_words = hr::statistics_block(clamped);
  check_equal(clamped_words[60], 5, "map clamp events of the post chain");
  check_equal(clamped_words[25], 2, "Doppler saturation without the clamp events");
}

void test_logs() {
  std::printf("logs and histograms\n");

  // Nine CRC errors wrap the eight entries once
  std::vector<hr::CrcEvent> crc;
  for (uint32_t i = 0; i < 9; ++i) crc.push_back({0x100 + i, i, 1000 + i});
  const hr::CrcLog log = hr::crc_log(crc);
  check_equal(log.pointer, 1 | 8, "CRC pointer after nine entries");
  check_equal(log.words[0], 0x108 | 8 << 16, "newest entry overwrites entry 0");
  check_equal(log.words[1], 1008, "stamp of the newest entry");
  check_equal(log.words[2], 0x101 | 1 << 16, "entry 1 keeps the second event");
  check_equal(hr::crc_log({}).pointer, 0, "empty CRC log pointer");
  crc.resize(8);
  check_equal(hr::crc_log(crc).pointer, 8, "CRC pointer wraps at the eighth entry");

  // Arrival offsets saturate at 16 bits, and the wrap flag is bit 4
  std::vector<hr::ArrivalEvent> arrival = {{70000, 3}, {12, 4}};
  const hr::ArrivalLog arrivals = hr::arrival_log(arrival);
  check_equal(arrivals.words[0], 0xFFFF | 3 << 16, "saturated offset");
  check_equal(arrivals.words[1], 12 | 4 << 16, "plain offset");
  check_equal(arrivals.pointer, 2, "arrival pointer");
  arrival.resize(17, {1, 9});
  check_equal(hr::arrival_log(arrival).pointer, 1 | 16, "arrival pointer after a wrap");

  // Bins of offset >> shift, the last one open-ended
  const auto bins = hr::skew_histogram({0, 31, 32, 95, 5000}, 5);
  check_equal(bins[0], 2, "bin 0");
  check_equal(bins[1], 1, "bin 1");
  check_equal(bins[2], 1, "bin 2");
  check_equal(bins[15], 1, "last bin");
}

void test_capture() {
  std::printf("raw capture\n");
  hr::Descriptor desc;
  desc.log2_samples = 4;
  desc.tx_count = 1;
  desc.log2_doppler = 4;
  desc.raw_first = 2;
  desc.raw_count = 2;
  hr::RawFrame raw;
  raw.resize(desc.chirps(), desc.samples());
  for (uint32_t c = 0; c < desc.chirps(); ++c) {
    for (uint32_t rx = 0; rx < 16; ++rx) {
      for (uint32_t n = 0; n < 16; ++n) raw.at(c, rx, n) = {int64_t(c * 1000 + rx * 20 + n), -1};
    }
  }
  raw.good[3 * 4 + 2] = 0;
  const std::vector<hr::Cplx> image = hr::raw_capture(raw, desc);
  check_equal(static_cast<int64_t>(image.size()), 2 * 16 * 16, "capture size");
  check_equal(image[5 * 16 + 7].re, 2000 + 5 * 20 + 7, "capture 0, RX 5, sample 7");
  check_equal(image[(16 + 9) * 16 + 3].re, 0, "missing fragment reads zero");
  check_equal(image[(16 + 12) * 16 + 3].re, 3000 + 12 * 20 + 3, "capture 1, RX 12, sample 3");
}

void test_slot_races() {
  std::printf("slot races\n");

  // Chirp 23 of MMICs 0 and 3 ends near the header of chirp 26 on MMIC 2, which skipped chirps 24 and 25
  std::vector<hr::PortFragment> fragments;
  auto add = [&](uint64_t sequence, uint32_t mmic, uint64_t header, uint64_t trailer, bool good, bool recordable) {
    hr::PortFragment fragment;
    fragment.sequence = sequence;
    fragment.mmic = mmic;
    fragment.header_stamp = header;
    fragment.trailer_stamp = trailer;
    fragment.header_good = good;
    fragment.recordable = recordable;
    fragments.push_back(fragment);
  };
  add(23, 0, 1000, 1100, true, true);
  add(23, 1, 900, 966, true, true);
  add(23, 2, 800, 866, true, true);
  add(23, 3, 1040, 1120, true, true);
  add(26, 2, 1090, 1156, true, true);
  add(26, 1, 1200, 1266, false, false);
  add(27, 3, 1185, 1250, true, true);
  const std::vector<hr::SlotRace> races = hr::slot_races(fragments, 64);
  check_equal(static_cast<int64_t>(races.size()), 2, "races");
  if (races.size() == 2) {
    check_equal(static_cast<int64_t>(races[0].mmic), 0, "first race MMIC");
    check_equal(static_cast<int64_t>(races[0].closer_sequence), 26, "closing chirp");
    check_equal(races[0].late_possible, 1, "header of chirp 26 before the trailer, so late is possible");
    check_equal(static_cast<int64_t>(races[1].mmic), 3, "second race MMIC");
    check_equal(races[1].late_possible, 1, "MMIC 3 trailer after the header");
  }

  // Past the skid window, and on the closing header's own port, the order is decided
  fragments.clear();
  add(5, 0, 100, 166, true, true);
  add(8, 1, 231, 297, true, true);
  add(8, 0, 180, 246, true, true);
  add(6, 1, 120, 186, true, true);
  check_equal(static_cast<int64_t>(hr::slot_races(fragments, 64).size()), 0, "no race past the window");
  fragments[1].header_stamp = 230;
  const std::vector<hr::SlotRace> edge = hr::slot_races(fragments, 64);
  check_equal(static_cast<int64_t>(edge.size()), 1, "race at the window edge");
  if (!edge.empty()) check_equal(edge[0].late_possible, 0, "header after the trailer, so not late");
}

}  // namespace

int main() {
  test_statistics();
  test_logs();
  test_capture();
  test_slot_races();
  if (failures) {
    std::printf("FAIL model_observe: %d of %d checks\n", failures, checks);
    return 1;
  }
  std::printf("PASS model_observe: %d checks\n", checks);
  return 0;
}
