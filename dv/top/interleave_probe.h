// Read interleaving probe
#pragma once

#include <cstdint>

#include "test_case.h"

namespace top_tb {

// Count the cycles in which Doppler and angle reads are outstanding together, and require at least
// min_beats read beats interleaved into another ID's burst
class InterleaveProbe : public Probe {
 public:
  explicit InterleaveProbe(uint64_t min_beats) : min_beats_(min_beats) {}
  void cycle(Bench &bench, uint64_t cycle) override;
  void finish(Bench &bench, hr_unit::Checker &checker) override;

 private:
  uint64_t min_beats_;
  uint64_t outstanding_[4] = {};
  uint64_t both_ = 0;
  uint64_t stretch_ = 0;
  uint64_t longest_ = 0;
};

}  // namespace top_tb
