// Full-size cases and target measurements
#include <algorithm>
#include <array>
#include <cctype>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <deque>
#include <fstream>
#include <string>
#include <vector>

#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

// Link beat period of 25 Msample/s at 360 MHz in sixteenths of a cycle (14.375 cycles, just above the rate)
constexpr uint32_t kLinkRateX16 = 230;

constexpr uint64_t kProbeInterval = 250'000;

constexpr uint16_t kRegMemReserved = 0x0040;
constexpr uint16_t kRegSkidHighWater = 0x0530;
constexpr uint32_t kSkidBeats = 64;

// Trigger period and timeouts of a frame whose chirps are read out at 8 N cycles each
FrameSpec readout_frame(const hr::Descriptor &desc) {
  FrameSpec frame;
  frame.desc = desc;
  frame.trigger_period = 8 * desc.samples() + 200;
  frame.desc.chirp_timeout = 4 * frame.trigger_period + 10000;
  frame.desc.frame_timeout = 8 * frame.trigger_period + 50000;
  return frame;
}

// Trigger period of a chirp at the full link rate, every fragment taking the whole period
FrameSpec full_duty_frame(const hr::Descriptor &desc) {
  FrameSpec frame;
  frame.desc = desc;
  const uint32_t beats = desc.samples() + 2;
  frame.trigger_period = (beats * kLinkRateX16 + 15) / 16 + 16;
  frame.desc.chirp_timeout = 2 * frame.trigger_period + 4000;
  frame.desc.frame_timeout = 4 * frame.trigger_period + 40000;
  frame.start_after_previous = frame.trigger_period - frame.first_trigger;
  return frame;
}

MemoryConfig grant_memory(double grant) {
  MemoryConfig memory;
  memory.read_latency = 144;
  memory.write_latency = 144;
  memory.w_grant = grant;
  memory.r_grant = grant;
  memory.reorder = true;
  return memory;
}

// Antenna layouts, the same as in scenes_full.py: column and row of slot p, RX rx

// Twelve slots over 126 columns and 16 rows, with channel 1 moved onto channel 0's grid point
uint16_t wide_entry(uint32_t p, uint32_t rx) {
  if (p == 0 && rx == 1) return wide_entry(0, 0);
  const uint32_t column = rx + 10 * p;
  const uint32_t row = (p + 4 * (rx / 8)) % 16;
  return static_cast<uint16_t>(0x8000 | column << 4 | row);
}

// One row per RX and one column per slot
uint16_t rows_entry(uint32_t p, uint32_t rx) { return static_cast<uint16_t>(0x8000 | p << 4 | rx); }

void set_antenna(hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc, uint16_t (*entry)(uint32_t, uint32_t)) {
  for (uint32_t v = 0; v < desc.channels(); ++v) tables.antenna[bank][v] = entry(v / 16, v % 16);
}

void set_flat_windows(hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc) {
  for (uint32_t n = 0; n < desc.samples(); ++n) tables.range_window[bank][n] = 32767;
  for (uint32_t d = 0; d < desc.doppler(); ++d) tables.doppler_window[bank][d] = 32767;
}

// ---------------------------------------------------------------------------
// Probes

// Run time, Doppler pass timing and the scene conditions of a case
class RunProbe : public Probe {
 public:
  RunProbe(uint64_t cube_a, uint64_t cube_b) : cube_base_{cube_a, cube_b} {}

