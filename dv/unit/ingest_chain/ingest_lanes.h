// Lane stimulus shared by the ingest tests
#pragma once

#include <cstdint>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "hr_model_arith.h"
#include "hr_unit.h"

namespace ingest {

// Take the stimulus seed from +seed=N when given, so that other seeds can be tried by hand
inline uint64_t stimulus_seed(uint64_t fallback) {
  const std::string argument = Verilated::commandArgsPlusMatch("seed=");
  if (argument.empty()) return fallback;
  return std::strtoull(argument.c_str() + 6, nullptr, 0);
}

enum Kind : int { kSample = 0, kEmpty = 1, kEndFrame = 2 };

// One channel of samples or one marker, as the aligner sends it
struct Item {
  int kind = kSample;
  int ctx = 0;
  int chirp = 0;
  int slot_pos = 0;
  int doppler_index = 0;
  int rx = 0;
  int log2n = 4;
  std::vector<hr::Cplx> samples;
};

struct Beat {
  int kind = kSample;
  int ctx = 0;
  int chirp = 0;
  int slot_pos = 0;
  int doppler_index = 0;
  int rx = 0;
  int index = 0;
  bool first = false;
  bool last = false;
  hr::Cplx dc_mean;
  hr::Cplx sample;
};

inline uint32_t pack_iq(const hr::Cplx &value) {
  return (static_cast<uint32_t>(value.im) & 0xFFFFu) << 16 | (static_cast<uint32_t>(value.re) & 0xFFFFu);
}

// Fill a channel with one of several amplitude classes
inline std::vector<hr::Cplx> make_samples(hr_unit::Random &random, int count, int style) {
  std::vector<hr::Cplx> samples(count);
  const int64_t offset_re = hr_unit::sign_extend(random.bits(12), 12);
  const int64_t offset_im = hr_unit::sign_extend(random.bits(12), 12);
  for (int n = 0; n < count; ++n) {
    hr::Cplx &x = samples[n];
    switch (style) {
      case 0:  // full scale
        x.re = hr_unit::sign_extend(random.bits(16), 16);
        x.im = hr_unit::sign_extend(random.bits(16), 16);
        break;
      case 1:  // small noise around an offset
        x.re = hr_unit::sign_extend(random.bits(9), 9) + offset_re;
        x.im = hr_unit::sign_extend(random.bits(9), 9) + offset_im;
        break;
      case 2:  // extremes
        x.re = random.chance(0.5) ? 32767 : -32768;
        x.im = random.chance(0.5) ? 32767 : -32768;
        break;
      case 3:  // constant near full scale, which grows without bound through the FFT
        x.re = 32767 - (offset_re & 0xFF);
        x.im = -32768 + (offset_im & 0xFF);
        break;
      default:  // pseudo-random walk
        x.re = (n * 7919 % 4096 - 2048) * 8 + hr_unit::sign_extend(random.bits(8), 8);
        x.im = ((n * 3571 + 1024) % 4096 - 2048) * 8 + hr_unit::sign_extend(random.bits(8), 8);
        break;
    }
  }
  return samples;
}

// Spread an item into beats with the DC mean of its samples
inline void append_beats(const Item &item, std::deque<Beat> &beats) {
  Beat beat;
  beat.kind = item.kind;
  beat.ctx = item.ctx;
  beat.chirp = item.chirp;
  beat.slot_pos = item.slot_pos;
  beat.doppler_index = item.doppler_index;
  beat.rx = item.rx;
  if (item.kind != kSample) {
    beats.push_back(beat);
    return;
  }
  hr::Cplx sum;
  for (const hr::Cplx &x : item.samples) {
    sum.re += x.re;
    sum.im += x.im;
  }
  beat.dc_mean = {hr::rnd(sum.re, item.log2n), hr::rnd(sum.im, item.log2n)};
  const int count = static_cast<int>(item.samples.size());
  for (int n = 0; n < count; ++n) {
    beat.index = n;
    beat.first = n == 0;
    beat.last = n == count - 1;
    beat.sample = item.samples[n];
    beats.push_back(beat);
  }
}

// Split one chirp over the lanes, RX 0 to 7 on lane 0, skipping the RX of MMICs without a good
// fragment and sending an empty marker when none is good
inline void chirp_items(hr_unit::Random &random, const Item &chirp, unsigned mmic_good, std::vector<Item> *lanes) {
  for (int lane = 0; lane < 2; ++lane) {
    if (mmic_good == 0) {
      Item marker = chirp;
      marker.kind = kEmpty;
      lanes[lane].push_back(marker);
      continue;
    }
    for (int rx = 8 * lane; rx < 8 * lane + 8; ++rx) {
      if (!(mmic_good >> (rx / 4) & 1)) continue;
      Item channel = chirp;
      channel.kind = kSample;
      channel.rx = rx;
      channel.samples = make_samples(random, 1 << chirp.log2n, static_cast<int>(random.below(5)));
      lanes[lane].push_back(channel);
    }
  }
}

// Offer beats with random gaps and hold each offer until it is taken
class LaneDriver {
 public:
  LaneDriver() = default;

