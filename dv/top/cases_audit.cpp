// Top-level cases of the header checks and the descriptor limits
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "control_runner.h"
#include "interleave_probe.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint64_t kAbortBound = 2048;
constexpr uint32_t kStatusOwnership = 0x37F6;

// Count of the stray responses that the block took, which must not be zero for the case to mean anything
class StrayProbe : public Probe {
 public:
  void finish(Bench &bench, hr_unit::Checker &checker) override {
    const uint64_t taken = bench.memory().stray_responses();
    checker.progress("%llu responses on IDs with nothing outstanding taken by the block", static_cast<ull>(taken));
    checker.check(taken > 0, "the block took no stray response, so the case did not try one");
  }
};

// One fragment of each header fault, and two with a status bit that the case's STATUS_MASK leaves out. The second
// frame starts while the first one's context is open, with its first chirp_trigger in the cycle of its frame_start,
// so that chirp 0 passes the trigger-count check only when that trigger counts for the new frame.
CaseSpec header_checks() {
  CaseSpec spec;
  spec.name = "header-checks";
  spec.seed = 131;
  spec.cycle_limit = 400'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 6, 32, {0, 1}, 4, 4, 0);
  frame.trigger_period = 800;
  frame.faults = {
      {2, 0, Fault::kBadTx},         {5, 1, Fault::kBadSamples},  {8, 2, Fault::kBadChirp},
      {11, 3, Fault::kUntriggered},  {14, 0, Fault::kBadFrame},   {17, 1, Fault::kMaskedStatus},
      {20, 2, Fault::kBadStatus},    {23, 3, Fault::kBadTx},      {26, 0, Fault::kMaskedStatus},
      {29, 1, Fault::kUntriggered},
  };
  FrameSpec second;
  second.desc = make_descriptor(kCaseFamily, 6, 32, {0, 1}, 4, 4, 1);
  second.trigger_period = 800;
  second.first_trigger = 0;
  second.start_after_previous = 30;
  second.faults = {{3, 2, Fault::kMaskedStatus}, {6, 3, Fault::kBadTx}};
  spec.frames = {frame, second};
  spec.status_mask = 0xFB;
  spec.skew = {0, 30, 60, 90};
  spec.check_port_counters = true;
  spec.check_observe = true;
  return spec;
}

// The header-checks frame with the memory of the backpressure case, which also answers on IDs with nothing
// outstanding. The block must drop those responses, so the frame stays bit-exact and the memory-error counter
// counts only the errors of real transactions.
CaseSpec stray_responses() {
  CaseSpec spec = header_checks();
  spec.name = "stray-responses";
  spec.seed = 133;
  spec.frames.resize(1);
  spec.frames[0].faults.clear();
  spec.status_mask = 0xFF;
  spec.memory.read_latency = 144;
  spec.memory.write_latency = 144;
  spec.memory.aw_ready = 0.5;
  spec.memory.w_grant = 0.5;
  spec.memory.b_offer = 0.5;
  spec.memory.ar_ready = 0.5;
  spec.memory.r_grant = 0.5;
  spec.memory.reorder = true;
  spec.memory.stray = 0.02;
  spec.check_port_counters = false;
  spec.probe = std::make_shared<StrayProbe>();
  return spec;
}

// Sixteen targets over the first four of eight range groups, so that their gathers meet the tile reads of the last
// groups. A long read latency keeps reads of both IDs waiting together, and the memory interleaves their beats.
CaseSpec read_interleave() {
  CaseSpec spec;
  spec.name = "read-interleave";
  spec.seed = 134;
  spec.cycle_limit = 400'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 7, 128, {0}, 4, 4, 0);
  frame.trigger_period = 1300;
  spec.frames = {frame};
  spec.memory.read_latency = 300;
  spec.memory.r_grant = 0.5;
  spec.memory.reorder = true;
  spec.memory.interleave = true;
  spec.min_detections = 8;
  spec.check_observe = true;
  spec.probe = std::make_shared<InterleaveProbe>(1);
  return spec;
}

// A field beyond its limit, or every field at its edge
struct LimitProbe {
  const char *name;
  std::function<void(hr::Descriptor &)> change;
};

void set_sizes(hr::Descriptor &desc, uint32_t tx_count, uint32_t log2_doppler, uint32_t log2_samples,
               uint32_t kept_bins) {
  desc.tx_count = tx_count;
  desc.log2_doppler = log2_doppler;
  desc.log2_samples = log2_samples;
  desc.kept_bins = kept_bins;
  for (uint32_t p = 0; p < 12; ++p) desc.tx_sequence[p] = p < tx_count ? p % 12 : 0;
}