  uint32_t min_groups_detected = 0;   // detections in at least this many range groups
  uint32_t first_group_detected = 0;  // no detection below this group
  uint32_t min_records = 0;

  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    plans_ = plans;
    for (size_t k = 0; k < plans.size(); ++k) {
      const FramePlan &plan = *plans[k];
      std::vector<uint32_t> per_group(plan.desc.groups(), 0);
      for (const hr::Detection &det : plan.forwarded) ++per_group[det.range_bin / 16];
      uint32_t groups = 0;
      uint32_t low = 0;
      for (uint32_t g = 0; g < per_group.size(); ++g) {
        groups += per_group[g] > 0 ? 1 : 0;
        if (g < first_group_detected) low += per_group[g];
      }
      checker.progress("frame %zu: forwarded detections in %u of %zu range groups, %zu records", k, groups,
                       per_group.size(), plan.report.records.size());
      checker.check(groups >= min_groups_detected, "frame %zu: detections in %u range groups, need %u", k, groups,
                    min_groups_detected);
      checker.check(low == 0, "frame %zu: %u detections below range group %u", k, low, first_group_detected);
      checker.check(plan.report.records.size() >= min_records, "frame %zu: %zu records, need %u", k,
                    plan.report.records.size(), min_records);
    }
    return checker.errors() == 0;
  }

  void attach(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    checker_ = &checker;
    start_cycle_ = bench.cycle();
    start_time_ = std::chrono::steady_clock::now();
  }

  void cycle(Bench &bench, uint64_t cycle) override {
    const Vtb &top = bench.top();
    if (top.m_axi_arvalid && top.m_axi_arready && top.m_axi_arid == kIdDoppler) doppler_read(top.m_axi_araddr, cycle);
    if (cycle >= next_report_) {
      next_report_ = cycle + kProbeInterval;
      report(bench, cycle);
    }
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    close_pass(bench.cycle());
    const double seconds = elapsed();
    const uint64_t cycles = bench.cycle() - start_cycle_;
    checker.progress("run time %.1f s for %llu cycles, %.0f cycles per second", seconds, static_cast<ull>(cycles),
                     seconds > 0 ? cycles / seconds : 0.0);
  }

 protected:
  virtual void report(Bench &bench, uint64_t cycle) {
    (void)bench;
    const double seconds = elapsed();
    checker_->progress("probe: cycle %llu, %.0f cycles per second", static_cast<ull>(cycle),
                       seconds > 0 ? (cycle - start_cycle_) / seconds : 0.0);
  }

  double elapsed() const {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - start_time_).count();
  }

  hr_unit::Checker *checker_ = nullptr;
  std::vector<const FramePlan *> plans_;
  uint64_t start_cycle_ = 0;

 private:
  // A Doppler pass starts at the first read of group 0 and ends with the next pass or the run
  void doppler_read(uint64_t address, uint64_t cycle) {
    if (pass_ >= plans_.size()) return;
    int buffer = -1;
    for (int b = 0; b < 2; ++b) {
      if (address >= cube_base_[b] && address < cube_base_[b] + plans_[pass_]->buffer_bytes()) buffer = b;
    }
    if (buffer < 0) return;
    const uint64_t group = (address - cube_base_[buffer]) / plans_[pass_]->slot_bytes();
    if (group == 0 && (!in_pass_ || pass_group_ > 0)) {
      if (in_pass_) close_pass(cycle);
      in_pass_ = true;
      pass_start_ = cycle;
      pass_group_ = 0;
    }
    pass_group_ = std::max<uint64_t>(pass_group_, group);
    last_read_ = cycle;
  }

  void close_pass(uint64_t cycle) {
    (void)cycle;
    if (!in_pass_ || pass_ >= plans_.size()) return;
    const hr::Descriptor &desc = plans_[pass_]->desc;
    const uint64_t groups = pass_group_ + 1;
    const double per_group = double(last_read_ - pass_start_) / std::max<uint64_t>(groups - 1, 1);
    const double compute = 8.0 * desc.channels() * desc.doppler();
    checker_->progress(
        "Doppler pass of frame %u: reads of %llu groups over %llu cycles, %.0f cycles per group against %.0f "
        "compute cycles (%.1f %% of compute rate), V=%u D=%u",
        pass_, static_cast<ull>(groups), static_cast<ull>(last_read_ - pass_start_), per_group, compute,
        per_group > 0 ? 100.0 * compute / per_group : 0.0, desc.channels(), desc.doppler());
    in_pass_ = false;
    ++pass_;
  }

  uint64_t cube_base_[2];
  std::chrono::steady_clock::time_point start_time_;
  uint64_t next_report_ = 0;
  uint32_t pass_ = 0;
  bool in_pass_ = false;
  uint64_t pass_start_ = 0;
  uint64_t pass_group_ = 0;
  uint64_t last_read_ = 0;
};

// Set the ingest write slots through MEM_RESERVED before the first frame starts
class ReservedSlotsProbe : public RunProbe {
 public:
  ReservedSlotsProbe(uint64_t cube_a, uint64_t cube_b, uint32_t slots) : RunProbe(cube_a, cube_b), slots_(slots) {}

  void attach(Bench &bench, hr_unit::Checker &checker) override {
    RunProbe::attach(bench, checker);
    bench.apb_write(kRegMemReserved, slots_);
    const uint32_t got = bench.apb_read(kRegMemReserved);
    checker.check(got == slots_, "MEM_RESERVED reads %u after writing %u", got, slots_);
    checker.progress("MEM_RESERVED %u, leaving %u of the 32 write slots to the post class", slots_, 32 - slots_);
  }

 private:
  uint32_t slots_;
};

// Sustained ingest: tready of every port and the share of W beats per requester while the measured frame
// arrives
class SustainedProbe : public RunProbe {
 public:
  SustainedProbe(uint64_t cube_a, uint64_t cube_b) : RunProbe(cube_a, cube_b) {}

  void attach(Bench &bench, hr_unit::Checker &checker) override {
    RunProbe::attach(bench, checker);
    for (const FramePlan *plan : plans_) trailers_total_ += 4 * plan->desc.chirps();
    trailers_before_window_ = trailers_total_ - 4 * plans_.back()->desc.chirps();
    read_high_water(bench, checker);
  }

