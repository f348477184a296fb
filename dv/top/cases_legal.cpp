// Legal input at the edges of the bound checkers
#include <cstdint>
#include <string>
#include <vector>

#include "test_case.h"

namespace top_tb {

namespace {

// Frame of T D = 1,024 chirps whose triggers stop after chirp 2, so that the frame-end timer closes the rest
FrameSpec timer_frame(uint32_t tx_count, uint32_t log2_doppler, uint32_t index) {
  constexpr uint32_t kTriggered = 3;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 4, 16, tx_slots(tx_count), log2_doppler, 4, index);
  frame.trigger_period = 800;
  frame.triggers = kTriggered;
  frame.desc.frame_timeout = 4 * frame.trigger_period;
  for (uint32_t chirp = kTriggered; chirp < frame.desc.chirps(); ++chirp) {
    for (uint32_t mmic = 0; mmic < 4; ++mmic) frame.faults.push_back({chirp, mmic, Fault::kDrop});
  }
  return frame;
}

// Two frames of 1,024 chirps (T 4, D 256, then T 8, D 128), each with three chirps sent
CaseSpec timer_close_1024() {
  CaseSpec spec;
  spec.name = "timer-close-1024";
  spec.seed = 601;
  spec.cycle_limit = 1'000'000;
  FrameSpec first = timer_frame(4, 8, 0);
  FrameSpec second = timer_frame(8, 7, 1);
  second.bank = 1;

  // Start the second frame after the first frame's timer has expired, so that the timer and not the opening of
  // the second frame closes chirps 3 to 1,023
  second.start_after_previous = first.desc.frame_timeout + 200;
  spec.frames = {first, second};
  spec.min_detections = 0;
  spec.check_port_counters = true;
  spec.check_observe = true;
  return spec;
}

}  // namespace

std::vector<std::string> legal_case_names() { return {"timer-close-1024"}; }

bool find_legal_case(const std::string &name, CaseSpec *spec) {
  if (name == "timer-close-1024") *spec = timer_close_1024();
  else return false;
  return true;
}

}  // namespace top_tb