std::vector<LimitProbe> refused_probes() {
  return {
      {"T of 0", [](hr::Descriptor &d) { d.tx_count = 0; }},
      {"T of 13", [](hr::Descriptor &d) { d.tx_count = 13; }},
      {"log2 D of 3", [](hr::Descriptor &d) { d.log2_doppler = 3; }},
      {"log2 D of 9", [](hr::Descriptor &d) { d.log2_doppler = 9; }},
      {"log2 N of 3", [](hr::Descriptor &d) { d.log2_samples = 3; }},
      {"log2 N of 11", [](hr::Descriptor &d) { d.log2_samples = 11; }},
      {"K of 0", [](hr::Descriptor &d) { d.kept_bins = 0; }},
      {"K above N", [](hr::Descriptor &d) { d.kept_bins = d.samples() + 16; }},
      {"K of 528", [](hr::Descriptor &d) { set_sizes(d, 1, 4, 10, 528); }},
      {"K D of 131,072", [](hr::Descriptor &d) { set_sizes(d, 4, 8, 10, 512); }},
      {"TX index 12 in slot 1", [](hr::Descriptor &d) { d.tx_sequence[1] = 12; }},
      {"RANGE_SHIFT of 9", [](hr::Descriptor &d) { d.range_shift = 9; }},
      {"DOPPLER_SHIFT of 9", [](hr::Descriptor &d) { d.doppler_shift = 9; }},
      {"C of 0", [](hr::Descriptor &d) { d.list_capacity = 0; }},
      {"C of 4,097", [](hr::Descriptor &d) { d.list_capacity = 4097; }},
      {"RAW_COUNT of 17", [](hr::Descriptor &d) { d.raw_count = 17; }},
      {"RAW_FIRST + RAW_COUNT above T D",
       [](hr::Descriptor &d) {
         d.raw_first = d.chirps() - 12;
         d.raw_count = 13;
       }},
      {"frame-end timeout of 0", [](hr::Descriptor &d) { d.frame_timeout = 0; }},
      {"ADC_LEVEL of 0", [](hr::Descriptor &d) { d.adc_level = 0; }},
      {"ADC_LEVEL of 32,769", [](hr::Descriptor &d) { d.adc_level = 32769; }},
      {"GR of 17", [](hr::Descriptor &d) { d.guard_range = 17; }},
      {"TR of 0", [](hr::Descriptor &d) { d.train_range = 0; }},
      {"TR of 17", [](hr::Descriptor &d) { d.train_range = 17; }},
      {"RANK of 0", [](hr::Descriptor &d) { d.rank = 0; }},
      {"RANK of 2 TR + 1", [](hr::Descriptor &d) { d.rank = 2 * d.train_range + 1; }},
      {"TD_LOG2 of 5",
       [](hr::Descriptor &d) {
         set_sizes(d, 2, 7, 6, 32);
         d.guard_doppler = 0;
         d.train_doppler_log2 = 5;
       }},
      {"GD + 2**TD_LOG2 at D / 2",
       [](hr::Descriptor &d) {
         d.guard_doppler = d.doppler() / 2 - 4;
         d.train_doppler_log2 = 2;
       }},
      {"log2 A of 3", [](hr::Descriptor &d) { d.log2_azimuth = 3; }},
      {"log2 A of 8", [](hr::Descriptor &d) { d.log2_azimuth = 8; }},
      {"AZ_SHIFT of 9", [](hr::Descriptor &d) { d.az_shift = 9; }},
      {"EL_SHIFT of 9", [](hr::Descriptor &d) { d.el_shift = 9; }},
  };
}

std::vector<LimitProbe> edge_probes() {
  return {
      {"largest T, N, K, C and shifts",
       [](hr::Descriptor &d) {
         set_sizes(d, 12, 6, 10, 512);
         d.range_shift = 8;
         d.doppler_shift = 8;
         d.map_shift = 31;
         d.list_capacity = 4096;
         d.raw_address = 0x1'0C00'0000;
         d.raw_first = d.chirps() - 16;
         d.raw_count = 16;
         d.chirp_timeout = 1;
         d.adc_level = 32768;
         d.guard_range = 16;
         d.train_range = 16;
         d.rank = 32;
         d.guard_doppler = 7;
         d.train_doppler_log2 = 4;
         d.log2_azimuth = 7;
         d.az_shift = 8;
         d.el_shift = 8;
       }},
      {"smallest sizes, C and ADC_LEVEL",
       [](hr::Descriptor &d) {
         set_sizes(d, 1, 4, 4, 16);
         d.list_capacity = 1;
         d.raw_address = 0x1'0C00'0000;
         d.raw_first = 0;
         d.raw_count = 16;
         d.adc_level = 1;
         d.guard_range = 0;
         d.train_range = 1;
         d.rank = 2;
         d.guard_doppler = 3;
         d.train_doppler_log2 = 2;
         d.log2_azimuth = 4;
       }},
      {"T D of 1,024 and K D of 65,536",
       [](hr::Descriptor &d) {
         set_sizes(d, 4, 8, 8, 256);
         for (uint32_t p = 0; p < 4; ++p) d.tx_sequence[p] = 8 + p;
         d.raw_address = 0x1'0C00'0000;
         d.raw_first = d.chirps() - 1;
         d.raw_count = 1;
         d.rank = 1;
       }},
  };
}