  void cycle(Bench &bench, uint64_t cycle) override {
    RunProbe::cycle(bench, cycle);
    const Vtb &top = bench.top();

    // Ports
    const bool ready[4] = {bool(top.s0_axis_tready), bool(top.s1_axis_tready), bool(top.s2_axis_tready),
                           bool(top.s3_axis_tready)};
    const bool last[4] = {top.s0_axis_tvalid && top.s0_axis_tlast, top.s1_axis_tvalid && top.s1_axis_tlast,
                          top.s2_axis_tvalid && top.s2_axis_tlast, top.s3_axis_tvalid && top.s3_axis_tlast};
    for (int port = 0; port < 4; ++port) {
      if (!ready[port]) {
        if (low_cycles_[port]++ == 0) {
          checker_->progress("port %d: tready low at cycle %llu", port, static_cast<ull>(cycle));
        }
      }
      if (ready[port] && last[port]) ++trailers_;
    }
    if (top.frame_start) ++frame_starts_;
    const bool in_window = frame_starts_ == plans_.size() && trailers_ >= trailers_before_window_ &&
                           trailers_ < trailers_total_;
    if (in_window && window_start_ == 0) {
      window_start_ = cycle;
      checker_->progress("measured frame: ingest window opens at cycle %llu", static_cast<ull>(cycle));
    }
    if (!in_window && window_start_ != 0 && window_end_ == 0) {
      window_end_ = cycle;
      checker_->progress("measured frame: ingest window closes at cycle %llu", static_cast<ull>(cycle));
    }

    // Attribute W beats to the AW order
    if (top.m_axi_awvalid && top.m_axi_awready) {
      bursts_.push_back({top.m_axi_awid, static_cast<uint32_t>(top.m_axi_awlen) + 1u});
      while (leading_ > 0 && !bursts_.empty()) {
        --leading_;
        take_beat(in_window);
      }
    }
    if (top.m_axi_wvalid && top.m_axi_wready) {
      if (bursts_.empty()) {
        ++leading_;
      } else {
        take_beat(in_window);
      }
    }
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    RunProbe::finish(bench, checker);
    report(bench, bench.cycle());
    read_high_water(bench, checker);

    // Ingest never saw backpressure, and the previous frame's post ran through the window
    for (int port = 0; port < 4; ++port) {
      checker.check(low_cycles_[port] == 0, "port %d: tready low for %llu cycles", port,
                    static_cast<ull>(low_cycles_[port]));
    }
    const uint32_t previous = static_cast<uint32_t>(plans_.size() - 2);
    const uint64_t post_end = bench.tracker().header_cycle(previous);
    checker.check(window_start_ != 0 && window_end_ != 0, "the ingest window of the measured frame was not seen");
    checker.progress("previous frame's header answered at cycle %llu, the window is cycles %llu to %llu (%.1f %% "
                     "covered by its post stage)",
                     static_cast<ull>(post_end), static_cast<ull>(window_start_), static_cast<ull>(window_end_),
                     window_end_ > window_start_
                         ? 100.0 * double(std::min(post_end, window_end_) - std::min(post_end, window_start_)) /
                               double(window_end_ - window_start_)
                         : 0.0);
    checker.check(post_end >= window_end_, "the previous frame's post stage ended at cycle %llu, before the window "
                                           "ended at cycle %llu",
                  static_cast<ull>(post_end), static_cast<ull>(window_end_));
  }

 private:
  struct Pending {
    uint32_t id;
    uint32_t beats;
  };

  // Worst skid occupancy from SKID_HIGH_WATER, which a build without the register refuses
  void read_high_water(Bench &bench, hr_unit::Checker &checker) {
    uint32_t worst = 0;
    for (uint16_t port = 0; port < 4; ++port) {
      bool refused = false;
      const uint32_t value = bench.apb_read_response(kRegSkidHighWater + 4 * port, &refused) & 0x7F;
      if (refused) {
        checker.progress("skid occupancy: not available, SKID_HIGH_WATER of port %u answers with PSLVERR in this "
                         "build, so only a full skid (tready low) is seen",
                         port);
        return;
      }
      worst = std::max(worst, value);
      checker.check(value <= kSkidBeats, "port %u: SKID_HIGH_WATER reads %u, above the %u-beat skid", port, value,
                    kSkidBeats);
      checker.check(value < kSkidBeats || low_cycles_[port] > 0,
                    "port %u: SKID_HIGH_WATER reads %u while tready never went low", port, value);
    }
    checker.progress("skid occupancy: worst SKID_HIGH_WATER over the four ports %u of %u beats", worst, kSkidBeats);
  }

  void take_beat(bool in_window) {
    Pending &front = bursts_.front();
    const uint32_t id = front.id & 7;
    ++beats_[id];
    if (in_window) ++window_beats_[id];
    if (--front.beats == 0) bursts_.pop_front();
  }

  void report(Bench &bench, uint64_t cycle) override {
    RunProbe::report(bench, cycle);
    uint64_t total = 0;
    uint64_t window = 0;
    for (int id = 0; id < 8; ++id) {
      total += beats_[id];
      window += window_beats_[id];
    }
    const uint64_t span = (window_end_ ? window_end_ : cycle) - window_start_;
    checker_->progress(
        "sustained: tready low cycles %llu %llu %llu %llu; window W beats %llu (cube writer %.1f %%, Doppler "
        "%.1f %%, report %.1f %%, %.3f beats per cycle over %llu cycles); run W beats %llu, cube writer %.1f %%",
        static_cast<ull>(low_cycles_[0]), static_cast<ull>(low_cycles_[1]), static_cast<ull>(low_cycles_[2]),
        static_cast<ull>(low_cycles_[3]), static_cast<ull>(window), window ? 100.0 * window_beats_[0] / window : 0.0,
        window ? 100.0 * window_beats_[kIdDoppler] / window : 0.0,
        window ? 100.0 * window_beats_[kIdReport] / window : 0.0,
        window_start_ && span ? double(window) / span : 0.0, static_cast<ull>(window_start_ ? span : 0),
        static_cast<ull>(total), total ? 100.0 * beats_[0] / total : 0.0);
  }

