// Statistics block, logs, histograms and capture status against the model
#include "observe_check.h"

#include <algorithm>
#include <array>

#include "hr_model_observe.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint16_t kCrcLog = 0x0200;
constexpr uint16_t kArrivalLog = 0x0300;
constexpr uint16_t kSkewHistogram = 0x0400;
constexpr uint16_t kCrcPointer = 0x0500;
constexpr uint16_t kArrivalPointer = 0x0510;
constexpr uint16_t kSkidHighWater = 0x0530;
constexpr uint32_t kSkidDepth = 64;

// A header joins its chirp when every ingress check passed and its stamp came before the chirp's cutoff
bool joins(const FragmentRecord &record, uint32_t port, const FramePlan &plan) {
  if (!record.header_seen || record.copy != 0 || header_fault(record.fault)) return false;
  const size_t bit = size_t{record.chirp} * 4 + port;
  return bit < plan.outcome.size() && plan.outcome[bit] != static_cast<uint8_t>(hr::StampOutcome::kLate);
}

int plan_of(const std::vector<std::unique_ptr<FramePlan>> &plans, uint32_t number) {
  for (size_t k = 0; k < plans.size(); ++k) {
    if (plans[k]->number == number) return static_cast<int>(k);
  }
  return -1;
}

uint32_t word_at(const uint8_t *bytes) {
  return uint32_t{bytes[0]} | uint32_t{bytes[1]} << 8 | uint32_t{bytes[2]} << 16 | uint32_t{bytes[3]} << 24;
}

}  // namespace

