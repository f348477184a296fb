// CFAR testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"

namespace {

#ifndef DOPPLER_LEN_MAX
#define DOPPLER_LEN_MAX 256
#endif
#ifndef MAP_CELLS_MAX
#define MAP_CELLS_MAX 65536
#endif

constexpr uint32_t kDopplerLenMax = DOPPLER_LEN_MAX;
constexpr uint32_t kMapCellsMax = MAP_CELLS_MAX;
constexpr uint32_t kKeptBinsMax = 512;
constexpr uint64_t kCycleLimit = 30'000'000;
constexpr uint64_t kFrameCycleLimit = 2'000'000;

// Timing of one frame's stimulus
struct Timing {
  double write_rate = 1.0;     // chance of a map write in a cycle
  int done_delay_max = 0;      // cycles from a group's last write to its done pulse
  double ready_rate = 1.0;     // chance that the detection sink is ready
  bool hold_done = false;      // hold every done pulse until the whole map is written
};

struct Frame {
  std::string label;
  hr::Descriptor desc;
  std::vector<uint16_t> map;
  Timing timing;
};

// Abort raised once this many detections are taken and the last one sits inside a group
struct AbortPlan {
  size_t after = 0;  // 0 runs the frame to its done pulse
  int cycles = 0;    // cycles the abort stays high
};

// Cycles of one frame, counted from the first edge after the start pulse
struct FrameCycles {
  uint64_t to_done = 0;       // to the done pulse, or from the first group done with hold_done
  uint64_t first_read = 0;    // first cycle with a map read
  uint64_t last_verdict = 0;  // last cycle that writes a verdict into the result slots
  bool complete = false;
};

// Bound on the cycles from the rise of abort to busy low, from the Abort section of the
// interface specification
constexpr int kAbortBusyCycles = 8;

class Bench {
 public:
  explicit Bench(hr_unit::Checker &checker) : checker_(checker) {
    top_.clk = 0;
    clear_inputs();
    reset_pulse();
    for (int i = 0; i < 4; ++i) tick();
  }

  ~Bench() { top_.final(); }

  void clear_inputs() {
    top_.start = 0;
    top_.abort_active = 0;
    top_.map_wr_valid = 0;
    top_.group_done_valid = 0;
    top_.det_ready = 0;
  }

  void tick() {
    top_.clk = 0;
    top_.eval();
    top_.clk = 1;
    top_.eval();
    checker_.count_cycle();
    cycle_++;
  }

  // Drop reset between clock edges, hold it for a few cycles and release it
  void reset_pulse() {
    top_.rst_n = 1;
    top_.eval();
    top_.rst_n = 0;
    clear_inputs();
    top_.eval();
    for (int i = 0; i < 3; ++i) tick();
    top_.clk = 0;
    top_.eval();
    top_.rst_n = 1;
    top_.eval();
    tick();
  }

