// Angle engine testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <utility>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"

#ifndef AZIMUTH_LEN_MAX
#define AZIMUTH_LEN_MAX 128
#endif
#ifndef TX_MAX
#define TX_MAX 12
#endif

namespace {

constexpr uint32_t kTagGroupBase = 5;
constexpr uint32_t kBeatBytes = 32;
constexpr uint32_t kPageBytes = 4096;
constexpr uint32_t kEntries = 16 * TX_MAX;
constexpr uint32_t kKeptBins = 512;
constexpr uint64_t kCycleLimit = 3000000;
constexpr uint64_t kNever = ~uint64_t{0};
// Cycles from the abort input, which the engine registers, until busy falls
constexpr uint64_t kAbortIdleCycles = 3;
// Cycles per detection of the full build for any antenna table, and for a table whose rows all lie
// in rows 0 to 7 or all in rows 8 to 15. One grid half takes 128 cycles, and up to 32 more go to the
// gap that the search needs and to the turnaround of the two spectrum buffers. Both bounds apply to
// the reduced build too.
constexpr uint32_t kTargetCycles = 256;
constexpr uint32_t kHalfTargetCycles = 160;
constexpr double kPi = 3.14159265358979323846;

enum class TableKind { Random, SixteenRows, SharedPoints, Line, FourRows, UpperRows, Disabled };
enum class SceneKind { Noise, TwoTargets, Zero, Small, Threshold, Scaling, Saturating };

// Classes of block exponent that the scaling scenes must reach
enum ExponentClass { kRightShift, kNoShift, kLargestShift, kNoBits, kExponentClasses };
const char *const kExponentClassNames[kExponentClasses] = {"right shift (-1)", "no shift (0)",
                                                           "largest shift (13)", "no magnitude bits"};

// One frame of detections
struct FrameCase {
  const char *name;
  uint32_t tx;
  uint32_t log2_doppler;
  uint32_t log2_azimuth;
  TableKind table;
  SceneKind scene;
  uint32_t detections;
  uint32_t second_threshold;
  uint32_t latency_min;      // read latency in cycles
  uint32_t latency_max;
  double read_grant;         // chance per cycle that AR is taken and an R beat is offered
  double record_ready;       // chance per cycle that the record stream is ready
  double det_gap;            // chance per cycle that no detection is offered
  uint32_t readable_step;    // cycles between group tags becoming readable (0: all at start)
  bool table_traffic;        // table reads and writes to the other banks while detections run
  bool measure;              // report cycles per detection
  uint64_t reset_after;      // reset this many cycles after start instead of finishing (0: run)
  uint64_t abort_after;      // abort this many cycles after start instead of finishing (0: run)
  double read_error;         // chance that a read beat carries an error response
  uint32_t cycle_target;     // bound on the measured cycles per detection (0: kTargetCycles)
};

struct ReadBurst {
  uint64_t address;
  uint32_t beats;
  uint32_t sent;
  uint64_t due;
};

struct TableOp {
  bool write;
  uint32_t table;
  uint32_t bank;
  uint32_t index;
  uint32_t data;
  uint32_t expected;
};

struct Expected {
  hr::Record record;
  uint32_t detection;
  bool last;
  uint64_t saturation;  // model events of this and every earlier detection of the frame
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : top_(new Vtb), checker_("angle", kCycleLimit), random_(seed) {}

  int run(const std::vector<FrameCase> &cases) {
    reset(6);
    write_all_banks();
    for (const FrameCase &frame : cases) {
      if (frame.reset_after != 0) {
        run_reset_case(frame);
      } else if (frame.abort_after != 0) {
        run_abort_case(frame);
      } else {
        run_frame(frame, false);
      }
    }
    run_empty_frame();
    top_->final();
    checker_.progress("%llu cycles simulated, %llu detections taken, %llu table responses, %llu read beats "
                      "with an error response, %llu aborts with reads outstanding",
                      static_cast<unsigned long long>(cycle_),
                      static_cast<unsigned long long>(detections_taken_),
                      static_cast<unsigned long long>(table_responses_),
                      static_cast<unsigned long long>(read_errors_),
                      static_cast<unsigned long long>(aborts_with_reads_));
    checker_.check(aborts_with_reads_ >= 2, "too few aborts caught reads in flight");
    return checker_.finish();
  }

 private:
  // ---------------------------------------------------------------------------
  // Clocking

  void settle() {
    top_->clk = 0;
    top_->eval();
  }

  void rise() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    checker_.count_cycle();
  }

