// Runner of the control cases
#pragma once

#include <array>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "frame_plan.h"
#include "hr_unit.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

// Register map
constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegVersion = 0x0004;
constexpr uint16_t kRegCtrl = 0x0008;
constexpr uint16_t kRegStatus = 0x000C;
constexpr uint16_t kRegIrqStatus = 0x0010;
constexpr uint16_t kRegIrqEnable = 0x0014;
constexpr uint16_t kRegExpectedFrame = 0x0018;
constexpr uint16_t kRegStatusMask = 0x001C;
constexpr uint16_t kRegCubeA = 0x0020;
constexpr uint16_t kRegCubeB = 0x0028;
constexpr uint16_t kRegSpare = 0x0030;
constexpr uint16_t kRegWriteWeights = 0x0038;
constexpr uint16_t kRegReadWeights = 0x003C;
constexpr uint16_t kRegReserved = 0x0040;
constexpr uint16_t kRegRingProducer = 0x0044;
constexpr uint16_t kRegRingConsumer = 0x0048;
constexpr uint16_t kRegFrameNumber = 0x004C;
constexpr uint16_t kRegRawStatus = 0x0050;
constexpr uint16_t kRegSkewShift = 0x0520;
constexpr uint16_t kRegDescriptors = 0x0800;

constexpr uint16_t kCountBadHeader = 0x0100;
constexpr uint16_t kCountCrc = 0x0110;
constexpr uint16_t kCountLength = 0x0120;
constexpr uint16_t kCountGap = 0x0130;
constexpr uint16_t kCountLateDuplicate = 0x0140;
constexpr uint16_t kCountAlignerLate = 0x0150;
constexpr uint16_t kCountMissing = 0x0154;
constexpr uint16_t kCountChirpsClosed = 0x0158;
constexpr uint16_t kCountFramesDone = 0x015C;
constexpr uint16_t kCountFramesSkipped = 0x0160;
constexpr uint16_t kCountRangeSaturation = 0x0164;
constexpr uint16_t kCountDopplerSaturation = 0x0168;
constexpr uint16_t kCountListOverflow = 0x016C;
constexpr uint16_t kCountMemoryErrors = 0x0170;
constexpr uint16_t kCountFirst = 0x0100;
constexpr uint16_t kCountLast = 0x0170;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kStatusAbortDone = 1u << 0;
constexpr uint32_t kIrqFrameSkipped = 1u << 1;
constexpr uint32_t kIrqDescRefused = 1u << 2;
constexpr uint32_t kIrqAbortDone = 1u << 8;

// Frame index of a frame_start that must not start a frame
constexpr uint32_t kNoFrame = 0xFFFFFFFF;

// Bench of the control cases, which watches every cycle for the runner before a case's own handler
// The bench holds one cycle handler, and the abort sweeps install theirs through bench(), so this
// class takes their handler and runs it after the runner's watch.
class ControlBench : public Bench {
 public:
  ControlBench(hr_unit::Checker &checker, hr_unit::Random &random, VerilatedContext *context,
               std::function<void(uint64_t)> watch);

  void on_cycle(std::function<void(uint64_t)> handler) { handler_ = std::move(handler); }

 private:
  std::function<void(uint64_t)> watch_;
  std::function<void(uint64_t)> handler_;
};

class ControlRunner : public MemoryObserver {
 public:
  ControlRunner(const CaseSpec &spec, std::string scenes, hr_unit::Checker &checker, VerilatedContext *context);

  const CaseSpec &spec() const { return spec_; }
  hr_unit::Checker &checker() { return checker_; }
  ControlBench &bench() { return bench_; }
  FramePlan &plan(uint32_t index) { return *plans_[index]; }
  const hr::Tables &tables() const { return tables_; }
  uint32_t frames() const { return static_cast<uint32_t>(plans_.size()); }
  uint64_t cycle() const { return bench_.cycle(); }

  // Scenes and model results of every frame of the case
  bool prepare(const hr::Limits &limits);

  // Reset, identify the block and program the bases, the first frame number and the interrupt enables
  void start(uint32_t expected_frame, uint32_t irq_enable);
  void write_tables(uint32_t bank);
  void set_expected_frame(uint32_t number);
  void set_irq_enable(uint32_t bits);

  // Write a descriptor into the ring, checking that the ring takes it or refuses it
  void push(const uint32_t words[16], bool ring_full = false);
  void push(const hr::Descriptor &desc);
  void enable();

  // Schedule frame k under a frame number, or a frame_start that must not start a frame
  uint64_t send(uint32_t index, uint64_t start, uint32_t number);
  void pulse_frame_start(uint64_t cycle);

