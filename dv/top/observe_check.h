// Statistics block, logs, histograms and capture status against the model
#pragma once

#include <cstdint>
#include <memory>
#include <vector>

#include "frame_plan.h"
#include "hr_unit.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

constexpr uint16_t kRegRawStatus = 0x0050;
constexpr uint16_t kRegSkewShift = 0x0520;
constexpr uint32_t kSkewShiftReset = 4;

// Read everything back once the run has drained and compare it with the model of the port events
void check_observe(Bench &bench, const std::vector<std::unique_ptr<FramePlan>> &plans, const CaseSpec &spec,
                   hr_unit::Checker &checker);

}  // namespace top_tb