  std::array<uint64_t, 4> low_cycles_{};
  std::array<uint64_t, 8> beats_{};
  std::array<uint64_t, 8> window_beats_{};
  std::deque<Pending> bursts_;
  uint64_t leading_ = 0;
  uint64_t trailers_ = 0;
  uint64_t trailers_total_ = 0;
  uint64_t trailers_before_window_ = 0;
  size_t frame_starts_ = 0;
  uint64_t window_start_ = 0;
  uint64_t window_end_ = 0;
};

// Detections beside the strong targets and the map clamp count of every frame, design against model. The
// strong targets are the model's detections of frame 0 at 30 dB or more.
class StrongProbe : public RunProbe {
 public:
  StrongProbe(uint64_t cube_a, uint64_t cube_b) : RunProbe(cube_a, cube_b) {}

  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    if (!RunProbe::planned(plans, checker)) return false;
    if (!checker.check(plans.size() == 2, "%zu frames, the case needs two", plans.size())) return false;

    // Take the strong cells from the frame with the wide map
    for (const hr::Detection &det : plans[0]->forwarded) {
      if (det.snr >= kStrongSnr) strong_.push_back({det.range_bin, det.doppler_bin});
    }
    for (size_t k = 0; k < plans.size(); ++k) {
      const FramePlan &plan = *plans[k];
      std::vector<Cell> cells;
      for (const hr::Detection &det : plan.forwarded) cells.push_back({det.range_bin, det.doppler_bin});
      model_beside_.push_back(beside(cells, plan.desc.doppler()));
      checker.progress("frame %zu: MAP_SHIFT %u, model gives %llu map clamp events, %zu detections, %zu of them "
                       "beside the %zu strong targets",
                       k, plan.desc.map_shift, static_cast<ull>(plan.post_counts.map_clamp), plan.forwarded.size(),
                       model_beside_.back().size(), strong_.size());
    }

    // Refuse a scene or descriptor that does not show what the case is for
    checker.check(strong_.size() == plans[0]->scene.targets(), "frame 0: %zu strong detections for %u targets",
                  strong_.size(), plans[0]->scene.targets());
    checker.check(plans[0]->post_counts.map_clamp == 0, "frame 0: the model clamps %llu map cells at MAP_SHIFT %u",
                  static_cast<ull>(plans[0]->post_counts.map_clamp), plans[0]->desc.map_shift);
    checker.check(model_beside_[0].empty(), "frame 0: the model has %zu detections beside a strong target",
                  model_beside_[0].size());
    checker.check(plans[1]->post_counts.map_clamp > 0, "frame 1: no map cell clamps at MAP_SHIFT %u",
                  plans[1]->desc.map_shift);
    return checker.errors() == 0;
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    RunProbe::finish(bench, checker);
    for (size_t k = 0; k < plans_.size(); ++k) {
      const FramePlan &plan = *plans_[k];

      // Read the header, the records and statistics word 60
      std::vector<uint8_t> bytes(plan.list_bytes());
      bench.memory().read(plan.desc.list_address, bytes.data(), bytes.size());
      const uint32_t header_clamps = word(bytes, 11);
      const uint32_t stats_clamps = word(bytes, plan.stats_offset() / 4 + 60);
      const uint32_t records = std::min(word(bytes, 3), plan.desc.list_capacity);
      std::vector<Cell> cells;
      for (uint32_t i = 0; i < records; ++i) {
        const uint8_t *record = &bytes[64 + 16 * i];
        if (record[10] & 1) continue;
        cells.push_back({uint32_t(record[0] | record[1] << 8), uint32_t(record[2] | record[3] << 8)});
      }

      // Check the clamp count and every detection beside a strong target
      const uint64_t clamps = plan.post_counts.map_clamp;
      checker.check(header_clamps == clamps, "frame %zu: header word 11 is %u map clamp events, model %llu", k,
                    header_clamps, static_cast<ull>(clamps));
      checker.check(stats_clamps == clamps, "frame %zu: statistics word 60 is %u map clamp events, model %llu", k,
                    stats_clamps, static_cast<ull>(clamps));
      const std::vector<Cell> found = beside(cells, plan.desc.doppler());
      uint32_t extra = 0;
      for (const Cell &cell : found) {
        if (std::find(model_beside_[k].begin(), model_beside_[k].end(), cell) != model_beside_[k].end()) continue;
        ++extra;
        checker.check(false, "frame %zu: detection at range %u, Doppler %u beside a strong target, not in the model",
                      k, cell.range, cell.doppler);
      }
      checker.progress("frame %zu: design reports %u map clamp events (header) and %u (statistics), %zu detections "
                       "beside strong targets, %u of them not in the model",
                       k, header_clamps, stats_clamps, found.size(), extra);
    }
  }

 private:
  struct Cell {
    uint32_t range;
    uint32_t doppler;
    bool operator==(const Cell &other) const { return range == other.range && doppler == other.doppler; }
  };

  // Q8.8 dB
  static constexpr uint32_t kStrongSnr = 30 * 256;

  static uint32_t word(const std::vector<uint8_t> &bytes, size_t index) {
    return bytes[4 * index] | bytes[4 * index + 1] << 8 | bytes[4 * index + 2] << 16 |
           uint32_t(bytes[4 * index + 3]) << 24;
  }

  // Cells within two bins of a strong cell in range and in Doppler, the strong cells themselves excluded
  std::vector<Cell> beside(const std::vector<Cell> &cells, uint32_t doppler) const {
    std::vector<Cell> found;
    for (const Cell &cell : cells) {
      if (std::find(strong_.begin(), strong_.end(), cell) != strong_.end()) continue;
      for (const Cell &target : strong_) {
        const uint32_t range_apart = cell.range > target.range ? cell.range - target.range : target.range - cell.range;
        const uint32_t wrapped = (cell.doppler - target.doppler) % doppler;
        const uint32_t doppler_apart = std::min(wrapped, doppler - wrapped);
        if (range_apart <= 2 && doppler_apart <= 2) {
          found.push_back(cell);
          break;
        }
      }
    }
    return found;
  }

  std::vector<Cell> strong_;
  std::vector<std::vector<Cell>> model_beside_;
};