  // Run one frame and compare its detections with the model
  FrameCycles run(const Frame &frame, size_t reset_after = 0,
                 const AbortPlan &abort = AbortPlan()) {
    FrameCycles result;
    const hr::Descriptor &desc = frame.desc;
    const uint32_t length = desc.doppler();
    const uint32_t groups = desc.groups();
    const std::vector<hr::Detection> all = hr::cfar(frame.map, desc);
    const size_t forwarded = std::min<size_t>(all.size(), desc.list_capacity);

    // Order the writes group by group, shuffled inside each group
    std::vector<uint32_t> order;
    std::vector<size_t> group_end;
    for (uint32_t g = 0; g < groups; ++g) {
      std::vector<uint32_t> cells;
      for (uint32_t b = 0; b < 16; ++b) {
        for (uint32_t k = 0; k < length; ++k) cells.push_back((16 * g + b) * length + k);
      }
      for (size_t i = cells.size(); i > 1; --i) std::swap(cells[i - 1], cells[timing_.below(i)]);
      order.insert(order.end(), cells.begin(), cells.end());
      group_end.push_back(order.size());
    }

    size_t written = 0;
    // Start the frame
    top_.cfg_log2_doppler = desc.log2_doppler;
    top_.cfg_kept_bins = desc.kept_bins;
    top_.cfg_guard_range = desc.guard_range;
    top_.cfg_train_range = desc.train_range;
    top_.cfg_rank = desc.rank;
    top_.cfg_guard_doppler = desc.guard_doppler;
    top_.cfg_train_doppler_log2 = desc.train_doppler_log2;
    top_.cfg_offset_range = desc.offset_range;
    top_.cfg_offset_doppler = desc.offset_doppler;
    top_.cfg_list_capacity = desc.list_capacity;
    top_.start = 1;
    tick();
    top_.start = 0;
    const uint64_t start_cycle = cycle_;

    uint32_t next_done = 0;
    std::deque<uint64_t> done_due;
    size_t received = 0;
    bool finished = false;
    uint64_t done_cycle = 0;
    uint64_t first_done_cycle = 0;
    bool read_seen = false;
    uint32_t last_range = 0;
    while (!finished) {
      if (cycle_ - start_cycle > kFrameCycleLimit) {
        checker_.check(false, "%s: no done pulse within %llu cycles", frame.label.c_str(),
                       static_cast<unsigned long long>(kFrameCycleLimit));
        return result;
      }
      if (reset_after != 0 && received == reset_after) {
        checker_.progress("%s: reset after %llu cycles with %zu detections taken",
                          frame.label.c_str(),
                          static_cast<unsigned long long>(cycle_ - start_cycle), received);
        reset_pulse();
        return result;
      }
      const uint32_t bin_in_group = last_range % 16;
      if (abort.after != 0 && received >= abort.after && bin_in_group >= 4 && bin_in_group < 12) {
        abort_frame(frame, abort, cycle_ - start_cycle, received, last_range);
        return result;
      }

      // Drive map writes and group completions
      top_.map_wr_valid = 0;
      top_.group_done_valid = 0;
      if (written < order.size() && timing_.chance(frame.timing.write_rate)) {
        const uint32_t address = order[written];
        top_.map_wr_valid = 1;
        top_.map_wr_address = address;
        top_.map_wr_value = frame.map[address];
        written++;
      }
      const bool release = !frame.timing.hold_done || written == order.size();
      while (release && next_done + done_due.size() < groups &&
             written >= group_end[next_done + done_due.size()]) {
        done_due.push_back(cycle_ + timing_.below(frame.timing.done_delay_max + 1));
      }
      if (!done_due.empty() && cycle_ >= done_due.front()) {
        top_.group_done_valid = 1;
        top_.group_done_group = next_done;
        if (next_done == 0) first_done_cycle = cycle_;
        done_due.pop_front();
        next_done++;
      }

      // Take detections with random backpressure
      top_.det_ready = timing_.chance(frame.timing.ready_rate) ? 1 : 0;
      top_.eval();
      if (top_.det_valid && top_.det_ready) {
        if (received < forwarded) {
          const hr::Detection &want = all[received];
          checker_.check(top_.det_range_bin == want.range_bin &&
                             top_.det_doppler_bin == want.doppler_bin && top_.det_snr == want.snr,
                         "%s: detection %zu is (%u, %u) snr %u, expected (%u, %u) snr %u",
                         frame.label.c_str(), received, top_.det_range_bin,
                         top_.det_doppler_bin, top_.det_snr, want.range_bin, want.doppler_bin,
                         want.snr);
        } else {
          checker_.check(false, "%s: detection %zu beyond the %zu expected", frame.label.c_str(),
                         received, forwarded);
        }
        received++;
        last_range = top_.det_range_bin;
      }
      if (top_.map_read && !read_seen) {
        read_seen = true;
        result.first_read = cycle_ - start_cycle;
      }
      if (top_.verdict_write) result.last_verdict = cycle_ - start_cycle;
      if (top_.done) {
        finished = true;
        done_cycle = cycle_;
      }
      tick();
    }
    top_.map_wr_valid = 0;
    top_.group_done_valid = 0;

    // Check the counts once the frame is done
    checker_.check(received == forwarded, "%s: %zu detections forwarded, expected %zu",
                   frame.label.c_str(), received, forwarded);
    checker_.check(top_.detections_total == all.size(),
                   "%s: detection count %u, expected %zu", frame.label.c_str(),
                   top_.detections_total, all.size());
    checker_.check(top_.detections_not_forwarded == all.size() - forwarded,
                   "%s: not-forwarded count %u, expected %zu", frame.label.c_str(),
                   top_.detections_not_forwarded, all.size() - forwarded);
    checker_.check(written == order.size() && next_done == groups,
                   "%s: done before the last group was written", frame.label.c_str());

    // Stay quiet after the done pulse
    top_.det_ready = 1;
    for (int i = 0; i < 8; ++i) {
      top_.eval();
      checker_.check(!top_.det_valid && !top_.done && !top_.busy,
                     "%s: activity after the done pulse", frame.label.c_str());
      tick();
    }
    top_.det_ready = 0;
    result.to_done = done_cycle - (frame.timing.hold_done ? first_done_cycle : start_cycle);
    result.complete = true;
    checker_.progress("%s: K %u D %u, %zu detections, %zu forwarded, %llu cycles",
                      frame.label.c_str(), desc.kept_bins, length, all.size(), forwarded,
                      static_cast<unsigned long long>(result.to_done));
    return result;
  }

