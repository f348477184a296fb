// Port and register rules of the interface
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>

#include "Vtb.h"
#include "axi_memory.h"
#include "hr_unit.h"

namespace top_tb {

class Bench;

// Write slots of the post class and the W beats queued ahead of each AW
class WriteRules : public MemoryObserver {
 public:
  explicit WriteRules(hr_unit::Checker &checker) : checker_(checker) {}

  // INGEST_SLOTS as written to MEM_RESERVED, where a value above 31 counts as 31
  void set_ingest_slots(uint32_t slots) { post_limit_ = 32 - std::min<uint32_t>(slots, 31); }

  // Forget every transaction, as a reset does, and return to the reset value of MEM_RESERVED
  void reset();

  // Take the W beat of this cycle, after the memory has sampled the AW of the cycle
  void sample(const Vtb &top);

  uint32_t post_peak() const { return post_peak_; }

  void write_issued(const Burst &burst, uint64_t cycle) override;
  void write_completed(const Burst &burst, uint64_t cycle) override;
  void read_issued(const Burst &burst, uint64_t cycle) override {
    (void)burst;
    (void)cycle;
  }
  void read_completed(const Burst &burst, uint64_t cycle) override {
    (void)burst;
    (void)cycle;
  }

 private:
  static constexpr uint32_t kIngestSlotsReset = 14;

  hr_unit::Checker &checker_;
  uint32_t post_limit_ = 32 - kIngestSlotsReset;
  uint32_t post_outstanding_ = 0;
  uint32_t post_peak_ = 0;
  std::deque<uint32_t> beats_left_;
  uint64_t leading_beats_ = 0;
};

// Reserved bits, byte strobes, refused addresses and read-only registers, with the block idle after reset
void check_register_map(Bench &bench, hr_unit::Checker &checker);

// MEM_ERROR, LIST_OVERFLOW, FRAGMENT_MISSING and SATURATION are set only in the cycle that sets FRAME_DONE, so a
// read of IRQ_STATUS that shows one of them also shows FRAME_DONE until both are cleared
void check_frame_done_bits(uint32_t status, uint64_t cycle, hr_unit::Checker &checker);

// Logs, log pointers and skew histograms at zero, as after a reset
void check_observe_cleared(Bench &bench, hr_unit::Checker &checker, const char *when);

}  // namespace top_tb