// Model results of a scene for the accuracy and detection scripts, without a simulation
class ModelDump : public Probe {
 public:
  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    for (const FramePlan *plan : plans) write(*plan, checker);
    return false;
  }

  // Tables as the case wrote them
  hr::Tables tables;

 private:
  static void put32(std::ofstream &out, uint32_t value) { out.write(reinterpret_cast<const char *>(&value), 4); }
  static void put16(std::ofstream &out, int64_t value) {
    const uint16_t half = static_cast<uint16_t>(value);
    out.write(reinterpret_cast<const char *>(&half), 2);
  }

  void write(const FramePlan &plan, hr_unit::Checker &checker) {
    const hr::Descriptor &desc = plan.desc;
    std::string path = plan.scene_path;
    path.replace(path.size() - 4, 4, ".model");
    std::ofstream out(path, std::ios::binary);
    if (!checker.check(bool(out), "cannot write %s", path.c_str())) return;
    const uint32_t bank = plan.bank;

    // Header: sizes, counts and the descriptor words
    uint32_t words[16];
    hr::encode_descriptor(desc, words);
    put32(out, 0x4C444D48);
    put32(out, 1);
    put32(out, desc.log2_samples);
    put32(out, desc.tx_count);
    put32(out, desc.log2_doppler);
    put32(out, desc.kept_bins);
    put32(out, desc.log2_azimuth);
    put32(out, static_cast<uint32_t>(plan.forwarded.size()));
    put32(out, static_cast<uint32_t>(plan.report.records.size()));
    put32(out, plan.report.detections);
    put32(out, static_cast<uint32_t>(plan.ingest_counts.cal_saturation + plan.ingest_counts.range_saturation));
    put32(out, static_cast<uint32_t>(plan.post_counts.doppler_saturation));
    put32(out, static_cast<uint32_t>(plan.report.angle_saturation));
    put32(out, static_cast<uint32_t>(plan.post_counts.map_clamp));
    for (int i = 14; i < 16; ++i) put32(out, 0);
    for (uint32_t word : words) put32(out, word);

    // Tables of the bank
    for (uint32_t n = 0; n < desc.samples(); ++n) put16(out, tables.range_window[bank][n]);
    for (uint32_t d = 0; d < desc.doppler(); ++d) put16(out, tables.doppler_window[bank][d]);
    for (uint32_t rx = 0; rx < 16; ++rx) {
      put16(out, tables.rx_cal[bank][rx].re);
      put16(out, tables.rx_cal[bank][rx].im);
    }
    for (uint32_t v = 0; v < desc.channels(); ++v) {
      put16(out, tables.va_cal[bank][v].re);
      put16(out, tables.va_cal[bank][v].im);
    }
    for (uint32_t v = 0; v < desc.channels(); ++v) put16(out, tables.antenna[bank][v]);

    // Doppler output [r][k][v], the map [r][k], forwarded detections, records and the cube [v][d][r]
    for (uint32_t r = 0; r < desc.kept_bins; ++r) {
      for (uint32_t k = 0; k < desc.doppler(); ++k) {
        for (uint32_t v = 0; v < desc.channels(); ++v) {
          const hr::Cplx &value = plan.doppler.at(v, r, k);
          put16(out, value.re);
          put16(out, value.im);
        }
      }
    }
    for (uint16_t cell : plan.doppler.map) put16(out, cell);
    for (const hr::Detection &det : plan.forwarded) {
      put16(out, det.range_bin);
      put16(out, det.doppler_bin);
      put16(out, det.snr);
      put16(out, 0);
    }
    for (const hr::Record &record : plan.report.records) {
      uint8_t bytes[16];
      hr::pack_record(record, bytes);
      out.write(reinterpret_cast<const char *>(bytes), 16);
    }
    for (const hr::Cplx &value : plan.cube.data) {
      put16(out, value.re);
      put16(out, value.im);
    }
    checker.check(bool(out), "write of %s failed", path.c_str());
    checker.progress("model results written to %s", path.c_str());
  }
};