  void idle_inputs() {
    top_->start = 0;
    top_->abort_active = 0;
    top_->det_valid = 0;
    top_->cfar_done = 0;
    top_->rd_cmd_ready = 0;
    top_->rd_beat_valid = 0;
    top_->rd_beat_last = 0;
    top_->rd_beat_error = 0;
    top_->table_req_valid = 0;
    top_->record_ready = 0;
    top_->tag_readable = 0;
  }

  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset(int cycles) {
    idle_inputs();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      settle();
      checker_.check(!top_->det_ready && !top_->table_req_ready && !top_->rd_cmd_valid &&
                         !top_->rd_beat_ready && !top_->record_valid && !top_->detections_end,
                     "a port is open during reset");
      rise();
    }
    top_->rst_n = 1;
    reads_.clear();
    expected_commands_.clear();
    expected_.clear();
    pending_detections_.clear();
    table_ops_.clear();
    table_expect_.clear();
    table_names_.clear();
    beat_offered_ = false;
    det_offered_ = false;
    table_offered_ = false;
  }

  // ---------------------------------------------------------------------------
  // One cycle of every port model

  void step() {
    // Follow the engine's abort flop, which takes the input one cycle late
    const bool abort_flop = abort_input_q_;
    abort_input_q_ = top_->abort_active != 0;
    if (frame_running_ && frame_.table_traffic && table_ops_.size() < 2 && random_.chance(0.02)) {
      queue_table_access();
    }
    drive_detections();
    drive_commands();
    drive_beats();
    drive_tables();
    top_->record_ready = random_.chance(frame_.record_ready);
    top_->tag_readable = readable_mask();
    settle();

    // Request nothing and pass nothing on while an abort runs
    if (abort_flop) {
      checker_.check(!top_->rd_cmd_valid && !top_->record_valid && !top_->detections_end,
                     "read, record or end of detections during the abort");
      checker_.check(top_->det_ready && top_->rd_beat_ready, "detection or read beat refused during the abort");
    }

    // Sample the transfers of this edge
    bool det_taken = top_->det_valid && top_->det_ready;
    bool cmd_taken = top_->rd_cmd_valid && top_->rd_cmd_ready;
    bool beat_taken = top_->rd_beat_valid && top_->rd_beat_ready;
    bool table_taken = top_->table_req_valid && top_->table_req_ready;
    if (top_->rd_beat_valid) {
      checker_.check(top_->rd_beat_ready, "read beat refused; every read holds room for its beats");
    }
    if (cmd_taken) take_command();
    if (top_->record_valid && top_->record_ready) take_record();
    if (top_->table_rsp_valid) take_table_response();
    if (top_->feed_issue) {
      if (feed_reads_ == 0) first_feed_cycle_ = cycle_;
      feed_reads_++;
      last_feed_cycle_ = cycle_;
    }
    saturation_seen_ += top_->sat_event_count;
    if (top_->detections_end) {
      end_seen_++;
      saturation_at_end_ = saturation_seen_;
      checker_.check(expected_.empty() && pending_detections_.empty() && !det_offered_,
                     "end of detections with %zu records and %zu detections still due",
                     expected_.size(), pending_detections_.size());
    }
    rise();

    top_->start = 0;
    top_->cfar_done = 0;
    if (det_taken) {
      det_offered_ = false;
      detections_taken_++;
    }
    if (beat_taken) advance_beat();
    if (table_taken) {
      table_offered_ = false;
      const TableOp &op = table_ops_.front();
      if (!op.write) {
        table_expect_.push_back(op.expected);
        char name[64];
        std::snprintf(name, sizeof(name), "read table %u bank %u index %u", op.table, op.bank,
                      op.index);
        table_names_.push_back(name);
      }
      table_ops_.pop_front();
    }
  }

  void drive_detections() {
    if (!det_offered_) {
      if (pending_detections_.empty() || random_.chance(frame_.det_gap)) {
        top_->det_valid = 0;
        return;
      }
      const hr::Detection &det = pending_detections_.front();
      top_->det_range_bin = det.range_bin;
      top_->det_doppler_bin = det.doppler_bin;
      top_->det_snr = det.snr;
      pending_detections_.pop_front();
      det_offered_ = true;
    }
    top_->det_valid = 1;
  }

  void drive_commands() { top_->rd_cmd_ready = random_.chance(frame_.read_grant); }

  void drive_beats() {
    if (beat_offered_) return;
    top_->rd_beat_valid = 0;
    if (reads_.empty() || reads_.front().due > cycle_ || !random_.chance(frame_.read_grant)) return;
    const ReadBurst &burst = reads_.front();
    uint64_t address = burst.address + uint64_t(burst.sent) * kBeatBytes;
    auto found = memory_.find(address / kBeatBytes);
    std::array<uint32_t, 8> words{};
    if (checker_.check(found != memory_.end(), "read of unwritten beat at %010llx",
                       static_cast<unsigned long long>(address))) {
      words = found->second;
    }
    for (int i = 0; i < 8; i++) top_->rd_beat_data[i] = words[i];
    top_->rd_beat_last = burst.sent + 1 == burst.beats;
    top_->rd_beat_error = random_.chance(frame_.read_error) ? 1 : 0;
    read_errors_ += top_->rd_beat_error;
    top_->rd_beat_valid = 1;
    beat_offered_ = true;
  }

  void advance_beat() {
    beat_offered_ = false;
    top_->rd_beat_valid = 0;
    ReadBurst &burst = reads_.front();
    if (++burst.sent == burst.beats) reads_.pop_front();
  }

  void drive_tables() {
    if (!table_offered_) {
      if (table_ops_.empty() || random_.chance(0.3)) {
        top_->table_req_valid = 0;
        return;
      }
      const TableOp &op = table_ops_.front();
      top_->table_req_table = op.table;
      top_->table_req_bank = op.bank;
      top_->table_req_write = op.write;
      top_->table_req_index = op.index;
      top_->table_req_data = op.data;
      table_offered_ = true;
    }
    top_->table_req_valid = 1;
  }

  void take_table_response() {
    if (!checker_.check(!table_expect_.empty(), "table response without a read")) return;
    uint32_t expected = table_expect_.front();
    table_expect_.pop_front();
    checker_.check(top_->table_rsp_data == expected, "table response %08x, expected %08x (%s)",
                   top_->table_rsp_data, expected, table_names_.front().c_str());
    table_names_.pop_front();
    table_responses_++;
  }

  uint64_t readable_mask() const {
    uint64_t mask = 0;
    if (!frame_running_) return 0;
    for (uint32_t g = 0; g < kKeptBins / 16; g++) {
      if (cycle_ >= readable_cycle_[g]) mask |= uint64_t{1} << (kTagGroupBase + g);
    }
    return mask;
  }

  void take_command() {
    uint64_t address = top_->rd_cmd_address;
    uint32_t beats = top_->rd_cmd_beats_minus_one + 1;
    checker_.check(address % kBeatBytes == 0, "read address %010llx not beat aligned",
                   static_cast<unsigned long long>(address));
    checker_.check(address % kPageBytes + uint64_t(beats) * kBeatBytes <= kPageBytes,
                   "read of %u beats at %010llx crosses 4 KB", beats,
                   static_cast<unsigned long long>(address));
    if (checker_.check(!expected_commands_.empty(), "unexpected read at %010llx",
                       static_cast<unsigned long long>(address))) {
      auto [expected_address, expected_beats, group] = expected_commands_.front();
      expected_commands_.pop_front();
      checker_.check(address == expected_address && beats == expected_beats,
                     "read %010llx x %u, expected %010llx x %u",
                     static_cast<unsigned long long>(address), beats,
                     static_cast<unsigned long long>(expected_address), expected_beats);
      checker_.check(cycle_ >= readable_cycle_[group],
                     "read of group %u before its tag is readable", group);
    }
    uint32_t latency = frame_.latency_min +
                       uint32_t(random_.below(frame_.latency_max - frame_.latency_min + 1));
    reads_.push_back({address, beats, 0, cycle_ + latency});
  }

  void take_record() {
    if (!checker_.check(!expected_.empty(), "record beyond the expected ones")) return;
    Expected exp = expected_.front();
    expected_.pop_front();
    const hr::Record &rec = exp.record;
    bool match = top_->record_range_bin == rec.range_bin &&
                 top_->record_doppler_bin == rec.doppler_bin &&
                 uint16_t(top_->record_azimuth) == uint16_t(rec.azimuth) &&
                 uint16_t(top_->record_elevation) == uint16_t(rec.elevation) &&
                 top_->record_snr == rec.snr && top_->record_flags == rec.flags &&
                 top_->record_magnitude == rec.magnitude;
    checker_.check(match,
                   "%s detection %u: record r %u k %u az %d el %d snr %u flags %u mag %u, "
                   "expected r %u k %u az %d el %d snr %u flags %u mag %u",
                   frame_.name, exp.detection, top_->record_range_bin, top_->record_doppler_bin,
                   int16_t(top_->record_azimuth), int16_t(top_->record_elevation),
                   top_->record_snr, top_->record_flags, top_->record_magnitude, rec.range_bin,
                   rec.doppler_bin, rec.azimuth, rec.elevation, rec.snr, rec.flags, rec.magnitude);
    records_++;
    if (rec.flags & 1) second_records_++;
    if (exp.last) done_cycle_[exp.detection] = cycle_;

    // Every event of a detection is out before its last record, and later detections may add more
    if (exp.last) {
      checker_.check(saturation_seen_ >= exp.saturation,
                     "%s detection %u: %llu saturation events when its last record left, "
                     "expected at least %llu", frame_.name, exp.detection,
                     static_cast<unsigned long long>(saturation_seen_),
                     static_cast<unsigned long long>(exp.saturation));
    }
  }

  // ---------------------------------------------------------------------------
  // Tables

  void queue_write(uint32_t table, uint32_t bank, uint32_t index, uint32_t data) {
    table_ops_.push_back({true, table, bank, index, data, 0});
    if (index >= kEntries) return;
    if (table == 3) {
      tables_.va_cal[bank][index] = {int16_t(data & 0xFFFF), int16_t(data >> 16)};
    } else if (table == 4) {
      tables_.antenna[bank][index] = uint16_t(data);
    }
  }

  void queue_read(uint32_t table, uint32_t bank, uint32_t index) {
    uint32_t expected = 0;
    if (index < kEntries && table == 3) {
      const hr::Cplx &value = tables_.va_cal[bank][index];
      expected = (uint32_t(uint16_t(value.im)) << 16) | uint16_t(value.re);
    } else if (index < kEntries && table == 4) {
      expected = tables_.antenna[bank][index] & 0x87FF;
    }
    table_ops_.push_back({false, table, bank, index, 0, expected});
  }

  uint32_t antenna_entry(uint32_t v, TableKind kind, uint32_t columns) {
    uint32_t enable = 1, row = 0, column = 0;
    switch (kind) {
      case TableKind::Random:
        enable = random_.chance(0.9);
        row = uint32_t(random_.below(16));
        column = uint32_t(random_.below(128));
        break;
      case TableKind::SixteenRows:
        row = v % 16;
        column = (v / 16 + 3 * (v % 3)) % columns;
        break;
      case TableKind::SharedPoints:
        // Consecutive channels share points, so the grid sum meets its own writes in flight
        row = (v / 3) % 16;
        column = (v / 48) % columns;
        enable = (v % 7) != 6;
        break;
      case TableKind::Line:
        row = 0;
        column = v % columns;
        break;
      case TableKind::FourRows:
        // Rows 0 to 3 by TX slot, as the frame-latency tables of the top-level testbench
        row = (v / 16) % 4;
        column = v % 16;
        break;
      case TableKind::UpperRows:
        row = 12 + (v / 16) % 4;
        column = (v + 5 * (v / 16)) % columns;
        break;
      case TableKind::Disabled:
        enable = 0;
        row = uint32_t(random_.below(16));
        column = uint32_t(random_.below(128));
        break;
    }
    // Reserved bits and upper bits are written as noise
    uint32_t noise = uint32_t(random_.bits(32)) & 0xFFFF7800;
    return noise | (enable << 15) | (column << 4) | row;
  }

  void program_tables(const FrameCase &frame, uint32_t va_bank, uint32_t antenna_bank) {
    uint32_t columns = 1u << frame.log2_azimuth;
    bool identity = frame.scene == SceneKind::TwoTargets || frame.scene == SceneKind::Scaling;
    bool full_scale = frame.scene == SceneKind::Saturating;
    for (uint32_t v = 0; v < kEntries; v++) {
      uint32_t re, im;
      if (identity) {
        re = 16384;
        im = 0;
      } else if (full_scale || random_.chance(0.1)) {
        re = random_.chance(0.5) ? 0x7FFF : 0x8000;
        im = random_.chance(0.5) ? 0x7FFF : 0x8000;
      } else {
        re = uint32_t(random_.bits(16));
        im = uint32_t(random_.bits(16));
      }
      queue_write(3, va_bank, v, (im << 16) | re);
      queue_write(4, antenna_bank, v, antenna_entry(v, frame.table, columns));
    }
    for (int i = 0; i < 16; i++) {
      uint32_t table = 3 + uint32_t(random_.below(2));
      queue_read(table, uint32_t(random_.below(2)), uint32_t(random_.below(kEntries)));
    }
    queue_read(3, 0, kEntries + uint32_t(random_.below(1024 - kEntries)));
    queue_write(4, 1, 1023, 0xFFFFFFFF);
    queue_read(4, 1, 1023);
    queue_read(0, 0, 5);
    drain_tables();
  }

  void drain_tables() {
    for (int guard = 0; guard < 20000 && (!table_ops_.empty() || table_offered_ ||
                                          !table_expect_.empty());
         guard++) {
      step();
    }
    checker_.check(table_ops_.empty() && table_expect_.empty(), "table accesses never finished");
  }

  // Give every entry of both banks a known value
  void write_all_banks() {
    checker_.progress("writing both banks of both tables through the table port");
    frame_.record_ready = 1.0;
    for (uint32_t bank = 0; bank < 2; bank++) {
      for (uint32_t v = 0; v < kEntries; v++) {
        queue_write(3, bank, v, uint32_t(random_.bits(32)));
        queue_write(4, bank, v, antenna_entry(v, TableKind::Random, 128));
      }
    }
    drain_tables();
  }

  // Read any bank, or write a bank that the frame does not use
  void queue_table_access() {
    uint32_t table = 3 + uint32_t(random_.below(2));
    if (random_.chance(0.7)) {
      queue_read(table, uint32_t(random_.below(2)), uint32_t(random_.below(kEntries)));
    } else {
      uint32_t bank = table == 3 ? 1 - va_bank_ : 1 - antenna_bank_;
      queue_write(table, bank, uint32_t(random_.below(kEntries)), uint32_t(random_.bits(32)));
    }
    table_traffic_++;
  }

  // ---------------------------------------------------------------------------
  // Scenes and memory

  std::vector<hr::Cplx> scene_channels(const FrameCase &frame, const hr::Detection &det) {
    uint32_t channels = 16 * frame.tx;
    std::vector<hr::Cplx> values(channels);
    if (frame.scene == SceneKind::Zero) return values;
    if (frame.scene == SceneKind::Scaling) return scaling_channels(values);
    if (frame.scene == SceneKind::Saturating) {
      // Parts near full scale, and now and then one full-scale part among small ones
      bool lone = random_.chance(0.3);
      for (auto &value : values) {
        int bits = lone ? 6 : 16;
        value.re = hr_unit::sign_extend(random_.bits(bits), bits);
        value.im = hr_unit::sign_extend(random_.bits(bits), bits);
      }
      if (lone) values[random_.below(channels)].re = random_.chance(0.5) ? 32767 : -32768;
      return values;
    }
    if (frame.scene == SceneKind::Threshold) {
      // Search small scenes for a second peak exactly at the threshold, 256 P[a2] = T P[a1]
      hr::Descriptor loose = desc_;
      loose.second_threshold = 1;
      for (int attempt = 0; attempt < 200000; attempt++) {
        for (auto &value : values) {
          value.re = int64_t(random_.below(7)) - 3;
          value.im = int64_t(random_.below(7)) - 3;
        }
        std::vector<hr::Record> records = hr::angle(values, det, loose, tables_);
        if (records.size() == 2 &&
            uint64_t(records[1].magnitude) * 256 ==
                uint64_t(records[0].magnitude) * frame.second_threshold) {
          threshold_scenes_++;
          return values;
        }
      }
      return values;
    }
    if (frame.scene == SceneKind::Small) {
      // Values of a few LSB give small powers, so ties and exact threshold matches occur
      for (auto &value : values) {
        value.re = int64_t(random_.below(5)) - 2;
        value.im = int64_t(random_.below(5)) - 2;
      }
      return values;
    }
    if (frame.scene == SceneKind::Noise) {
      uint64_t pick = random_.below(20);
      if (pick == 0) return values;
      if (pick == 1) {
        // One value on every channel, full scale now and then
        hr::Cplx value{hr_unit::sign_extend(random_.bits(16), 16),
                       hr_unit::sign_extend(random_.bits(16), 16)};
        std::fill(values.begin(), values.end(), value);
        return values;
      }
      if (pick == 2) {
        for (auto &value : values) {
          value.re = random_.chance(0.5) ? 32767 : -32768;
          value.im = random_.chance(0.5) ? 32767 : -32768;
        }
        return values;
      }
      int amplitude_bits = 6 + int(random_.below(11));
      for (auto &value : values) {
        value.re = hr_unit::sign_extend(random_.bits(amplitude_bits), amplitude_bits);
        value.im = hr_unit::sign_extend(random_.bits(amplitude_bits), amplitude_bits);
      }
      return values;
    }

    // Two tones over the antenna positions, with the TDM-MIMO Doppler phase planted
    uint32_t doppler = 1u << frame.log2_doppler;
    double columns = double(1u << frame.log2_azimuth);
    int64_t signed_bin = det.doppler_bin >= doppler / 2 ? int64_t(det.doppler_bin) - doppler
                                                        : int64_t(det.doppler_bin);
    double first = random_.below(uint64_t(columns) * 16) / 16.0;
    double second = first + 3.0 + random_.below(uint64_t(columns - 6) * 16) / 16.0;
    double first_row = random_.below(64) / 4.0;
    double second_row = random_.below(64) / 4.0;
    double ratio = 0.3 + 0.7 * random_.below(1000) / 1000.0;
    double amplitude = 1500.0 + random_.below(2500);
    for (uint32_t v = 0; v < channels; v++) {
      uint16_t entry = tables_.antenna[antenna_bank_][v];
      double column = double((entry >> 4) & 0x7F);
      double row = double(entry & 0xF);
      double doppler_phase =
          2.0 * kPi * double(v / 16) * double(signed_bin) / double(frame.tx * doppler);
      double phase1 =
          2.0 * kPi * (first * column / columns + first_row * row / 16.0) + doppler_phase;
      double phase2 =
          2.0 * kPi * (second * column / columns + second_row * row / 16.0) + doppler_phase;
      double re = amplitude * (std::cos(phase1) + ratio * std::cos(phase2)) +
                  double(hr_unit::sign_extend(random_.bits(7), 7));
      double im = amplitude * (std::sin(phase1) + ratio * std::sin(phase2)) +
                  double(hr_unit::sign_extend(random_.bits(7), 7));
      values[v].re = std::max<int64_t>(-32768, std::min<int64_t>(32767, std::llround(re)));
      values[v].im = std::max<int64_t>(-32768, std::min<int64_t>(32767, std::llround(im)));
    }
    return values;
  }

  // Cycle through the edges of the block exponent, one pattern per detection
  std::vector<hr::Cplx> scaling_channels(std::vector<hr::Cplx> values) {
    uint32_t pattern = scaling_pattern_++ % 10;
    size_t pick = size_t(random_.below(values.size()));
    auto small = [&](int bits) {
      for (auto &value : values) {
        value.re = hr_unit::sign_extend(random_.bits(bits), bits);
        value.im = hr_unit::sign_extend(random_.bits(bits), bits);
      }
    };
    switch (pattern) {
      case 0:
        // Largest part at positive full scale
        small(10);
        values[pick].re = 32767;
        break;
      case 1:
        // Largest part at negative full scale
        small(10);
        values[pick].im = -32768;
        break;
      case 2:
        // Largest part just below the scaled top bit, positive and negative
        small(12);
        values[pick].re = 16383;
        break;
      case 3:
        small(12);
        values[pick].im = -16384;
        break;
      case 4:
        // Largest part one above the scaled top bit
        small(12);
        values[pick].re = 16384;
        break;
      case 5:
        // Parts of 0 and -1 only, which hold no magnitude bits
        for (auto &value : values) {
          value.re = -int64_t(random_.bits(1));
          value.im = -int64_t(random_.bits(1));
        }
        break;
      case 6:
        // A very small detection, one part of 1 or -2 among zeros
        for (auto &value : values) value = {};
        values[pick].re = random_.chance(0.5) ? 1 : -2;
        break;
      case 7:
        // A very large detection, every part at full scale
        for (auto &value : values) {
          value.re = random_.chance(0.5) ? 32767 : -32768;
          value.im = random_.chance(0.5) ? 32767 : -32768;
        }
        break;
      case 8:
        // All zeros
        for (auto &value : values) value = {};
        break;
      default:
        small(1 + int(random_.below(16)));
        break;
    }
    count_exponent_class(values);
    return values;
  }

  // Tally the exponent class of a stimulus from its largest magnitude, to show that each is reached
  void count_exponent_class(const std::vector<hr::Cplx> &values) {
    int64_t largest = 0;
    for (const auto &value : values) {
      for (int64_t part : {value.re, value.im}) largest = std::max(largest, part >= 0 ? part : -1 - part);
    }
    if (largest == 0) {
      exponent_classes_[kNoBits]++;
    } else if (largest >= 16384) {
      exponent_classes_[kRightShift]++;
    } else if (largest >= 8192) {
      exponent_classes_[kNoShift]++;
    } else if (largest == 1) {
      exponent_classes_[kLargestShift]++;
    }
  }

  uint64_t cell_address(const hr::Detection &det) const {
    uint32_t channels = desc_.channels();
    uint32_t doppler = desc_.doppler();
    uint32_t group = det.range_bin / 16;
    uint64_t slot = group == 0 ? spare_base_
                               : cube_base_ + uint64_t(group - 1) * channels * doppler * 64;
    return slot + (uint64_t(det.range_bin % 16) * doppler + det.doppler_bin) * channels * 4;
  }

  std::vector<hr::Detection> pick_detections(const FrameCase &frame) {
    std::set<std::pair<uint32_t, uint32_t>> cells;
    uint32_t doppler = 1u << frame.log2_doppler;
    while (cells.size() < frame.detections) {
      uint32_t r = random_.chance(0.15) ? uint32_t(random_.below(16))
                                        : uint32_t(random_.below(kKeptBins));
      uint32_t k;
      uint64_t pick = random_.below(8);
      if (pick == 0) {
        k = doppler / 2;
      } else if (pick == 1) {
        k = doppler - 1;
      } else if (pick == 2) {
        k = 0;
      } else {
        k = uint32_t(random_.below(doppler));
      }
      cells.insert({r, k});
    }
    std::vector<hr::Detection> detections;
    for (auto [r, k] : cells) {
      hr::Detection det;
      det.range_bin = r;
      det.doppler_bin = k;
      det.snr = uint32_t(random_.bits(16));
      detections.push_back(det);
    }
    return detections;
  }

  // Write the cells, queue the reads and records that they must produce
  void build_frame(const FrameCase &frame, const std::vector<hr::Detection> &detections) {
    memory_.clear();
    expected_saturation_ = 0;
    saturation_seen_ = 0;
    saturation_at_end_ = 0;
    uint32_t channels = desc_.channels();
    for (uint32_t i = 0; i < detections.size(); i++) {
      const hr::Detection &det = detections[i];
      std::vector<hr::Cplx> values = scene_channels(frame, det);
      uint64_t address = cell_address(det);
      for (uint32_t v = 0; v < channels; v++) {
        uint64_t byte = address + uint64_t(v) * 4;
        memory_[byte / kBeatBytes][(byte % kBeatBytes) / 4] =
            (uint32_t(uint16_t(values[v].im)) << 16) | uint16_t(values[v].re);
      }

      // A cell burst is cut at a 4 KB boundary
      uint32_t group = det.range_bin / 16;
      uint64_t bytes = uint64_t(channels) * 4;
      uint64_t room = kPageBytes - address % kPageBytes;
      if (bytes <= room) {
        expected_commands_.push_back({address, uint32_t(bytes / kBeatBytes), group});
      } else {
        expected_commands_.push_back({address, uint32_t(room / kBeatBytes), group});
        expected_commands_.push_back(
            {address + room, uint32_t((bytes - room) / kBeatBytes), group});
      }

      std::vector<hr::Record> records = hr::angle(values, det, desc_, tables_, &expected_saturation_);
      for (size_t j = 0; j < records.size(); j++) {
        expected_.push_back({records[j], i, j + 1 == records.size(), expected_saturation_});
      }
      pending_detections_.push_back(det);
    }
  }

  void start_frame(const FrameCase &frame, uint32_t va_bank, uint32_t antenna_bank) {
    top_->tx_count = frame.tx;
    top_->log2_doppler = frame.log2_doppler;
    top_->log2_azimuth = frame.log2_azimuth;
    top_->az_scale = desc_.az_scale;
    top_->az_shift = desc_.az_shift;
    top_->el_scale = desc_.el_scale;
    top_->el_shift = desc_.el_shift;
    top_->second_threshold = desc_.second_threshold;
    top_->reciprocal = desc_.reciprocal;
    top_->bank_va_cal = va_bank;
    top_->bank_antenna = antenna_bank;
    top_->desc_fill = uint32_t(random_.bits(32));
    top_->cube_base = uint32_t(cube_base_ >> 12);
    top_->spare_base = uint32_t(spare_base_ >> 12);
    top_->start = 1;
  }

  void setup_frame(const FrameCase &frame) {
    frame_ = frame;
    va_bank_ = uint32_t(random_.below(2));
    antenna_bank_ = uint32_t(random_.below(2));
    desc_ = hr::Descriptor();
    desc_.tx_count = frame.tx;
    desc_.log2_doppler = frame.log2_doppler;
    desc_.log2_azimuth = frame.log2_azimuth;
    desc_.bank_va_cal = va_bank_ != 0;
    desc_.bank_antenna = antenna_bank_ != 0;
    desc_.second_threshold = frame.second_threshold;
    uint32_t chirps = frame.tx << frame.log2_doppler;
    desc_.reciprocal = uint32_t(std::llround(4294967296.0 / chirps));
    if (frame.scene == SceneKind::Small || frame.scene == SceneKind::Threshold) {
      // Scaled parts of a few LSB become about 4,096 times larger, so every azimuth stage is
      // scaled and Z shifted back to a few LSB, where powers tie and meet the threshold exactly.
      desc_.az_scale = (1u << frame.log2_azimuth) - 1;
      desc_.az_shift = 8;
      desc_.el_scale = 0;
      desc_.el_shift = 0;
    } else if (frame.scene == SceneKind::Scaling) {
      // Shifts that keep a sixteen-row table below full scale, as the descriptor section advises
      desc_.az_scale = 0;
      desc_.az_shift = 4;
      desc_.el_scale = 0;
      desc_.el_shift = 4;
    } else if (frame.scene == SceneKind::Saturating) {
      desc_.az_scale = 0;
      desc_.az_shift = 0;
      desc_.el_scale = 0;
      desc_.el_shift = 0;
    } else if (frame.scene == SceneKind::TwoTargets) {
      desc_.az_scale = (1u << frame.log2_azimuth) - 1;
      desc_.az_shift = 0;
      desc_.el_scale = 0x3;
      desc_.el_shift = 1;
    } else {
      desc_.az_scale = uint32_t(random_.bits(7));
      desc_.az_shift = uint32_t(random_.below(9));
      desc_.el_scale = uint32_t(random_.bits(4));
      desc_.el_shift = uint32_t(random_.below(9));
      if (random_.chance(0.3)) desc_.reciprocal = uint32_t(random_.bits(32));
    }

    // Bases are 4 KB aligned and far apart
    cube_base_ = (uint64_t(random_.bits(12)) << 28) | (uint64_t(random_.bits(8)) << 12);
    spare_base_ = ((uint64_t(random_.bits(12)) << 28) | (uint64_t(random_.bits(8)) << 12)) ^
                  (uint64_t{1} << 39);
    uint32_t groups = kKeptBins / 16;
    for (uint32_t g = 0; g < groups; g++) readable_cycle_[g] = 0;

    checker_.progress("%s: T %u, D %u, A %u, %u detections, threshold %u, az scale %02x shift %u, "
                      "el scale %x shift %u, banks %u %u",
                      frame.name, frame.tx, desc_.doppler(), desc_.azimuth(), frame.detections,
                      frame.second_threshold, desc_.az_scale, desc_.az_shift, desc_.el_scale,
                      desc_.el_shift, va_bank_, antenna_bank_);
    program_tables(frame, va_bank_, antenna_bank_);
  }

  // Run one frame through and check every record and the end of detections
  void run_frame(const FrameCase &frame, bool skip_setup) {
    if (!skip_setup) setup_frame(frame);
    std::vector<hr::Detection> detections = pick_detections(frame);
    size_t record_base = records_;
    size_t second_base = second_records_;
    size_t threshold_base = threshold_scenes_;
    build_frame(frame, detections);
    size_t expected_records = expected_.size();
    done_cycle_.assign(detections.size(), 0);

    uint64_t started = cycle_;
    for (uint32_t g = 0; g < kKeptBins / 16; g++) {
      readable_cycle_[g] = started + uint64_t(g) * frame.readable_step;
    }
    start_frame(frame, va_bank_, antenna_bank_);
    frame_running_ = true;
    size_t traffic_base = table_traffic_;
    feed_reads_ = 0;
    end_seen_ = 0;

    // Feed all detections, then tell the engine that CFAR is done
    while (!pending_detections_.empty() || det_offered_) step();
    top_->cfar_done = 1;
    uint64_t guard = cycle_ + 200000;
    while (end_seen_ == 0 && cycle_ < guard) step();
    for (int i = 0; i < 64; i++) step();
    frame_running_ = false;

    checker_.check(end_seen_ == 1, "%s: %u end-of-detections pulses, expected 1", frame.name,
                   end_seen_);
    checker_.check(expected_.empty(), "%s: %zu records missing", frame.name, expected_.size());
    checker_.check(expected_commands_.empty(), "%s: %zu reads never issued", frame.name,
                   expected_commands_.size());
    checker_.check(!top_->busy, "%s: still busy after the end of detections", frame.name);
    check_saturation(frame.name);
    drain_tables();
    checker_.progress("%s: %zu records (%zu second peaks) of %zu expected in %llu cycles, "
                      "%zu table accesses beside them",
                      frame.name, records_ - record_base, second_records_ - second_base,
                      expected_records, static_cast<unsigned long long>(cycle_ - started),
                      table_traffic_ - traffic_base);

    if (frame.scene == SceneKind::Saturating) {
      checker_.check(expected_saturation_ > 0, "%s: the model counts no saturation event", frame.name);
    }
    if (frame.scene == SceneKind::Scaling) {
      for (int index = 0; index < kExponentClasses; index++) {
        checker_.progress("%s: %llu detections with %s", frame.name,
                          static_cast<unsigned long long>(exponent_classes_[index]),
                          kExponentClassNames[index]);
        checker_.check(exponent_classes_[index] > 0, "%s: no detection with %s", frame.name,
                       kExponentClassNames[index]);
      }
    }

    if (frame.scene == SceneKind::Threshold) {
      size_t found = threshold_scenes_ - threshold_base;
      checker_.progress("%s: %zu of %zu cells hold a second peak exactly at the threshold",
                        frame.name, found, detections.size());
      checker_.check(found == detections.size(), "%s: only %zu cells at the threshold found",
                     frame.name, found);
    }

    // Measure the azimuth feed, which reads each detection's grid once, from its first read to
    // its last
    const uint32_t target = frame.cycle_target != 0 ? frame.cycle_target : kTargetCycles;
    if (frame.measure && !detections.empty()) {
      uint64_t span = last_feed_cycle_ - first_feed_cycle_ + 1;
      double feed_rate = double(span) / double(detections.size());
      checker_.progress("%s: azimuth feed read the grid in %llu of %llu cycles, %.1f cycles per "
                        "detection (target %u)",
                        frame.name, static_cast<unsigned long long>(feed_reads_),
                        static_cast<unsigned long long>(span), feed_rate, target);
      checker_.check(feed_rate <= double(target),
                     "%s: azimuth feed took %.1f cycles per detection, above the target of %u",
                     frame.name, feed_rate, target);
    }

    // Fit a line to the completion cycles, so single records at either end do not skew the rate
    if (frame.measure && detections.size() >= 8) {
      size_t first = detections.size() / 4;
      size_t last = detections.size() - 1;
      double count = double(last - first + 1);
      double mean_index = 0.0, mean_cycle = 0.0;
      for (size_t i = first; i <= last; i++) {
        mean_index += double(i) / count;
        mean_cycle += double(done_cycle_[i]) / count;
      }
      double covariance = 0.0, variance = 0.0;
      for (size_t i = first; i <= last; i++) {
        covariance += (double(i) - mean_index) * (double(done_cycle_[i]) - mean_cycle);
        variance += (double(i) - mean_index) * (double(i) - mean_index);
      }
      double per_detection = covariance / variance;
      // The fitted rate is compared at the 0.1 cycle that it is reported to
      double reported = std::round(per_detection * 10.0) / 10.0;
      checker_.progress("%s: steady state %.3f cycles per detection over detections %zu to %zu "
                        "(target %u)",
                        frame.name, per_detection, first, last, target);
      checker_.check(reported <= double(target),
                     "%s: %.1f cycles per detection, above the target of %u", frame.name, reported,
                     target);
    }
  }

  // Compare the saturation events of a frame with the model, at the end pulse and after it
  void check_saturation(const char *name) {
    checker_.progress("%s: %llu saturation events, model %llu", name,
                      static_cast<unsigned long long>(saturation_seen_),
                      static_cast<unsigned long long>(expected_saturation_));
    checker_.check(saturation_seen_ == expected_saturation_,
                   "%s: %llu saturation events, expected %llu", name,
                   static_cast<unsigned long long>(saturation_seen_),
                   static_cast<unsigned long long>(expected_saturation_));
    checker_.check(saturation_at_end_ == expected_saturation_,
                   "%s: %llu saturation events by the end of detections, expected %llu", name,
                   static_cast<unsigned long long>(saturation_at_end_),
                   static_cast<unsigned long long>(expected_saturation_));
  }

  // Reset in mid-traffic, then run a frame whose accesses start in the first cycle after reset
  // Table RAM contents are undefined after reset and the frame's banks are locked while it runs,
  // so that frame carries zero cells, whose records do not depend on the tables. Both banks are
  // written again before the next frame.
  void run_reset_case(const FrameCase &frame) {
    setup_frame(frame);
    std::vector<hr::Detection> detections = pick_detections(frame);
    build_frame(frame, detections);
    start_frame(frame, va_bank_, antenna_bank_);
    frame_running_ = true;
    uint64_t stop = cycle_ + frame.reset_after;
    while (cycle_ < stop) step();
    checker_.progress("%s: reset after %llu cycles with %zu records still due", frame.name,
                      static_cast<unsigned long long>(frame.reset_after), expected_.size());
    frame_running_ = false;
    reset(3);

    FrameCase after = frame;
    after.name = "after reset";
    after.scene = SceneKind::Zero;
    frame_ = after;
    std::vector<hr::Detection> next = pick_detections(after);
    build_frame(after, next);
    size_t expected_records = expected_.size();
    for (uint32_t g = 0; g < kKeptBins / 16; g++) readable_cycle_[g] = cycle_;
    start_frame(after, va_bank_, antenna_bank_);
    frame_running_ = true;
    queue_write(3, 1 - va_bank_, 7, uint32_t(random_.bits(32)));
    queue_read(3, 1 - va_bank_, 7);
    offer_first_accesses();
    end_seen_ = 0;
    size_t record_base = records_;
    while (!pending_detections_.empty() || det_offered_) step();
    top_->cfar_done = 1;
    uint64_t guard = cycle_ + 200000;
    while (end_seen_ == 0 && cycle_ < guard) step();
    for (int i = 0; i < 64; i++) step();
    frame_running_ = false;
    drain_tables();
    checker_.check(end_seen_ == 1 && expected_.empty(), "%s: %zu records missing, %u end pulses",
                   after.name, expected_.size(), end_seen_);
    check_saturation(after.name);
    checker_.progress("%s: %zu records of %zu expected", after.name, records_ - record_base,
                      expected_records);
    write_all_banks();
  }

  // Abort in mid-traffic, answer every read still due, then check the engine stays quiet and idle
  // The tables keep their contents and stay open to APB through the abort.
  void run_abort_case(const FrameCase &frame) {
    setup_frame(frame);
    std::vector<hr::Detection> detections = pick_detections(frame);
    build_frame(frame, detections);
    for (uint32_t g = 0; g < kKeptBins / 16; g++) readable_cycle_[g] = cycle_;
    start_frame(frame, va_bank_, antenna_bank_);
    frame_running_ = true;
    uint64_t stop = cycle_ + frame.abort_after;
    while (cycle_ < stop) step();
    checker_.progress("%s: abort after %llu cycles with %zu read bursts and %zu records still due", frame.name,
                      static_cast<unsigned long long>(frame.abort_after), reads_.size(), expected_.size());
    aborts_with_reads_ += reads_.empty() ? 0 : 1;
    top_->abort_active = 1;
    const uint64_t abort_cycle = cycle_;
    uint64_t idle = kNever;
    while (cycle_ - abort_cycle < 100000 && (idle == kNever || !reads_.empty())) {
      step();
      if (idle == kNever && !top_->busy) idle = cycle_;
    }
    checker_.check(reads_.empty(), "%s: read beats still due after the abort", frame.name);
    checker_.check(idle != kNever && idle <= abort_cycle + kAbortIdleCycles,
                   "%s: busy fell %llu cycles after the abort", frame.name,
                   static_cast<unsigned long long>(idle == kNever ? 0 : idle - abort_cycle));
    checker_.progress("%s: idle %llu cycles after the abort, reads done %llu cycles after it", frame.name,
                      static_cast<unsigned long long>(idle - abort_cycle),
                      static_cast<unsigned long long>(cycle_ - abort_cycle));
    frame_running_ = false;
    drain_tables();
    // Hold the abort for at least three cycles, as the sequencer does
    for (uint64_t i = 2 + random_.below(6); i > 0; i--) {
      step();
      checker_.check(!top_->busy, "%s: busy again during the abort", frame.name);
    }
    expected_.clear();
    expected_commands_.clear();
    pending_detections_.clear();
    det_offered_ = false;
    top_->det_valid = 0;

    // Take a table read in one of the last three cycles of the abort
    // The read is answered three cycles after it is taken, so every one of these answers comes
    // after the abort has ended.
    const uint32_t before_end = uint32_t(aborts_run_ % 3);
    aborts_run_++;
    queue_read(3 + uint32_t(random_.below(2)), uint32_t(random_.below(2)), uint32_t(random_.below(kEntries)));
    offer_table_access();
    for (int guard = 0; guard < 16 && !top_->table_req_ready; guard++) step();
    checker_.check(top_->table_req_ready, "%s: table port closed during the abort", frame.name);
    for (uint32_t i = 0; i < before_end; i++) step();
    const uint64_t responses = table_responses_;
    top_->abort_active = 0;
    step();
    checker_.check(table_ops_.empty() && table_responses_ == responses && table_expect_.size() == 1,
                   "%s: table read not taken in the abort or answered within it", frame.name);
    for (int i = 0; i < 4; i++) {
      step();
      checker_.check(!top_->busy && !top_->rd_cmd_valid && !top_->record_valid && !top_->detections_end,
                     "%s: engine active after the abort", frame.name);
    }
    checker_.check(table_expect_.empty() && table_responses_ == responses + 1,
                   "%s: table read of the abort not answered after it", frame.name);
    const char *const positions[] = {"last", "second last", "third last"};
    checker_.progress("%s: table read taken in the %s cycle of the abort and answered after it", frame.name,
                      positions[before_end]);
  }

  // Offer the next table access at once, without the random gap of drive_tables
  void offer_table_access() {
    const TableOp &op = table_ops_.front();
    top_->table_req_table = op.table;
    top_->table_req_bank = op.bank;
    top_->table_req_write = op.write;
    top_->table_req_index = op.index;
    top_->table_req_data = op.data;
    top_->table_req_valid = 1;
    table_offered_ = true;
  }

  // Present a detection and a table request at once, so both wait through the first edge
  void offer_first_accesses() {
    const hr::Detection &det = pending_detections_.front();
    top_->det_range_bin = det.range_bin;
    top_->det_doppler_bin = det.doppler_bin;
    top_->det_snr = det.snr;
    pending_detections_.pop_front();
    det_offered_ = true;
    offer_table_access();
    settle();
    checker_.check(!top_->det_ready && !top_->table_req_ready,
                   "a port takes a transfer in the first cycle after reset");
  }

  // A frame without detections ends at once
  void run_empty_frame() {
    FrameCase frame = frame_;
    frame.name = "empty frame";
    frame_ = frame;
    start_frame(frame, va_bank_, antenna_bank_);
    frame_running_ = true;
    end_seen_ = 0;
    step();
    top_->cfar_done = 1;
    for (int i = 0; i < 32; i++) step();
    frame_running_ = false;
    checker_.check(end_seen_ == 1, "empty frame: %u end pulses, expected 1", end_seen_);
    checker_.progress("empty frame: end of detections seen");
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  uint64_t cycle_ = 0;
  FrameCase frame_{};
  hr::Descriptor desc_;
  hr::Tables tables_;
  uint32_t va_bank_ = 0;
  uint32_t antenna_bank_ = 0;
  uint64_t cube_base_ = 0;
  uint64_t spare_base_ = 0;
  bool frame_running_ = false;
  bool abort_input_q_ = false;
  std::array<uint64_t, kKeptBins / 16> readable_cycle_{};
  std::unordered_map<uint64_t, std::array<uint32_t, 8>> memory_;
  std::deque<ReadBurst> reads_;
  std::deque<std::tuple<uint64_t, uint32_t, uint32_t>> expected_commands_;
  std::deque<Expected> expected_;
  std::deque<hr::Detection> pending_detections_;
  std::deque<TableOp> table_ops_;
  std::deque<uint32_t> table_expect_;
  std::deque<std::string> table_names_;
  std::vector<uint64_t> done_cycle_;
  bool beat_offered_ = false;
  bool det_offered_ = false;
  bool table_offered_ = false;
  uint32_t end_seen_ = 0;
  uint64_t expected_saturation_ = 0;
  uint64_t saturation_seen_ = 0;
  uint64_t saturation_at_end_ = 0;
  uint32_t scaling_pattern_ = 0;
  std::array<uint64_t, kExponentClasses> exponent_classes_{};
  uint64_t detections_taken_ = 0;
  uint64_t table_responses_ = 0;
  size_t table_traffic_ = 0;
  uint64_t feed_reads_ = 0;
  size_t threshold_scenes_ = 0;
  uint64_t first_feed_cycle_ = 0;
  uint64_t last_feed_cycle_ = 0;
  size_t records_ = 0;
  size_t second_records_ = 0;
  uint64_t read_errors_ = 0;
  uint64_t aborts_with_reads_ = 0;
  uint64_t aborts_run_ = 0;
};

