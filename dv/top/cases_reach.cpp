// Top-level cases of the cover points no other case reaches
#include <string>
#include <vector>

#include "control_runner.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

constexpr uint64_t kFrameLimit = 600'000;

hr::Limits reduced_limits() {
  hr::Limits limits;
  limits.range_len_max = 256;
  limits.kept_bins_max = 128;
  limits.doppler_len_max = 64;
  limits.tx_max = 4;
  limits.azimuth_len_max = 64;
  limits.map_cells_max = 8192;
  limits.list_records_max = 1024;
  return limits;
}

// Two frames at the reduced build's largest D, the first at its largest K and the second at its largest T, which
// the full build forbids with its largest D. One frame with both would take four times the ingest. The trigger
// periods follow the readout of 16 RX at two samples a cycle.
CaseSpec reduced_corners() {
  CaseSpec spec;
  spec.name = "reduced-corners";
  spec.seed = 401;
  spec.cycle_limit = 1'000'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    const hr::Limits limits = reduced_limits();
    if (!runner.prepare(limits)) return runner.finish();

    // Check that the descriptors sit on the limits of the reduced build
    const hr::Descriptor &kept = runner.plan(0).desc;
    const hr::Descriptor &slots = runner.plan(1).desc;
    checker.check(kept.kept_bins == limits.kept_bins_max && kept.doppler() == limits.doppler_len_max &&
                      kept.kept_bins * kept.doppler() == limits.map_cells_max,
                  "frame 0 is not at the largest K and D of the reduced build");
    checker.check(slots.tx_count == limits.tx_max && slots.doppler() == limits.doppler_len_max &&
                      slots.log2_azimuth == 6,
                  "frame 1 is not at the largest T, D and A of the reduced build");

    // Run both frames and compare them with the model
    runner.start(0x0700, kIrqAll);
    runner.write_tables(0);
    runner.write_tables(1);
    runner.push(kept);
    runner.push(slots);
    runner.enable();
    const uint64_t last = runner.send(0, runner.cycle() + 10, 0x0700);
    runner.send(1, last + 2000, 0x0701);
    runner.wait_done(0, kFrameLimit);
    runner.wait_done(1, kFrameLimit);
    runner.check_stats(0, {0, 0, 0, 0});
    runner.check_stats(1, {0, 0, 0, 0});
    runner.check_counters({0, 1}, 0, true);
    runner.check_status(0xFFFFFFFF, 0, "after the last frame");
    return runner.finish();
  };
  FrameSpec kept;
  kept.desc = make_descriptor(kControlFamily, 7, 128, tx_slots(1), 6, 4, 0);
  kept.trigger_period = 1100;
  FrameSpec slots;
  slots.desc = make_descriptor(kControlFamily, 4, 16, tx_slots(4), 6, 6, 1);
  slots.desc.list_capacity = 1024;
  slots.bank = 1;
  slots.trigger_period = 300;
  spec.frames = {kept, slots};
  spec.memory.read_latency = 40;
  spec.memory.write_latency = 40;
  spec.memory.reorder = true;
  return spec;
}

// Every AW and W refused for 20,000 cycles in mid-ingest with a raw capture running, again in the Doppler pass and
// for 5,000 cycles from the first report write, so that the memory port's write buffers fill behind each writer
CaseSpec write_hold() {
  CaseSpec spec;
  spec.name = "write-hold";
  spec.seed = 402;
  spec.cycle_limit = 600'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (!runner.prepare(hr::Limits{})) return runner.finish();
    Bench &bench = runner.bench();
    FrameTracker &tracker = bench.tracker();
    runner.start(0x0900, kIrqAll);
    runner.allow_irq(kIrqRawIncomplete);
    runner.write_tables(0);
    runner.push(runner.plan(0).desc);
    runner.enable();
    runner.send(0, runner.cycle() + 10, 0x0900);

    // Hold the writes once the capture has begun
    const uint64_t capture = runner.cycle() + 40 + 9 * own.frames[0].trigger_period;
    runner.run_until([&runner, capture] { return runner.cycle() >= capture; }, kFrameLimit, "the capture");
    checker.progress("writes held from cycle %llu", static_cast<unsigned long long>(runner.cycle()));
    bench.memory().hold_writes(true);
    runner.run_for(20'000);
    bench.memory().hold_writes(false);

    // Hold them again in the Doppler pass
    runner.run_until([&tracker] { return tracker.in_post(0); }, kFrameLimit, "the post stage");
    runner.run_for(500);
    checker.progress("writes held from cycle %llu", static_cast<unsigned long long>(runner.cycle()));
    bench.memory().hold_writes(true);
    runner.run_for(20'000);
    bench.memory().hold_writes(false);

    // Hold them a third time from the first report write, so that the report writer's commands wait
    runner.run_until([&runner] { return runner.beats_issued(kIdReport) > 0; }, kFrameLimit, "a report write");
    checker.progress("writes held from cycle %llu", static_cast<unsigned long long>(runner.cycle()));
    bench.memory().hold_writes(true);
    runner.run_for(5'000);
    bench.memory().hold_writes(false);

    runner.wait_done(0, kFrameLimit);
    runner.check_stats(0, {0, 0, 0, 0});
    runner.check_counters({0}, 0, true);
    return runner.finish();
  };
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 6, 32, tx_slots(2), 4, 4, 0);
  frame.desc.raw_address = 0x1'0C00'0000;
  frame.desc.raw_first = 8;
  frame.desc.raw_count = 16;
  frame.trigger_period = 400;
  spec.frames = {frame};
  spec.min_detections = 1;
  return spec;
}

}  // namespace

std::vector<std::string> reach_case_names() { return {"reduced-corners", "write-hold"}; }

bool find_reach_case(const std::string &name, CaseSpec *spec) {
  if (name == "reduced-corners") {
    *spec = reduced_corners();
  } else if (name == "write-hold") {
    *spec = write_hold();
  } else {
    return false;
  }
  return true;
}

}  // namespace top_tb