  // Raise abort, check that nothing leaves and that busy falls within the bound
  void abort_frame(const Frame &frame, const AbortPlan &abort,
                   uint64_t at_cycle, size_t received, uint32_t last_range) {
    const uint32_t reader_group = top_.reader_group;
    const uint32_t reader_doppler = top_.reader_doppler;
    top_.map_wr_valid = 0;
    top_.group_done_valid = 0;
    // The unit registers its abort input, so the abort starts one cycle after the input rises
    top_.abort_active = 1;
    top_.det_ready = 0;
    tick();
    int busy_low = -1;
    const int watch = std::max(abort.cycles, kAbortBusyCycles + 1) + 16;
    for (int i = 0; i < watch; ++i) {
      top_.abort_active = i + 1 < abort.cycles ? 1 : 0;
      top_.det_ready = timing_.chance(0.5) ? 1 : 0;
      top_.eval();
      if (busy_low < 0 && !top_.busy) busy_low = i;
      checker_.check(!top_.det_valid, "%s: detection offered %d cycles after the abort rose",
                     frame.label.c_str(), i);
      checker_.check(!top_.done, "%s: done pulse %d cycles after the abort rose",
                     frame.label.c_str(), i);
      if (busy_low >= 0) {
        checker_.check(!top_.busy, "%s: busy high again %d cycles after the abort rose",
                       frame.label.c_str(), i);
      }
      tick();
    }
    top_.abort_active = 0;
    top_.det_ready = 0;
    checker_.check(busy_low >= 0 && busy_low <= kAbortBusyCycles,
                   "%s: busy low %d cycles after the abort rose, bound %d", frame.label.c_str(),
                   busy_low, kAbortBusyCycles);
    checker_.progress("%s: abort for %d cycles at cycle %llu, %zu detections taken, last in "
                      "group %u bin %u, map reads at group %u Doppler bin %u, busy low after %d "
                      "cycles",
                      frame.label.c_str(), abort.cycles, static_cast<unsigned long long>(at_cycle),
                      received, last_range / 16, last_range % 16, reader_group, reader_doppler,
                      busy_low);
  }

