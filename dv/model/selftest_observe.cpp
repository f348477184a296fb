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

  // Bursts of 64 samples, one MMIC each at N = 16
  const std::vector<hr::RawBurst> bursts = hr::raw_bursts(image, raw.good, desc);
  check_equal(static_cast<int64_t>(bursts.size()), 8, "bursts of two captures");
  check_equal(static_cast<int64_t>(bursts[6].offset), (16 + 8) * 16 * 4, "offset of capture 1, MMIC 2");
  check_equal(bursts[6].zero, 1, "missing fragment gives a zero burst");
  check_equal(bursts[5].zero, 0, "capture 1, MMIC 1 carries samples");
  check_equal(bursts[1].lane, 0, "MMIC 1 on lane 0");
  check_equal(bursts[2].lane, 1, "MMIC 2 on lane 1");
  check_equal(static_cast<int64_t>(bursts[1].bytes.size()), 256, "burst bytes");
  const int64_t first = bursts[1].bytes[0] | bursts[1].bytes[1] << 8;
  check_equal(first, 2000 + 4 * 20, "first sample of capture 0, MMIC 1");
  check_equal(bursts[1].bytes[2] | bursts[1].bytes[3] << 8, 0xFFFF, "Q part of the first sample");
}

void test_cutoff_outcomes() {
  std::printf("cutoff outcomes\n");

  // The example of the specification: a 1000-cycle timeout, chirp 5 first seen at 4000 on port 2, chirp 8 at 4600
  // on port 3
  std::vector<hr::PortFragment> fragments;
  auto add = [&](uint64_t sequence, uint32_t mmic, uint64_t header, uint64_t trailer, bool good, bool intact) {
    hr::PortFragment fragment;
    fragment.sequence = sequence;
    fragment.mmic = mmic;
    fragment.header_stamp = header;
    fragment.trailer_stamp = trailer;
    fragment.header_good = good;
    fragment.intact = intact;
    fragment.timeout = 1000;
    fragments.push_back(fragment);
  };
  add(5, 2, 4000, 4066, true, true);
  add(5, 0, 4500, 4599, true, true);
  add(5, 3, 4530, 4600, true, true);
  add(5, 1, 4650, 4716, true, true);
  add(8, 3, 4600, 4666, true, true);
  add(9, 0, 4590, 4656, false, false);
  add(6, 0, 4100, 4166, true, false);
  std::vector<hr::FragmentOutcome> outcomes = hr::cutoff_outcomes(fragments);
  const hr::StampOutcome want[] = {hr::StampOutcome::kGood,    hr::StampOutcome::kGood,
                                   hr::StampOutcome::kMissing, hr::StampOutcome::kLate,
                                   hr::StampOutcome::kGood,    hr::StampOutcome::kNone,
                                   hr::StampOutcome::kMissing};
  for (size_t i = 0; i < fragments.size(); ++i) {
    check_equal(static_cast<int64_t>(outcomes[i].outcome), static_cast<int64_t>(want[i]),
                "fragment " + std::to_string(i) + " outcome");
  }
  check_equal(static_cast<int64_t>(outcomes[0].deadline), 5000, "deadline of chirp 5");
  check_equal(static_cast<int64_t>(outcomes[0].cutoff), 4600, "cutoff of chirp 5");

  // Without a later header the deadline alone cuts, and a later chirp's header opens an earlier chirp
  fragments.clear();
  add(12, 0, 300, 1200, true, true);
  add(12, 1, 350, 1199, true, true);
  add(13, 2, 200, 266, true, true);
  outcomes = hr::cutoff_outcomes(fragments);
  check_equal(static_cast<int64_t>(outcomes[0].cutoff), 1200, "chirp 12 opened by the header of chirp 13");
  check_equal(static_cast<int64_t>(outcomes[0].outcome), static_cast<int64_t>(hr::StampOutcome::kMissing),
              "trailer at the deadline");
  check_equal(static_cast<int64_t>(outcomes[1].outcome), static_cast<int64_t>(hr::StampOutcome::kGood),
              "trailer a cycle before the deadline");
  check_equal(static_cast<int64_t>(outcomes[0].later_header), 0, "no later header");

  // A late header decides the outcome whatever the port finds later in the payload
  fragments.clear();
  add(5, 2, 4000, 4066, true, true);
  add(8, 3, 4600, 4666, true, true);
  add(5, 1, 4650, 4716, true, false);
  add(5, 0, 4590, 4656, true, false);
  outcomes = hr::cutoff_outcomes(fragments);
  check_equal(static_cast<int64_t>(outcomes[2].outcome), static_cast<int64_t>(hr::StampOutcome::kLate),
              "late header with a CRC or length error");
  check_equal(static_cast<int64_t>(outcomes[3].outcome), static_cast<int64_t>(hr::StampOutcome::kMissing),
              "header before the cutoff with a CRC or length error");
}

}  // namespace

int main() {
  test_statistics();
  test_logs();
  test_capture();
  test_cutoff_outcomes();
  if (failures) {
    std::printf("FAIL model_observe: %d of %d checks\n", failures, checks);
    return 1;
  }
  std::printf("PASS model_observe: %d checks\n", checks);
  return 0;
}