// ---------------------------------------------------------------------------
// Full-size operation

// Twelve TX, a 128-point azimuth grid, a 16-row table with two channels on one point, a target in every group
CaseSpec full_array(bool full) {
  CaseSpec spec;
  spec.name = full ? "full-array" : "full-array-short";
  spec.seed = full ? 201 : 211;
  hr::Descriptor desc = full ? make_descriptor(kFullFamily, 9, 512, tx_slots(12), 6, 7, 0)
                              : make_descriptor(kFullFamily, 6, 64, tx_slots(12), 4, 7, 0);
  desc.list_capacity = full ? 1024 : 256;
  FrameSpec frame = readout_frame(desc);
  spec.frames = {frame};
  spec.cycle_limit = full ? 9'000'000 : 600'000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 30, 60, 90};
  spec.tables = [](hr::Tables &tables, uint32_t bank, const hr::Descriptor &d) {
    set_antenna(tables, bank, d, wide_entry);
  };
  auto probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  probe->min_groups_detected = desc.groups();
  spec.probe = probe;
  return spec;
}

// 1,024-sample chirps with 512 kept bins
CaseSpec full_range() {
  CaseSpec spec;
  spec.name = "full-range";
  spec.seed = 202;
  hr::Descriptor desc = make_descriptor(kFullFamily, 10, 512, tx_slots(1), 4, 4, 0);
  spec.frames = {readout_frame(desc)};
  spec.cycle_limit = 800'000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 20, 40, 60};
  auto probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  probe->min_groups_detected = 8;
  spec.probe = probe;
  return spec;
}

// 256 Doppler bins
CaseSpec full_doppler() {
  CaseSpec spec;
  spec.name = "full-doppler";
  spec.seed = 203;
  hr::Descriptor desc = make_descriptor(kFullFamily, 6, 64, tx_slots(2), 8, 5, 0);
  spec.frames = {readout_frame(desc)};
  spec.cycle_limit = 1'200'000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 20, 40, 60};
  spec.probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  return spec;
}

// A list filled to its 4,096 records by two-peak detections on a lattice of cells
CaseSpec full_list() {
  CaseSpec spec;
  spec.name = "full-list";
  spec.seed = 204;
  hr::Descriptor desc = make_descriptor(kFullFamily, 7, 128, tx_slots(1), 7, 4, 0);
  desc.list_capacity = 4096;
  desc.doppler_shift = 3;
  desc.offset_doppler = 0;
  desc.second_threshold = 64;
  spec.frames = {readout_frame(desc)};
  spec.cycle_limit = 1'500'000;
  spec.skew = {0, 20, 40, 60};
  spec.need_dropped = true;
  spec.need_second_peaks = true;
  spec.min_detections = 2049;
  spec.tables = set_flat_windows;
  auto probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  probe->min_records = 4096;
  spec.probe = probe;
  return spec;
}

// Two-peak detections on every even cell of the last range group, read at a 5 % AR ready, with the first
// record burst answered late while the post class has one write slot
CaseSpec post_stall() {
  CaseSpec spec;
  spec.name = "post-stall";
  spec.seed = 217;
  hr::Descriptor desc = make_descriptor(kFullFamily, 6, 32, tx_slots(1), 6, 4, 0);
  desc.list_capacity = 1024;
  desc.offset_doppler = 0;

  // Start the records two beats before a 4 KB boundary, so that the first record burst is two beats long
  desc.list_address += 124 * 32;
  spec.frames = {readout_frame(desc)};
  spec.cycle_limit = 1'000'000;
  spec.memory.ar_ready = 0.05;

  // Hold the single post write slot with the first record burst, so that the next two fill the port's
  // report buffer and the report writer's own buffer fills behind them. The targets sit in the last range
  // group, so the records start after the Doppler pass has written its last output and the held slot blocks
  // no Doppler write.
  const uint64_t first_records = desc.list_address + 2 * 32;
  spec.policy = [first_records](uint32_t id, uint64_t address) {
    WritePolicy policy;
    if (id == kIdReport && address == first_records) policy.extra_latency = 24000;
    return policy;
  };
  spec.need_second_peaks = true;
  spec.min_detections = 200;
  spec.tables = set_flat_windows;
  auto probe = std::make_shared<ReservedSlotsProbe>(spec.cube_a, spec.cube_b, 31);
  probe->min_records = 400;
  spec.probe = probe;
  return spec;
}

// Frames back to back at full duty, 1,024 chirps of 256 samples at D = 256 in the long form
CaseSpec full_steady(bool full) {
  CaseSpec spec;
  spec.name = full ? "full-steady" : "full-steady-short";
  spec.seed = full ? 205 : 215;
  const uint32_t frames = full ? 4 : 3;
  for (uint32_t k = 0; k < frames; ++k) {
    hr::Descriptor desc = full ? make_descriptor(kFullFamily, 8, 256, tx_slots(4), 8, 5, k)
                                : make_descriptor(kFullFamily, 6, 64, tx_slots(1), 8, 4, k);
    spec.frames.push_back(full_duty_frame(desc));
  }
  spec.link.beat_interval_x16 = kLinkRateX16;
  spec.cycle_limit = full ? 24'000'000 : 1'200'000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 30, 60, 90};
  spec.probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  return spec;
}