  void push(const Item &item) { append_beats(item, beats_); }
  void set_gap(double gap) { gap_ = gap; }
  bool idle() const { return beats_.empty(); }
  size_t pending() const { return beats_.size(); }

  bool offer(hr_unit::Random &random) {
    if (!offering_ && !beats_.empty() && !random.chance(gap_)) offering_ = true;
    return offering_;
  }
  const Beat &head() const { return beats_.front(); }
  void offer_now() { offering_ = !beats_.empty(); }
  void clear() {
    beats_.clear();
    offering_ = false;
  }
  void taken() {
    beats_.pop_front();
    offering_ = false;
    ++taken_total_;
  }
  uint64_t taken_total() const { return taken_total_; }

 private:
  std::deque<Beat> beats_;
  double gap_ = 0.0;
  bool offering_ = false;
  uint64_t taken_total_ = 0;
};

// Drive the lane inputs of a testbench top that uses the common in_* port names
template <typename Top>
void drive_lanes(Top *top, LaneDriver *drivers, hr_unit::Random &random) {
  uint32_t valid = 0, kind = 0, ctx = 0, chirp = 0, slot = 0, doppler = 0, rx = 0, index = 0;
  uint32_t first = 0, last = 0;
  uint64_t dc_mean = 0, sample = 0;
  for (int lane = 0; lane < 2; ++lane) {
    if (!drivers[lane].offer(random)) continue;
    const Beat &beat = drivers[lane].head();
    valid |= 1u << lane;
    kind |= static_cast<uint32_t>(beat.kind) << (2 * lane);
    ctx |= static_cast<uint32_t>(beat.ctx) << lane;
    chirp |= static_cast<uint32_t>(beat.chirp) << (10 * lane);
    slot |= static_cast<uint32_t>(beat.slot_pos) << (4 * lane);
    doppler |= static_cast<uint32_t>(beat.doppler_index) << (8 * lane);
    rx |= static_cast<uint32_t>(beat.rx) << (4 * lane);
    index |= static_cast<uint32_t>(beat.index) << (10 * lane);
    first |= static_cast<uint32_t>(beat.first) << lane;
    last |= static_cast<uint32_t>(beat.last) << lane;
    dc_mean |= static_cast<uint64_t>(pack_iq(beat.dc_mean)) << (32 * lane);
    sample |= static_cast<uint64_t>(pack_iq(beat.sample)) << (32 * lane);
  }
  top->in_valid = valid;
  top->in_kind = kind;
  top->in_ctx = ctx;
  top->in_chirp = chirp;
  top->in_slot_pos = slot;
  top->in_doppler_index = doppler;
  top->in_rx = rx;
  top->in_index = index;
  top->in_first = first;
  top->in_last = last;
  top->in_dc_mean = dc_mean;
  top->in_sample = sample;
}

// One table access and the word a read must return
struct TableRequest {
  int table = 0;
  int bank = 0;
  bool write = false;
  int index = 0;
  uint32_t data = 0;
};

constexpr int kTableRangeWindow = 0;
constexpr int kTableRxCal = 2;

// Send table accesses one after another and check one response per access, in order
class TablePort {
 public:
  void push(const TableRequest &request, uint32_t expected) {
    queue_.push_back(request);
    expected_.push_back(expected);
  }
  bool idle() const { return queue_.empty() && waiting_.empty(); }
  uint64_t reads_checked() const { return reads_checked_; }