std::vector<FrameCase> cases() {
  constexpr uint32_t kLog2AzimuthMax = AZIMUTH_LEN_MAX == 128 ? 7 : 6;
  constexpr uint32_t kLog2DopplerMax = TX_MAX == 12 ? 8 : 6;
  constexpr uint32_t kTx = TX_MAX;
  std::vector<FrameCase> list = {
      // name, T, log2 D, log2 A, table, scene, detections, threshold, latency, grant, record
      // ready, detection gap, readable step, table traffic, measure, reset
      {"random T max A max", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 48, 40,
       20, 300, 0.6, 0.7, 0.5, 700, true, false, 0},
      {"random T3", 3, 5, 6, TableKind::Random, SceneKind::Noise, 48, 128, 10, 200, 0.8, 0.5, 0.3,
       0, true, false, 0},
      {"random T1 D max", 1, kLog2DopplerMax, 5, TableKind::Random, SceneKind::Noise, 48, 255, 1,
       60, 0.9, 0.8, 0.2, 0, false, false, 0},
      {"random A16", kTx > 5 ? 5 : kTx, 4, 4, TableKind::Random, SceneKind::Noise, 48, 16, 30, 120,
       0.5, 0.3, 0.6, 0, true, false, 0},
      {"two peaks A max", kTx > 8 ? 8 : kTx, 6, kLog2AzimuthMax, TableKind::Line,
       SceneKind::TwoTargets, 40, 32, 20, 250, 0.7, 0.6, 0.3, 0, false, false, 0},
      {"two peaks A16", 4, 5, 4, TableKind::Line, SceneKind::TwoTargets, 40, 24, 20, 100, 0.9, 0.9,
       0.2, 0, false, false, 0},
      {"two peaks 16 rows", kTx, 6, kLog2AzimuthMax, TableKind::SixteenRows, SceneKind::TwoTargets,
       32, 20, 20, 200, 0.8, 0.8, 0.1, 0, false, false, 0},
      {"sixteen rows", kTx, 7 > kLog2DopplerMax ? kLog2DopplerMax : 7, kLog2AzimuthMax,
       TableKind::SixteenRows, SceneKind::Noise, 40, 64, 20, 300, 0.7, 0.5, 0.2, 300, true, false,
       0},
      {"shared points", kTx > 6 ? 6 : kTx, 5, 6, TableKind::SharedPoints, SceneKind::Noise, 40, 100,
       10, 150, 0.8, 0.6, 0.2, 0, false, false, 0},
      {"A64 T2", 2, 4, 6, TableKind::Random, SceneKind::Noise, 40, 1, 1, 30, 1.0, 1.0, 0.0, 0,
       false, false, 0},
      {"record stalls", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 24, 64, 20,
       200, 0.8, 0.004, 0.0, 0, true, false, 0},
      {"record stalls A16", 2, 4, 4, TableKind::SharedPoints, SceneKind::Noise, 40, 64, 5, 40, 0.9,
       0.02, 0.0, 0, false, false, 0},
      {"small values", 2, 4, 4, TableKind::Line, SceneKind::Small, 64, 128, 5, 60, 0.9, 0.8, 0.2, 0,
       false, false, 0},
      {"small values 16 rows", 1, 5, 4, TableKind::SixteenRows, SceneKind::Small, 64, 64, 5, 60,
       0.9, 0.8, 0.2, 0, false, false, 0},
      {"second peak at threshold", 1, 4, 4, TableKind::Line, SceneKind::Threshold, 12, 128, 5, 60,
       0.9, 0.8, 0.2, 0, false, false, 0},
      {"block scaling edges", kTx, 6, kLog2AzimuthMax, TableKind::SixteenRows, SceneKind::Scaling, 60,
       64, 10, 120, 0.8, 0.7, 0.2, 0, false, false, 0},
      {"saturation counts", kTx, 5, kLog2AzimuthMax, TableKind::SixteenRows, SceneKind::Saturating,
       40, 64, 10, 120, 0.8, 0.7, 0.2, 0, false, false, 0},
      {"saturation counts T2 A16", 2, 4, 4, TableKind::SharedPoints, SceneKind::Saturating, 40, 32, 5,
       60, 0.9, 0.3, 0.2, 0, false, false, 0},
      {"throughput", kTx, 6, kLog2AzimuthMax, TableKind::SixteenRows, SceneKind::Noise, 96, 64, 300,
       600, 1.0, 1.0, 0.0, 0, false, true, 0},
      {"throughput four rows", kTx > 4 ? 4 : kTx, 6, kLog2AzimuthMax, TableKind::FourRows,
       SceneKind::Noise, 96, 64, 300, 600, 1.0, 1.0, 0.0, 0, false, true, 0, 0, 0.0,
       kHalfTargetCycles},
      {"upper rows", kTx > 4 ? 4 : kTx, 5, kLog2AzimuthMax, TableKind::UpperRows,
       SceneKind::TwoTargets, 40, 32, 20, 200, 0.8, 0.8, 0.2, 0, false, false, 0},
      {"upper rows A16", 2, 4, 4, TableKind::UpperRows, SceneKind::Noise, 40, 64, 5, 60, 0.9, 0.8,
       0.1, 0, false, false, 0},
      {"no channel enabled", 3, 4, 5, TableKind::Disabled, SceneKind::Noise, 24, 64, 5, 60, 0.9, 0.8,
       0.2, 0, false, false, 0},
      {"reset", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 24, 64, 20, 200, 0.8,
       0.7, 0.2, 0, false, false, 3000},
      {"random after reset", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 32, 64,
       20, 200, 0.8, 0.7, 0.2, 200, true, false, 0},
      // abort after, read error chance
      {"abort early", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 24, 64, 20, 200,
       0.8, 0.7, 0.2, 0, true, false, 0, 150, 0.0},
      {"random after abort", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 32, 64,
       20, 200, 0.8, 0.7, 0.2, 100, true, false, 0, 0, 0.0},
      {"abort mid", 3, 5, 6, TableKind::Random, SceneKind::Noise, 48, 128, 100, 400, 0.8, 0.3, 0.3,
       0, true, false, 0, 1500, 0.0},
      {"abort record stall", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 24, 64, 20,
       200, 0.8, 0.004, 0.0, 0, false, false, 0, 2500, 0.0},
      {"two peaks after abort", 4, 5, 4, TableKind::Line, SceneKind::TwoTargets, 40, 24, 20, 100, 0.9,
       0.9, 0.2, 0, false, false, 0, 0, 0.0},
      {"read errors", kTx, 6, kLog2AzimuthMax, TableKind::Random, SceneKind::Noise, 32, 64, 20, 200,
       0.8, 0.7, 0.2, 0, true, false, 0, 0, 0.1},
  };
  return list;
}

}  // namespace

// The stimulus seed is fixed, and +seed=N picks another one for exploration
int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 20263;
  const char *match = Verilated::commandArgsPlusMatch("seed=");
  if (match[0] != '\0') seed = std::strtoull(match + 6, nullptr, 10);
  std::printf("angle: stimulus seed %llu\n", static_cast<unsigned long long>(seed));
  Bench bench(seed);
  return bench.run(cases());
}