// ---------------------------------------------------------------------------
// Targets

// Sustained ingest: the measured frame of 64 chirps of 512 samples at K = 512 arrives at full duty while the
// previous frame's post stage runs, at a 25 % grant and 144-cycle latency
CaseSpec sustained(bool full) {
  CaseSpec spec;
  spec.name = full ? "sustained" : "sustained-short";
  spec.seed = full ? 206 : 216;
  const uint32_t tx_count = full ? 4 : 1;
  for (uint32_t k = 0; k < 2; ++k) {
    hr::Descriptor desc = make_descriptor(kFullFamily, 9, 512, tx_slots(tx_count), 4, 4, k);
    spec.frames.push_back(full_duty_frame(desc));
  }
  spec.link.beat_interval_x16 = kLinkRateX16;
  spec.cycle_limit = full ? 3'000'000 : 1'000'000;
  spec.memory = grant_memory(0.25);
  spec.skew = {0, 30, 60, 90};
  spec.probe = std::make_shared<SustainedProbe>(spec.cube_a, spec.cube_b);
  return spec;
}

// Frame latency with a 16-row antenna table and 512 detections in the last three range groups. Flat windows
// keep each lattice target in one cell, and CA training right beside the cell lets the lattice be dense.
CaseSpec latency_rows() {
  CaseSpec spec;
  spec.name = "latency-rows";
  spec.seed = 207;
  spec.cycle_limit = 4'000'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kFullFamily, 9, 256, tx_slots(4), 6, 5, 0);
  frame.desc.list_capacity = 512;
  frame.desc.guard_doppler = 0;
  frame.desc.train_doppler_log2 = 0;
  frame.desc.chirp_timeout = 20000;
  frame.desc.frame_timeout = 200000;
  frame.trigger_period = 4600;
  spec.frames = {frame};
  spec.memory.read_latency = 144;
  spec.memory.write_latency = 144;
  spec.memory.w_grant = 0.5;
  spec.memory.r_grant = 0.5;
  spec.memory.reorder = true;
  spec.skew = {0, 30, 60, 90};
  spec.min_detections = 512;
  spec.latency_target = 750'000;
  spec.tables = [](hr::Tables &tables, uint32_t bank, const hr::Descriptor &d) {
    set_flat_windows(tables, bank, d);
    set_antenna(tables, bank, d, rows_entry);
  };
  auto probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  probe->first_group_detected = 13;
  spec.probe = probe;
  return spec;
}

// The largest cube, 32 MB at T = 8, D = 128 and K = 512, in two frames so that ingest fills buffer B while post
// reads buffer A right below it. The spare region sits far above both.
CaseSpec full_cube() {
  CaseSpec spec;
  spec.name = "full-cube";
  spec.seed = 290;
  FrameSpec first = readout_frame(make_descriptor(kFullFamily, 9, 512, tx_slots(8), 7, 7, 0));
  FrameSpec second = readout_frame(make_descriptor(kFullFamily, 9, 512, tx_slots(8), 7, 7, 1));
  first.desc.list_capacity = 1024;
  second.desc.list_capacity = 1024;
  spec.frames = {first, second};
  spec.cycle_limit = 16'000'000;
  spec.cube_a = 0x1'0000'0000;
  spec.cube_b = spec.cube_a + uint64_t{first.desc.kept_bins} * first.desc.channels() * first.desc.doppler() * 4;
  spec.spare = 0x1'4000'0000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 30, 60, 90};
  spec.tables = [](hr::Tables &tables, uint32_t bank, const hr::Descriptor &d) {
    set_antenna(tables, bank, d, wide_entry);
  };
  auto probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  probe->min_groups_detected = first.desc.groups();
  spec.probe = probe;
  return spec;
}

// Accuracy and detection scenes: N = 256, K = 128, T = 4, D = 64, A = 32, one descriptor for input noise of
// 4 to 64 LSB. RX calibration gains of 1.5 to 1.8 and the range shift put the noise at 8 LSB in the cube at
// 4 LSB of input noise, and the Doppler shift puts it at 1.2 LSB in the Doppler output. That is as high as a
// 60 dB target at 64 LSB of input noise allows without saturating the cube or the Doppler output. The gain
// sits in the calibration because a window scaled below full scale rounds weak samples with a gain bias.
// The angle shifts are those of the 16-column, 4-row table, because the angle engine scales every detection.
// MAP_SHIFT is log2 V, so the map holds the sum of 64 full-scale powers (2**37), and the noise at 4 LSB, about
// 2**7.6, stays above the bottom of the map.
hr::Descriptor accuracy_descriptor() {
  hr::Descriptor desc = make_descriptor(kFullFamily, 8, 128, tx_slots(4), 6, 5, 0);
  desc.range_shift = 3;
  desc.doppler_shift = 5;
  desc.map_shift = 6;
  desc.az_shift = 4;
  desc.el_shift = 2;
  desc.second_threshold = 0;
  desc.list_capacity = 1024;
  return desc;
}

