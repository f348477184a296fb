// Read interleaving probe
#include "interleave_probe.h"

#include <algorithm>

#include "frame_tracker.h"
#include "top_bench.h"

namespace top_tb {

using ull = unsigned long long;

void InterleaveProbe::cycle(Bench &bench, uint64_t cycle) {
  (void)cycle;
  const Vtb &top = bench.top();
  if (top.m_axi_arvalid && top.m_axi_arready) ++outstanding_[top.m_axi_arid & 3];
  if (top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rlast && outstanding_[top.m_axi_rid & 3] > 0) {
    --outstanding_[top.m_axi_rid & 3];
  }
  if (outstanding_[kIdDoppler] > 0 && outstanding_[kIdAngle] > 0) {
    ++both_;
    ++stretch_;
    longest_ = std::max(longest_, stretch_);
  } else {
    stretch_ = 0;
  }
}

void InterleaveProbe::finish(Bench &bench, hr_unit::Checker &checker) {
  const uint64_t beats = bench.memory().interleaved_beats();
  checker.progress("%llu cycles with Doppler and angle reads outstanding together, the longest stretch %llu "
                   "cycles; %llu of %llu read beats interleaved with another ID's burst",
                   static_cast<ull>(both_), static_cast<ull>(longest_), static_cast<ull>(beats),
                   static_cast<ull>(bench.memory().read_beats()));
  checker.check(beats >= min_beats_, "%llu read beats interleaved, fewer than %llu", static_cast<ull>(beats),
                static_cast<ull>(min_beats_));
}

}  // namespace top_tb