void check_observe(Bench &bench, const std::vector<std::unique_ptr<FramePlan>> &plans, const CaseSpec &spec,
                   hr_unit::Checker &checker) {
  checker.progress("reading the statistics blocks, logs, histograms and capture status");

  // Capture status of the last frame with a capture
  int captured = -1;
  for (size_t k = 0; k < plans.size(); ++k) {
    if (plans[k]->desc.raw_count > 0) captured = static_cast<int>(k);
  }
  const uint32_t raw_status = bench.apb_read(kRegRawStatus) & 0xFFFF;
  const uint32_t raw_want = captured >= 0 ? plans[captured]->raw_incomplete : 0;
  checker.check(raw_status == raw_want, "RAW_STATUS 0x%04x, the memory saw captures 0x%04x end early", raw_status,
                raw_want);
  if (spec.need_raw_incomplete) {
    checker.check(raw_want != 0, "no capture ended early, so the case did not fill the capture FIFO");
  }
  if (spec.need_raw_complete) checker.check(captured >= 0 && raw_want == 0, "a capture ended early at full grant");
  if (spec.need_raw_during_post && captured >= 0) {
    const uint64_t beats = bench.tracker().raw_beats_during_post(static_cast<uint32_t>(captured));
    checker.progress("frame %d: %llu raw beats issued while another frame was in post", captured,
                     static_cast<ull>(beats));
    checker.check(beats > 0, "no raw write was issued while the previous frame was in post");
  }

  // No backpressure beyond the skid FIFO, or the backpressure that the case needs
  if (spec.tready_always_high) {
    for (uint32_t port = 0; port < 4; ++port) {
      const uint64_t low = bench.tready_low_cycles(port);
      checker.check(low == 0, "port %u: tready low for %llu cycles, beyond the skid", port, static_cast<ull>(low));
    }
  }
  if (spec.need_tready_low) {
    uint64_t low = 0;
    for (uint32_t port = 0; port < 4; ++port) low += bench.tready_low_cycles(port);
    checker.progress("tready low for %llu port cycles in all", static_cast<ull>(low));
    checker.check(low > 0, "no port held tready low, so no skid FIFO filled");
  }

  std::vector<hr::FrameCounts> counts(plans.size());
  std::array<std::vector<hr::CrcEvent>, 4> crc_events;
  std::array<std::vector<hr::ArrivalEvent>, 4> arrival_events;
  std::array<std::vector<uint64_t>, 4> offsets;

  // Port outcomes of every fragment as sent, charged to the frame in its header
  for (uint32_t port = 0; port < 4; ++port) {
    std::vector<uint32_t> next(plans.size(), 0);
    for (const FragmentRecord &record : bench.mmic(port).records()) {
      const int k = plan_of(plans, record.frame_number);
      if (!checker.check(k >= 0 && record.header_seen && record.trailer_seen,
                         "port %u: fragment of frame 0x%04x chirp %u not taken whole by the port", port,
                         record.frame_number, record.chirp)) {
        continue;
      }
      hr::FrameCounts &frame = counts[k];
      // A header of no open context is charged to no frame
      if (header_fault(record.fault)) {
        if (record.fault != Fault::kBadFrame) ++frame.bad_header[port];
        continue;
      }
      if (record.copy > 0) {
        ++frame.late_duplicate[port];
        continue;
      }
      if (record.chirp > next[k]) ++frame.gaps[port];
      next[k] = record.chirp + 1;
      if (record.fault == Fault::kCrc) {
        ++frame.crc[port];
        crc_events[port].push_back({record.frame_number, record.chirp, bench.stamp(record.trailer_cycle)});
      }
      if (length_fault(record.fault)) ++frame.length[port];
    }
  }
  for (size_t k = 0; k < plans.size(); ++k) {
    for (uint32_t port = 0; port < 4; ++port) counts[k].aligner_late[port] = plans[k]->aligner_late[port];
  }

  // Arrival offsets of the headers that joined each chirp, in chirp order
  for (size_t k = 0; k < plans.size(); ++k) {
    const FramePlan &plan = *plans[k];
    std::vector<std::array<int64_t, 4>> stamps(plan.desc.chirps());
    for (auto &chirp : stamps) chirp.fill(-1);
    for (uint32_t port = 0; port < 4; ++port) {
      for (const FragmentRecord &record : bench.mmic(port).records()) {
        if (record.frame_number != plan.number || record.chirp >= stamps.size() || !joins(record, port, plan)) {
          continue;
        }
        stamps[record.chirp][port] = bench.stamp(record.header_cycle);
      }
    }
    for (uint32_t c = 0; c < plan.desc.chirps(); ++c) {
      int64_t earliest = -1;
      for (int64_t stamp : stamps[c]) {
        if (stamp >= 0 && (earliest < 0 || stamp < earliest)) earliest = stamp;
      }
      for (uint32_t port = 0; port < 4; ++port) {
        if (stamps[c][port] < 0) continue;
        const uint64_t offset = static_cast<uint64_t>(stamps[c][port] - earliest);
        arrival_events[port].push_back({offset, c});
        offsets[port].push_back(offset);
        counts[k].largest_offset[port] = std::max(counts[k].largest_offset[port], offset);
        ++counts[k].joined[port];
      }
    }

    // Chirp outcomes, chain counts and the frame
    hr::count_chirps(plan.good, plan.desc.chirps(), &counts[k]);
    hr::add_chain_counts(plan.ingest_counts, plan.post_counts, plan.report, &counts[k]);
    counts[k].frame = plan.number;
    counts[k].tag = plan.desc.tag;
  }

  // Statistics block of every frame. Word 30 is exact, and words 31 to 33 may miss errors that return after the
  // block was assembled, so they are bounded by the errors of their frame.
  const uint32_t requesters[4] = {kIdCubeWriter, kIdDoppler, kIdAngle, kIdReport};
  for (size_t k = 0; k < plans.size(); ++k) {
    const FramePlan &plan = *plans[k];
    for (uint32_t r = 0; r < 4; ++r) {
      counts[k].memory_errors[r] = bench.tracker().memory_errors(static_cast<uint32_t>(k), requesters[r]);
    }
    const std::array<uint32_t, hr::kStatisticsWords> want = hr::statistics_block(counts[k]);
    std::vector<uint8_t> bytes(4 * hr::kStatisticsWords);
    bench.memory().read(plan.desc.list_address + plan.stats_offset(), bytes.data(), bytes.size());
    uint32_t wrong = 0;
    for (uint32_t word = 0; word < hr::kStatisticsWords; ++word) {
      if (word >= 31 && word <= 33) {
        const uint32_t got = word_at(&bytes[4 * word]);
        if (!checker.check(got <= want[word], "frame %zu: statistics word %u is %u, above the %u errors of the frame",
                           k, word, got, want[word])) {
          ++wrong;
        }
        continue;
      }
      const uint32_t got = word_at(&bytes[4 * word]);
      if (!checker.check(got == want[word], "frame %zu: statistics word %u is %u (0x%08x), model %u (0x%08x)", k, word,
                         got, got, want[word], want[word])) {
        ++wrong;
      }
    }
    checker.progress("frame %zu: statistics block, %u of 64 words differ (flagged %u, ADC %u, range saturation %u)", k,
                     wrong, want[26], want[27], want[24]);
  }

  // CRC-error and arrival-time logs with their pointers, and the skew histograms
  for (uint32_t port = 0; port < 4; ++port) {
    const hr::CrcLog crc = hr::crc_log(crc_events[port]);
    for (uint32_t word = 0; word < 16; ++word) {
      const uint32_t got = bench.apb_read(static_cast<uint16_t>(kCrcLog + 0x40 * port + 4 * word));
      checker.check(got == crc.words[word], "port %u: CRC-error log word %u is 0x%08x, model 0x%08x", port, word, got,
                    crc.words[word]);
    }
    const uint32_t crc_pointer = bench.apb_read(static_cast<uint16_t>(kCrcPointer + 4 * port));
    checker.check(crc_pointer == crc.pointer, "port %u: CRC-error log pointer 0x%x, model 0x%x", port, crc_pointer,
                  crc.pointer);

    const hr::ArrivalLog arrival = hr::arrival_log(arrival_events[port]);
    for (uint32_t word = 0; word < 16; ++word) {
      const uint32_t got = bench.apb_read(static_cast<uint16_t>(kArrivalLog + 0x40 * port + 4 * word));
      checker.check(got == arrival.words[word], "port %u: arrival-time log entry %u is 0x%08x, model 0x%08x", port,
                    word, got, arrival.words[word]);
    }
    const uint32_t arrival_pointer = bench.apb_read(static_cast<uint16_t>(kArrivalPointer + 4 * port));
    checker.check(arrival_pointer == arrival.pointer, "port %u: arrival-time log pointer 0x%x, model 0x%x", port,
                  arrival_pointer, arrival.pointer);

    const std::array<uint32_t, 16> histogram = hr::skew_histogram(offsets[port], spec.skew_shift);
    uint32_t wrong = 0;
    for (uint32_t bin = 0; bin < 16; ++bin) {
      const uint32_t got = bench.apb_read(static_cast<uint16_t>(kSkewHistogram + 0x40 * port + 4 * bin));
      if (!checker.check(got == histogram[bin], "MMIC %u: skew histogram bin %u holds %u, model %u", port, bin, got,
                         histogram[bin])) {
        ++wrong;
      }
    }
    const uint64_t largest = offsets[port].empty() ? 0 : *std::max_element(offsets[port].begin(), offsets[port].end());
    checker.progress("port %u: %zu CRC-log entries, %zu arrival entries, largest offset %llu, %u histogram bins differ",
                     port, crc_events[port].size(), arrival_events[port].size(), static_cast<ull>(largest), wrong);

    // A full skid is the only value the specification fixes
    const uint32_t high_water = bench.apb_read(static_cast<uint16_t>(kSkidHighWater + 4 * port));
    const uint64_t low = bench.tready_low_cycles(port);
    checker.check(low > 0 ? high_water == kSkidDepth : high_water < kSkidDepth,
                  "port %u: skid high-water mark %u with tready low for %llu cycles", port, high_water,
                  static_cast<ull>(low));
  }

  // Logs are read-only and the shift reads back
  bench.apb_write(kCrcLog, 0, true);
  bench.apb_write(kSkewHistogram, 0, true);
  const uint32_t shift = bench.apb_read(kRegSkewShift);
  checker.check(shift == spec.skew_shift, "SKEW_SHIFT reads %u, written %u", shift, spec.skew_shift);
}

}  // namespace top_tb