// Lower both CFAR offsets from 2 octaves to 1.25 octaves for the detection scenes. At 2 octaves a target at 15 dB
// integrated SNR sits at the threshold, and 1.25 octaves lies about halfway between the highest noise peak of the
// noise-only frames and the weakest target.
hr::Descriptor detection_descriptor() {
  hr::Descriptor desc = accuracy_descriptor();
  desc.offset_range = 2560;
  desc.offset_doppler = 2560;
  return desc;
}

void set_accuracy_tables(hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc) {
  (void)desc;
  for (hr::Cplx &gain : tables.rx_cal[bank]) {
    gain.re = std::lround(1.8 * gain.re);
    gain.im = std::lround(1.8 * gain.im);
  }
}

CaseSpec model_case(const std::string &name, uint64_t seed, const hr::Descriptor &desc) {
  CaseSpec spec;
  spec.name = name;
  spec.seed = seed;
  spec.frames = {readout_frame(desc)};
  spec.min_detections = 0;
  auto dump = std::make_shared<ModelDump>();
  spec.tables = [dump](hr::Tables &tables, uint32_t bank, const hr::Descriptor &d) {
    set_accuracy_tables(tables, bank, d);
    dump->tables = tables;
  };
  spec.probe = dump;
  return spec;
}

// One accuracy or detection scene through the design, compared with the model as every case
CaseSpec accuracy_rtl(const std::string &name, uint64_t seed, const hr::Descriptor &desc) {
  CaseSpec spec;
  spec.name = name;
  spec.seed = seed;
  spec.tables = set_accuracy_tables;
  spec.frames = {readout_frame(desc)};
  spec.cycle_limit = 2'000'000;
  spec.memory = grant_memory(0.5);
  spec.skew = {0, 30, 60, 90};
  spec.probe = std::make_shared<RunProbe>(spec.cube_a, spec.cube_b);
  return spec;
}

// Strong targets at 64 LSB of input noise, first with the accuracy descriptor and then with MAP_SHIFT 0, at which
// the strongest cells clamp
CaseSpec accuracy_strong() {
  CaseSpec spec = accuracy_rtl("accuracy-rtl-strong", 212, accuracy_descriptor());
  FrameSpec clamped = spec.frames[0];
  clamped.desc.map_shift = 0;
  clamped.desc.list_address += kFullFamily.list_stride;
  clamped.desc.tag += 1;
  spec.frames.push_back(clamped);
  spec.cycle_limit = 3'500'000;
  spec.check_observe = true;
  spec.probe = std::make_shared<StrongProbe>(spec.cube_a, spec.cube_b);
  return spec;
}

bool indexed(const std::string &name, const std::string &prefix, uint32_t *index) {
  if (name.size() <= prefix.size() || name.compare(0, prefix.size(), prefix) != 0) return false;
  const std::string digits = name.substr(prefix.size());
  if (digits.size() > 3 || !std::all_of(digits.begin(), digits.end(), ::isdigit)) return false;
  *index = static_cast<uint32_t>(std::stoul(digits));
  return true;
}

}  // namespace

std::vector<std::string> full_case_names() {
  return {"full-array",      "full-array-short", "full-range",   "full-doppler", "full-list",      "post-stall",
          "full-steady",     "full-steady-short", "sustained",   "sustained-short", "latency-rows",
          "full-cube",       "accuracy-rtl",    "accuracy-rtl-noise<level>", "accuracy-rtl-strong",
          "detection-rtl",   "accuracy-<i>",    "detection-<i>"};
}

bool find_full_case(const std::string &name, CaseSpec *spec) {
  uint32_t index = 0;
  if (name == "full-array") *spec = full_array(true);
  else if (name == "full-array-short") *spec = full_array(false);
  else if (name == "full-range") *spec = full_range();
  else if (name == "full-doppler") *spec = full_doppler();
  else if (name == "full-list") *spec = full_list();
  else if (name == "post-stall") *spec = post_stall();
  else if (name == "full-steady") *spec = full_steady(true);
  else if (name == "full-steady-short") *spec = full_steady(false);
  else if (name == "sustained") *spec = sustained(true);
  else if (name == "sustained-short") *spec = sustained(false);
  else if (name == "latency-rows") *spec = latency_rows();
  else if (name == "full-cube") *spec = full_cube();
  else if (name == "accuracy-rtl") *spec = accuracy_rtl(name, 208, accuracy_descriptor());
  else if (name == "accuracy-rtl-strong") *spec = accuracy_strong();
  else if (name.rfind("accuracy-rtl-noise", 0) == 0) *spec = accuracy_rtl(name, 209, accuracy_descriptor());
  else if (name == "detection-rtl") *spec = accuracy_rtl(name, 210, detection_descriptor());
  else if (indexed(name, "accuracy-", &index)) *spec = model_case(name, 300 + index, accuracy_descriptor());
  else if (indexed(name, "detection-", &index)) *spec = model_case(name, 400 + index, detection_descriptor());
  else return false;
  return true;
}

}  // namespace top_tb
