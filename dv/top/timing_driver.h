// Radar timing pulses
#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "Vtb.h"

namespace top_tb {

enum class Pulse { kFrameStart, kChirpTrigger };

struct PulseEvent {
  Pulse kind = Pulse::kChirpTrigger;
  uint32_t frame = 0;
  uint32_t chirp = 0;
};

class TimingDriver {
 public:
  void schedule(uint64_t cycle, const PulseEvent &event) { events_.emplace(cycle, event); }

  // Drive this cycle's pulses and return them
  std::vector<PulseEvent> drive(Vtb &top, uint64_t cycle);

  bool idle() const { return events_.empty(); }
  void clear() { events_.clear(); }

 private:
  std::multimap<uint64_t, PulseEvent> events_;
};

}  // namespace top_tb