// Every descriptor beyond one limit is refused, and one with every field at its edge is loaded
void desc_limits_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  const uint32_t first = 0x0A00;
  runner.start(first, kIrqAll);
  runner.allow_irq(kIrqFrameSkipped | kIrqDescRefused | kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();
  const hr::Descriptor base = runner.plan(0).desc;
  checker.check(hr::descriptor_valid(base, hr::Limits{}), "base descriptor breaks a limit");

  // Refused one at a time, each taking a frame number and counting as skipped
  uint32_t number = first;
  uint32_t skipped = 0;
  for (const LimitProbe &probe : refused_probes()) {
    hr::Descriptor desc = base;
    probe.change(desc);
    uint32_t words[16];
    hr::encode_descriptor(desc, words);
    checker.check(!hr::descriptor_valid(hr::decode_descriptor(words), hr::Limits{}), "the model takes %s",
                  probe.name);
    runner.push(words);
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    const uint32_t status = bench.apb_read(kRegIrqStatus);
    checker.check(status == kIrqDescRefused, "descriptor with %s: IRQ_STATUS 0x%03x, expected DESC_REFUSED alone",
                  probe.name, status);
    bench.apb_write(kRegIrqStatus, status);
    ++skipped;
    const uint32_t got = bench.apb_read(kRegFrameNumber) & 0xFFFF;
    checker.check(got == number, "descriptor with %s: FRAME_NUMBER 0x%04x, expected 0x%04x", probe.name, got,
                  number);
    ++number;
    runner.check_status(kStatusOwnership, 0, "after a refused descriptor");
    checker.progress("descriptor with %s refused", probe.name);
  }
  const uint32_t skip_count = bench.apb_read(kCountFramesSkipped);
  checker.check(skip_count == skipped, "frames-skipped counter %u after %u refused descriptors", skip_count, skipped);

  // Loaded at every edge, then aborted, so that the next one is numbered from EXPECTED_FRAME again
  for (const LimitProbe &probe : edge_probes()) {
    hr::Descriptor desc = base;
    probe.change(desc);
    uint32_t words[16];
    hr::encode_descriptor(desc, words);
    checker.check(hr::descriptor_valid(hr::decode_descriptor(words), hr::Limits{}), "the model refuses %s",
                  probe.name);
    runner.push(words);
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    const uint32_t status = bench.apb_read(kRegIrqStatus);
    checker.check(status == 0, "descriptor with %s: IRQ_STATUS 0x%03x, expected nothing", probe.name, status);
    const uint32_t got = bench.apb_read(kRegFrameNumber) & 0xFFFF;
    checker.check(got == number, "descriptor with %s: FRAME_NUMBER 0x%04x, expected 0x%04x", probe.name, got,
                  number);
    runner.check_status(0x07F6, (1u << 1) | (1u << 4), "with the edge descriptor loaded into buffer A");
    checker.progress("descriptor with %s loaded", probe.name);
    runner.begin_abort();
    runner.finish_abort(kAbortBound, false, false);
    number = first;
  }
  checker.check(bench.apb_read(kCountFramesSkipped) == skipped, "frames-skipped counter moved for a loaded frame");
  checker.check(bench.apb_read(kCountFramesDone) == 0, "frames-done counter moved without a frame");
}

CaseSpec desc_limits() {
  CaseSpec spec;
  spec.name = "desc-limits";
  spec.seed = 132;
  spec.cycle_limit = 200'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 6, 32, {0, 1}, 4, 4, 0);
  spec.frames = {frame};
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (runner.prepare(hr::Limits{})) desc_limits_flow(runner);
    return runner.finish();
  };
  return spec;
}

}  // namespace

std::vector<std::string> audit_case_names() {
  return {"header-checks", "desc-limits", "stray-responses", "read-interleave"};
}

bool find_audit_case(const std::string &name, CaseSpec *spec) {
  if (name == "header-checks") {
    *spec = header_checks();
  } else if (name == "desc-limits") {
    *spec = desc_limits();
  } else if (name == "stray-responses") {
    *spec = stray_responses();
  } else if (name == "read-interleave") {
    *spec = read_interleave();
  } else {
    return false;
  }
  return true;
}

}  // namespace top_tb
