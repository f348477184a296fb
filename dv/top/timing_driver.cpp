// Radar timing pulses
#include "timing_driver.h"

namespace top_tb {

std::vector<PulseEvent> TimingDriver::drive(Vtb &top, uint64_t cycle) {
  std::vector<PulseEvent> fired;
  top.frame_start = 0;
  top.chirp_trigger = 0;
  while (!events_.empty() && events_.begin()->first <= cycle) {
    const PulseEvent event = events_.begin()->second;
    events_.erase(events_.begin());
    if (event.kind == Pulse::kFrameStart) {
      top.frame_start = 1;
    } else {
      top.chirp_trigger = 1;
    }
    fired.push_back(event);
  }
  return fired;
}

}  // namespace top_tb