 private:
  Vtb top_;
  hr_unit::Checker &checker_;
  // Draw the write order and handshakes apart from the frames, so that a change in the design's
  // timing leaves the frames of the test unchanged
  hr_unit::Random timing_{0x5449'4d45};
  uint64_t cycle_ = 0;
};

// Descriptor with the CFAR fields set
hr::Descriptor make_desc(uint32_t kept, uint32_t log2_doppler, uint32_t guard_range,
                         uint32_t train_range, uint32_t rank, uint32_t guard_doppler,
                         uint32_t train_doppler_log2, uint32_t offset_range,
                         uint32_t offset_doppler, uint32_t capacity) {
  hr::Descriptor desc;
  desc.kept_bins = kept;
  desc.log2_doppler = log2_doppler;
  desc.guard_range = guard_range;
  desc.train_range = train_range;
  desc.rank = rank;
  desc.guard_doppler = guard_doppler;
  desc.train_doppler_log2 = train_doppler_log2;
  desc.offset_range = offset_range;
  desc.offset_doppler = offset_doppler;
  desc.list_capacity = capacity;
  return desc;
}

// Random parameters within the descriptor limits
hr::Descriptor random_desc(hr_unit::Random &random, uint32_t kept, uint32_t log2_doppler) {
  const uint32_t length = 1u << log2_doppler;
  const uint32_t train_range = 1 + random.below(16);
  const uint32_t guard_range = random.below(std::min<uint32_t>(16, 32 - train_range) + 1);
  const uint32_t rank = 1 + random.below(2 * train_range);
  uint32_t train_doppler_log2 = random.below(5);
  while ((1u << train_doppler_log2) >= length / 2) train_doppler_log2--;
  const uint32_t guard_limit = length / 2 - (1u << train_doppler_log2) - 1;
  const uint32_t guard_doppler = random.below(std::min<uint32_t>(7, guard_limit) + 1);
  const uint32_t offset_range = random.below(3) == 0 ? 0 : random.below(6000);
  const uint32_t offset_doppler = random.below(3) == 0 ? 0 : random.below(6000);
  const uint32_t capacity = random.below(4) == 0 ? 1 + random.below(20) : 4096;
  return make_desc(kept, log2_doppler, guard_range, train_range, rank, guard_doppler,
                   train_doppler_log2, offset_range, offset_doppler, capacity);
}

// Noise floor with scattered targets of random strength
std::vector<uint16_t> random_map(hr_unit::Random &random, const hr::Descriptor &desc,
                                 int style) {
  const uint32_t cells = desc.kept_bins * desc.doppler();
  std::vector<uint16_t> map(cells);
  for (uint32_t i = 0; i < cells; ++i) {
    switch (style) {
      case 0: map[i] = static_cast<uint16_t>(random.bits(16)); break;
      case 1: map[i] = static_cast<uint16_t>(20000 + random.below(2048)); break;
      case 2: map[i] = static_cast<uint16_t>(30000 + random.below(4)); break;
      default: map[i] = static_cast<uint16_t>(random.below(3) == 0 ? 65535 : random.below(65536));
    }
  }
  const uint32_t targets = cells / 64 + 1;
  for (uint32_t t = 0; t < targets; ++t) {
    const uint32_t cell = static_cast<uint32_t>(random.below(cells));
    const uint32_t raised = map[cell] + 8000 + static_cast<uint32_t>(random.below(30000));
    map[cell] = static_cast<uint16_t>(std::min<uint32_t>(65535, raised));
  }
  return map;
}

void set(std::vector<uint16_t> &map, const hr::Descriptor &desc, uint32_t r, uint32_t k,
         uint16_t value) {
  map[r * desc.doppler() + k] = value;
}

std::vector<Frame> directed_frames() {
  std::vector<Frame> frames;

  // Targets on the first and last range bins, training beyond the edges
  {
    Frame frame;
    frame.label = "range-edges";
    frame.desc = make_desc(32, 4, 2, 8, 9, 1, 1, 2048, 2048, 4096);
    frame.map.assign(32 * 16, 10000);
    set(frame.map, frame.desc, 0, 3, 30000);
    set(frame.map, frame.desc, 31, 12, 30000);
    set(frame.map, frame.desc, 1, 8, 20000);
    set(frame.map, frame.desc, 30, 0, 25000);
    set(frame.map, frame.desc, 16, 5, 40000);
    frame.timing.ready_rate = 0.5;
    frames.push_back(frame);
  }
  // The rank lands on the cells beyond the edge, which read 65,535
  {
    Frame frame;
    frame.label = "range-edge-rank";
    frame.desc = make_desc(16, 4, 0, 16, 20, 0, 0, 0, 0, 4096);
    frame.map.assign(16 * 16, 5000);
    set(frame.map, frame.desc, 0, 0, 65535);
    set(frame.map, frame.desc, 15, 15, 65535);
    set(frame.map, frame.desc, 7, 7, 60000);
    frames.push_back(frame);
  }
  // Doppler wraparound of the training window and the neighbours
  {
    Frame frame;
    frame.label = "doppler-wrap";
    frame.desc = make_desc(48, 5, 1, 4, 4, 2, 2, 1024, 1024, 4096);
    frame.map.assign(48 * 32, 12000);
    for (uint32_t r = 0; r < 48; r += 5) {
      set(frame.map, frame.desc, r, 0, static_cast<uint16_t>(26000 + 100 * r));
      set(frame.map, frame.desc, r, 31, static_cast<uint16_t>(25000 + 100 * r));
      set(frame.map, frame.desc, r + 1 < 48 ? r + 1 : r, 29, 30000);
    }
    // Raise the far end of a row so that only the wrapped average sees it
    for (uint32_t k = 26; k < 32; ++k) set(frame.map, frame.desc, 20, k, 40000);
    set(frame.map, frame.desc, 20, 1, 41000);
    frame.timing.write_rate = 0.3;
    frame.timing.done_delay_max = 40;
    frames.push_back(frame);
  }
  // Plateaus where neighbours tie with the cell
  {
    Frame frame;
    frame.label = "peak-ties";
    frame.desc = make_desc(32, 4, 1, 3, 3, 1, 1, 0, 0, 4096);
    frame.map.assign(32 * 16, 8000);
    for (uint32_t r = 10; r < 12; ++r) {
      for (uint32_t k = 4; k < 6; ++k) set(frame.map, frame.desc, r, k, 20000);
    }
    for (uint32_t k = 0; k < 16; ++k) set(frame.map, frame.desc, 20, k, 15000);
    set(frame.map, frame.desc, 25, 15, 18000);
    set(frame.map, frame.desc, 25, 0, 18000);
    set(frame.map, frame.desc, 26, 15, 17999);
    frame.timing.ready_rate = 0.3;
    frames.push_back(frame);
  }
  // Equal training values around the selected rank
  {
    Frame frame;
    frame.label = "rank-ties";
    frame.desc = make_desc(64, 4, 3, 10, 11, 0, 2, 0, 0, 4096);
    frame.map.assign(64 * 16, 9000);
    for (uint32_t r = 0; r < 64; r += 3) {
      for (uint32_t k = 0; k < 16; k += 2) set(frame.map, frame.desc, r, k, 9001);
    }
    for (uint32_t r = 5; r < 64; r += 7) set(frame.map, frame.desc, r, (r * 3) % 16, 9002);
    frames.push_back(frame);
  }
  // A flat map passes every cell, far beyond the capacity
  {
    Frame frame;
    frame.label = "capacity";
    frame.desc = make_desc(32, 5, 0, 2, 1, 0, 0, 0, 0, 100);
    frame.map.assign(32 * 32, 30000);
    frame.timing.ready_rate = 0.7;
    frames.push_back(frame);
  }
  // The whole map one value, capacity of one record
  {
    Frame frame;
    frame.label = "capacity-one";
    frame.desc = make_desc(16, 4, 16, 16, 32, 6, 0, 0, 0, 1);
    frame.map.assign(16 * 16, 65535);
    frames.push_back(frame);
  }
  // Widest windows at the largest reach
  {
    Frame frame;
    frame.label = "widest-window";
    frame.desc = make_desc(96, 6, 16, 16, 17, 7, 4, 512, 512, 4096);
    hr_unit::Random random(11);
    frame.map = random_map(random, frame.desc, 1);
    frame.timing.ready_rate = 0.8;
    frame.timing.write_rate = 0.7;
    frame.timing.done_delay_max = 300;
    frames.push_back(frame);
  }
  return frames;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  hr_unit::Checker checker("cfar", kCycleLimit);
  hr_unit::Random random(0x4346'4152);
  Bench bench(checker);

  // Directed maps
  for (const Frame &frame : directed_frames()) bench.run(frame);

  // Random maps over several shapes, three passes with new parameters
  const std::vector<std::pair<uint32_t, uint32_t>> shapes = {
      {16, 4}, {32, 5}, {48, 4}, {64, 6}, {80, 7}, {128, 6}, {16, 8}, {256, 5}, {512, 4},
      {256, 8}, {512, 7}};
  int index = 0;
  for (int pass = 0; pass < 3; ++pass) {
    for (const auto &shape : shapes) {
      const uint32_t kept = shape.first;
      const uint32_t log2_doppler = shape.second;
      if (kept > kKeptBinsMax || (1u << log2_doppler) > kDopplerLenMax ||
          kept * (1u << log2_doppler) > kMapCellsMax) {
        continue;
      }
      Frame frame;
      frame.label = "random-" + std::to_string(index);
      frame.desc = random_desc(random, kept, log2_doppler);
      frame.map = random_map(random, frame.desc, index % 4);
      frame.timing.write_rate = 0.2 + 0.8 * static_cast<double>(random.below(100)) / 100.0;
      frame.timing.done_delay_max = static_cast<int>(random.below(200));
      frame.timing.ready_rate = 0.1 + 0.9 * static_cast<double>(random.below(100)) / 100.0;
      bench.run(frame);
      index++;
    }
  }

  // Reset in the middle of a frame, then run a clean one
  {
    Frame frame;
    frame.label = "reset-mid-frame";
    frame.desc = make_desc(64, 5, 2, 8, 8, 1, 2, 0, 0, 4096);
    frame.map = random_map(random, frame.desc, 0);
    frame.timing.ready_rate = 0.5;
    checker.check(hr::cfar(frame.map, frame.desc).size() > 20,
                  "reset case has too few detections");
    bench.run(frame, 20);
    frame.label = "after-reset";
    bench.run(frame);
  }

  // Abort in the middle of a group, long and single-cycle, each followed by a clean frame
  for (const int abort_cycles : {24, 1}) {
    Frame frame;
    frame.label = "abort-" + std::to_string(abort_cycles);
    frame.desc = make_desc(64, 5, 2, 8, 8, 1, 2, 0, 0, 4096);
    frame.map = random_map(random, frame.desc, 0);
    frame.timing.ready_rate = 0.5;
    frame.timing.done_delay_max = 20;
    checker.check(hr::cfar(frame.map, frame.desc).size() > 40,
                  "abort case has too few detections");
    AbortPlan plan;
    plan.after = 30;
    plan.cycles = abort_cycles;
    bench.run(frame, 0, plan);
    frame.label = "after-abort-" + std::to_string(abort_cycles);
    frame.map = random_map(random, frame.desc, 0);
    bench.run(frame);
  }

  // Throughput with the whole map written before the start
  // The rate is taken from the first map read to the last verdict written into the result
  // slots, both cycles included, and must reach one cell per cycle.
  for (const auto &shape : std::vector<std::pair<uint32_t, uint32_t>>{
           {16, 4}, {16, 6}, {16, 8}, {64, 4}, {64, 6}, {64, 8}, {512, 4}, {512, 6}, {512, 8},
           {256, 6}, {128, 8}}) {
    const uint32_t kept = shape.first;
    const uint32_t log2_doppler = shape.second;
    if (kept > kKeptBinsMax || (1u << log2_doppler) > kDopplerLenMax ||
        kept * (1u << log2_doppler) > kMapCellsMax) {
      checker.progress("rate-%ux%u: not run, beyond the %u-cell map or %u-bin Doppler length of "
                       "this build",
                       kept, 1u << log2_doppler, kMapCellsMax, kDopplerLenMax);
      continue;
    }
    Frame frame;
    frame.label = "rate-" + std::to_string(kept) + "x" + std::to_string(1u << log2_doppler);
    const uint32_t train_doppler_log2 = std::min<uint32_t>(4, log2_doppler - 2);
    const uint32_t guard_doppler =
        std::min<uint32_t>(7, (1u << (log2_doppler - 1)) - (1u << train_doppler_log2) - 1);
    frame.desc = make_desc(kept, log2_doppler, 4, 16, 24, guard_doppler, train_doppler_log2, 1024,
                           1024, 4096);
    frame.map = random_map(random, frame.desc, 1);
    frame.timing.hold_done = true;
    const FrameCycles cycles = bench.run(frame);
    if (!checker.check(cycles.complete && cycles.last_verdict > cycles.first_read,
                       "%s: no map read or verdict seen", frame.label.c_str())) {
      continue;
    }
    const double cells = static_cast<double>(kept << log2_doppler);
    const uint64_t span = cycles.last_verdict - cycles.first_read + 1;
    const double rate = cells / static_cast<double>(span);
    checker.progress("%s: %.3f cells per cycle over %llu cycles from the first map read to the "
                     "last verdict (%.3f from the first group done to the done pulse)",
                     frame.label.c_str(), rate, static_cast<unsigned long long>(span),
                     cells / static_cast<double>(cycles.to_done));
    checker.check(rate >= 1.0, "%s: %.3f cells per cycle, below one", frame.label.c_str(), rate);
  }

  return checker.finish();
}
