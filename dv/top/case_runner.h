// Run of one top-level case
#pragma once

#include <memory>
#include <string>
#include <vector>

#include "frame_plan.h"
#include "hr_unit.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

class CaseRunner {
 public:
  CaseRunner(const CaseSpec &spec, std::string scenes, hr_unit::Checker &checker, VerilatedContext *context);
  int run();

 private:
  bool plan();
  void configure();
  void schedule();
  void wait_frames();
  void handle_frame_done();
  void handle_error_rise();
  void note_status(uint32_t status);
  void drain();
  void check_counters();
  void check_latency();

  const CaseSpec &spec_;
  std::string scenes_;
  hr_unit::Checker &checker_;
  hr_unit::Random random_;
  Bench bench_;
  hr::Limits limits_;
  hr::Tables tables_;
  std::vector<std::unique_ptr<FramePlan>> plans_;
  std::vector<uint32_t> seen_irq_;
  std::vector<uint8_t> irq_checked_;
  std::vector<uint64_t> last_trigger_;
  uint32_t frames_handled_ = 0;
  uint32_t producer_ = 0;
};

}  // namespace top_tb