  // Offer the next access in the coming cycle, without a gap
  void offer_now() { offering_ = !queue_.empty(); }

  // Forget every access, as a reset does
  void clear() {
    offering_ = false;
    queue_.clear();
    expected_.clear();
    waiting_.clear();
    waiting_expected_.clear();
  }

  // Offer the next access after a random gap and hold it until it is taken
  template <typename Top>
  void drive(Top *top, hr_unit::Random &random) {
    if (!offering_ && !queue_.empty() && !random.chance(kGap)) offering_ = true;
    top->table_req_valid = offering_;
    if (!offering_) return;
    const TableRequest &request = queue_.front();
    top->table_req_id = static_cast<uint32_t>(request.table);
    top->table_req_bank = static_cast<uint32_t>(request.bank);
    top->table_req_write = request.write;
    top->table_req_index = static_cast<uint32_t>(request.index);
    top->table_req_data = request.data;
  }

  // Call between the falling and the rising edge
  template <typename Top>
  void sample(Top *top, hr_unit::Checker &checker) {
    if (top->table_rsp_valid) {
      if (checker.check(!waiting_.empty(), "table response without a request")) {
        const TableRequest &request = waiting_.front();
        const uint32_t expected = waiting_expected_.front();
        checker.check(top->table_rsp_data == expected, "table %d bank %d index %d %s returned 0x%08x, expected 0x%08x",
                      request.table, request.bank, request.index, request.write ? "write" : "read",
                      static_cast<uint32_t>(top->table_rsp_data), expected);
        if (!request.write) ++reads_checked_;
        waiting_.pop_front();
        waiting_expected_.pop_front();
      }
    }
    if (top->table_req_valid && top->table_req_ready) {
      offering_ = false;
      waiting_.push_back(queue_.front());
      waiting_expected_.push_back(expected_.front());
      queue_.pop_front();
      expected_.pop_front();
    }
  }

 private:
  std::deque<TableRequest> queue_;
  std::deque<uint32_t> expected_;
  std::deque<TableRequest> waiting_;
  std::deque<uint32_t> waiting_expected_;
  uint64_t reads_checked_ = 0;
  bool offering_ = false;
  static constexpr double kGap = 0.3;
};

// Count the cycles in which each cover event of the testbench top is high
class Coverage {
 public:
  explicit Coverage(std::vector<const char *> names) : names_(std::move(names)), counts_(names_.size(), 0) {}

  void sample(uint32_t events) {
    for (size_t bit = 0; bit < names_.size(); ++bit) counts_[bit] += events >> bit & 1;
  }

  // Every event must have been reached at least once
  void report(hr_unit::Checker &checker) const {
#ifdef HR_GATE_LEVEL
    // Internal cover events are tied low on a netlist
    checker.progress("cover events not observable on the netlist, not checked");
    return;
#endif
    for (size_t bit = 0; bit < names_.size(); ++bit) {
      checker.progress("cover %s: %llu cycles", names_[bit], static_cast<unsigned long long>(counts_[bit]));
      checker.check(counts_[bit] > 0, "cover event never reached: %s", names_[bit]);
    }
  }

 private:
  std::vector<const char *> names_;
  std::vector<uint64_t> counts_;
};

inline uint32_t field(uint64_t packed, int lane, int width) {
  return static_cast<uint32_t>((packed >> (lane * width)) & ((uint64_t{1} << width) - 1));
}

}  // namespace ingest