  // Clock with the interrupt handler running, until a condition holds
  void step();
  bool run_until(const std::function<bool()> &condition, uint64_t limit, const char *what);
  bool wait_done(uint32_t index, uint64_t limit);
  void run_for(uint64_t cycles);

  // Stop expecting a frame-done interrupt for a frame that the block dropped
  void drop_flight(uint32_t index);

  // Interrupt bits a case may raise besides those of its frames
  void allow_irq(uint32_t bits) { allowed_irq_ |= bits; }
  void set_auto_irq(bool on) { auto_irq_ = on; }

  // Require MEM_ERROR with FRAME_DONE exactly for the frames that own an error response
  void set_exact_memory_error(bool on) { exact_memory_error_ = on; }
  uint32_t read_irq();

  // Abort, returning the cycle of ABORT_DONE, with the counters read first unless a snapshot was taken
  void snapshot();
  void begin_abort();
  uint64_t finish_abort(uint64_t bound, bool second_write, bool start_during);

  // Reset in mid-traffic with the memory and link models reset alongside
  void reset_block(uint32_t cycles);

  // Checks at the end of a frame or a case
  std::array<uint32_t, 64> expected_stats(uint32_t index, const std::array<uint32_t, 4> &memory_errors) const;
  void check_stats(uint32_t index, const std::array<uint32_t, 4> &memory_errors);
  void check_counters(const std::vector<uint32_t> &done, uint32_t skipped, bool port_counters);
  void check_status(uint32_t mask, uint32_t expected, const char *when);

  int finish() { return checker_.finish(); }

  // Error responses of the Doppler, angle and report IDs, charged to the frame in post at their return
  std::array<uint32_t, 4> post_errors(uint32_t index) const { return post_errors_[index]; }

  // Traffic state for the reset and abort cases
  bool write_burst_partial();
  uint64_t beats_issued(uint32_t id) const { return beats_issued_[id % 16]; }
  uint64_t beats_answered(uint32_t id) const { return beats_answered_[id % 16]; }
  uint64_t reads_issued(uint32_t id) const { return reads_issued_[id % 16]; }
  uint32_t writes_at(uint64_t address) const {
    const auto found = writes_at_.find(address);
    return found == writes_at_.end() ? 0 : found->second;
  }

  void write_issued(const Burst &burst, uint64_t cycle) override;
  void write_completed(const Burst &burst, uint64_t cycle) override;
  void read_issued(const Burst &burst, uint64_t cycle) override;
  void read_completed(const Burst &burst, uint64_t cycle) override;

 private:
  struct Flight {
    uint32_t index = 0;
    uint32_t seen = 0;
    bool dropped = false;
    bool done = false;
  };

  void handle_frame_done();
  void note_irq(uint32_t status);
  void abort_cycle_checks();
  void watch_requests(uint64_t cycle);
  void charge_error(const Burst &burst);

  const CaseSpec &spec_;
  std::string scenes_;
  hr_unit::Checker &checker_;
  hr_unit::Random random_;
  ControlBench bench_;
  hr::Tables tables_;
  std::vector<std::unique_ptr<FramePlan>> plans_;
  std::vector<Flight> flights_;
  std::vector<std::array<uint32_t, 4>> post_errors_;
  const hr::Descriptor *bank_desc_[2] = {nullptr, nullptr};
  uint32_t producer_ = 0;
  uint32_t frames_done_ = 0;
  uint32_t allowed_irq_ = 0;
  bool auto_irq_ = true;
  bool exact_memory_error_ = false;
  bool error_pin_ = false;

  // Abort window
  bool aborting_ = false;
  uint64_t abort_cycle_ = 0;
  bool aw_waiting_ = false;
  bool ar_waiting_ = false;
  uint64_t aw_raised_ = 0;
  uint64_t ar_raised_ = 0;
  uint64_t w_beats_by_grace_ = 0;
  uint64_t last_response_ = 0;
  bool tready_reported_ = false;
  bool frame_done_reported_ = false;
  std::vector<uint32_t> counters_before_;
  uint32_t number_before_ = 0;
  uint32_t done_before_ = 0;
  uint32_t skipped_before_ = 0;
  bool snapshot_taken_ = false;
  uint32_t irq_enable_ = 0;

  // Write bursts issued per start address, and W beats against the AW bursts issued
  std::map<uint64_t, uint32_t> writes_at_;
  std::array<uint64_t, 16> beats_issued_{};
  std::array<uint64_t, 16> beats_answered_{};
  std::array<uint64_t, 16> reads_issued_{};
  std::deque<uint64_t> burst_ends_;
  uint64_t aw_beats_ = 0;
  uint64_t aw_base_ = 0;
};

}  // namespace top_tb
