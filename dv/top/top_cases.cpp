// Top-level test cases
#include <cmath>

#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

FrameSpec small_frame(uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 6, 32, {0, 1}, 4, 4, index);
  frame.trigger_period = 800;
  return frame;
}

MemoryConfig busy_memory() {
  MemoryConfig memory;
  memory.read_latency = 144;
  memory.write_latency = 144;
  memory.aw_ready = 0.5;
  memory.w_grant = 0.5;
  memory.b_offer = 0.5;
  memory.ar_ready = 0.5;
  memory.r_grant = 0.5;
  memory.reorder = true;
  return memory;
}

CaseSpec smoke() {
  CaseSpec spec;
  spec.name = "smoke";
  spec.seed = 101;
  spec.cycle_limit = 300'000;
  spec.frames = {small_frame(0)};
  spec.check_observe = true;
  return spec;
}

CaseSpec backpressure() {
  CaseSpec spec;
  spec.name = "backpressure";
  spec.seed = 102;
  spec.cycle_limit = 600'000;
  spec.frames = {small_frame(0)};
  spec.memory = busy_memory();
  spec.link.stall = 0.3;
  spec.link.stall_max = 6;
  spec.skew = {0, 25, 60, 110};
  spec.jitter = 20;
  spec.check_observe = true;
  return spec;
}

// One TX and 64 Doppler bins, the last chirp late and its rows held back in the memory
CaseSpec review_1() {
  CaseSpec spec;
  spec.name = "review-1";
  spec.seed = 103;
  spec.cycle_limit = 600'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 6, 32, {0}, 6, 4, 0);
  frame.trigger_period = 800;
  frame.last_trigger_delay = 5000;
  spec.frames = {frame};
  spec.memory.read_latency = 40;
  spec.memory.write_latency = 40;
  spec.memory.reorder = true;

  const hr::Descriptor desc = frame.desc;
  const uint64_t base = spec.cube_a;
  spec.policy = [desc, base](uint32_t id, uint64_t address) {
    WritePolicy policy;
    const uint64_t bytes = uint64_t{desc.kept_bins} * desc.channels() * desc.doppler() * 4;
    if (id != 0 || address < base || address >= base + bytes) return policy;
    const uint64_t row = (address - base) / 64;
    const uint32_t doppler = static_cast<uint32_t>(row % desc.doppler());
    const uint32_t slot = static_cast<uint32_t>((row / desc.doppler()) % desc.channels()) / 16;
    if (doppler + 1 == desc.doppler() && slot + 1 == desc.tx_count) {
      policy.extra_latency = 3000;
      policy.ready = 0.2;
    }
    return policy;
  };
  spec.check_observe = true;
  return spec;
}

// Back-to-back frames of different N, K and T, the second starting before the first one's last trailer
CaseSpec review_2() {
  CaseSpec spec;
  spec.name = "review-2";
  spec.seed = 104;
  spec.cycle_limit = 800'000;
  FrameSpec first = small_frame(0);
  FrameSpec second;
  second.desc = make_descriptor(kCaseFamily, 7, 48, {2, 0, 1}, 4, 4, 1);
  second.bank = 1;
  second.trigger_period = 1300;
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.skew = {0, 90, 180, 270};
  spec.jitter = 10;
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;
  spec.check_observe = true;
  return spec;
}

// Capacity below the record count, with two peaks per detection
CaseSpec review_3() {
  CaseSpec spec;
  spec.name = "review-3";
  spec.seed = 105;
  spec.cycle_limit = 300'000;
  FrameSpec frame = small_frame(0);
  frame.desc.list_capacity = 7;
  spec.frames = {frame};
  spec.need_dropped = true;
  spec.need_second_peaks = true;
  spec.memory.reorder = true;
  spec.check_observe = true;
  return spec;
}

// Buffer B right after buffer A, the spare region elsewhere, ingest of one frame during post of the other
CaseSpec review_4() {
  CaseSpec spec;
  spec.name = "review-4";
  spec.seed = 106;
  spec.cycle_limit = 600'000;
  FrameSpec first = small_frame(0);
  FrameSpec second = small_frame(1);
  second.start_after_previous = 200;
  spec.frames = {first, second};
  const hr::Descriptor &desc = first.desc;
  spec.cube_a = 0x1'0000'0000;
  spec.cube_b = spec.cube_a + uint64_t{desc.kept_bins} * desc.channels() * desc.doppler() * 4;
  spec.spare = 0x1'4000'0000;
  spec.memory = busy_memory();
  spec.check_observe = true;
  return spec;
}

// Link beat period of 25 Msample/s in sixteenths of a cycle, as in the full-duty cases
constexpr uint32_t kLinkRateX16 = 230;

// The cut frame's buffer must reach post before the next frame_start, which would otherwise close the chirps
// that were never triggered in place of the frame-end timer
class TimerCloseProbe : public Probe {
 public:
  void cycle(Bench &bench, uint64_t cycle) override {
    if (seen_ || !bench.tracker().started(2)) return;
    seen_ = true;
    start_cycle_ = cycle;
    closed_first_ = bench.tracker().in_post(1) || bench.tracker().done(1);
  }
  void finish(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    checker.progress("frame 2 started at cycle %llu, frame 1 %s", static_cast<unsigned long long>(start_cycle_),
                     closed_first_ ? "already in post" : "still in ingest");
    checker.check(seen_ && closed_first_, "frame 1 not in post when frame 2 started, so the frame-end timer was "
                                          "not what closed its last chirps");
  }

 private:
  bool seen_ = false;
  bool closed_first_ = false;
  uint64_t start_cycle_ = 0;
};

// Frames at full duty: MMIC 2 silent for the whole first frame, the second frame's triggers stopping after chirp 23,
// and the third frame starting just after the second one's frame-end timer has closed chirps 24 to 31
CaseSpec review_8() {
  CaseSpec spec;
  spec.name = "review-8";
  spec.seed = 110;
  spec.cycle_limit = 400'000;
  std::vector<FrameSpec> frames = {small_frame(0), small_frame(1), small_frame(2)};
  const uint32_t beats = frames[0].desc.samples() + 2;
  const uint32_t period = (beats * kLinkRateX16 + 15) / 16 + 16;
  for (FrameSpec &frame : frames) {
    frame.trigger_period = period;
    frame.start_after_previous = period - frame.first_trigger;
    frame.desc.chirp_timeout = 2 * period + 4000;
    frame.desc.frame_timeout = 4 * period + 40000;
  }

  // Silence MMIC 2 for the whole first frame
  for (uint32_t c = 0; c < frames[0].desc.chirps(); ++c) frames[0].faults.push_back({c, 2, Fault::kDrop});

  // Stop the second frame's triggers after chirp 23. Its frame-end timeout of three periods is above the trigger gap
  // plus the arrival time of a fragment, as the specification asks.
  const uint32_t triggered = 24;
  frames[1].triggers = triggered;
  frames[1].desc.frame_timeout = 3 * period;
  for (uint32_t c = triggered; c < frames[1].desc.chirps(); ++c) {
    for (uint32_t mmic = 0; mmic < 4; ++mmic) frames[1].faults.push_back({c, mmic, Fault::kDrop});
  }

  // Start the third frame 200 cycles after the expiry, so that the timer and not the new frame closes the chirps
  frames[2].start_after_previous = frames[1].desc.frame_timeout + 200;

  spec.frames = frames;
  spec.link.beat_interval_x16 = kLinkRateX16;
  spec.skew = {0, 30, 60, 90};
  spec.memory.reorder = true;
  spec.check_port_counters = true;
  spec.check_observe = true;
  spec.tready_always_high = true;
  spec.probe = std::make_shared<TimerCloseProbe>();
  return spec;
}

// Ingress faults of every kind on one frame. The late fragment belongs to a middle chirp, because a late
// fragment of the last chirp finds its context closed and counts as a bad header instead.
CaseSpec ingress_faults() {
  CaseSpec spec;
  spec.name = "ingress-faults";
  spec.seed = 107;
  spec.cycle_limit = 400'000;
  FrameSpec frame = small_frame(0);
  frame.desc.chirp_timeout = 400;
  frame.desc.frame_timeout = 40000;
  frame.late_delay = 700;
  frame.faults = {
      {3, 0, Fault::kCrc},        {9, 0, Fault::kLong},  {5, 1, Fault::kDrop},      {6, 1, Fault::kDrop},
      {12, 1, Fault::kBadStatus}, {2, 2, Fault::kShort}, {7, 2, Fault::kDuplicate}, {4, 3, Fault::kBadSync},
      {10, 3, Fault::kBadMmic},   {20, 3, Fault::kLate},
  };
  spec.frames = {frame};
  spec.skew = {0, 40, 80, 120};
  spec.link.stall = 0.1;
  spec.check_port_counters = true;
  spec.check_observe = true;
  return spec;
}

// SLVERR on the last Doppler output block of one frame, then a clean frame
CaseSpec mem_error() {
  CaseSpec spec;
  spec.name = "mem-error";
  spec.seed = 108;
  spec.cycle_limit = 600'000;
  FrameSpec first = small_frame(0);
  FrameSpec second = small_frame(1);
  spec.frames = {first, second};
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;

  // The last beat of slot G-2 holds the final cell of the last group's output
  const hr::Descriptor &desc = first.desc;
  const uint64_t slot = uint64_t{desc.channels()} * desc.doppler() * 64;
  ErrorRule rule;
  rule.write = true;
  rule.id = 2;
  rule.low = spec.cube_a + (desc.groups() - 1) * slot - 32;
  rule.high = spec.cube_a + (desc.groups() - 1) * slot;
  rule.count = 1;
  spec.errors = {rule};
  spec.check_observe = true;
  return spec;
}

// Frame latency: T = 4, D = 64, N = 512, K = 256 and 512 detections at a 50 % grant and 400 ns latency
CaseSpec latency() {
  CaseSpec spec;
  spec.name = "latency";
  spec.seed = 109;
  spec.cycle_limit = 4'000'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 9, 256, {0, 1, 2, 3}, 6, 5, 0);
  frame.desc.list_capacity = 512;
  frame.trigger_period = 4600;
  spec.frames = {frame};
  spec.memory.read_latency = 144;
  spec.memory.write_latency = 144;
  spec.memory.w_grant = 0.5;
  spec.memory.r_grant = 0.5;
  spec.memory.reorder = true;
  spec.skew = {0, 30, 60, 90};
  spec.min_detections = 512;
  spec.latency_target = 750'000;
  spec.check_observe = true;
  return spec;
}

}  // namespace

hr::Descriptor make_descriptor(const DescriptorFamily &family, uint32_t log2_samples, uint32_t kept_bins,
                               const std::vector<uint32_t> &tx_sequence, uint32_t log2_doppler, uint32_t log2_azimuth,
                               uint32_t index) {
  hr::Descriptor desc;
  desc.tx_count = static_cast<uint32_t>(tx_sequence.size());
  desc.log2_samples = log2_samples;
  desc.log2_doppler = log2_doppler;
  desc.kept_bins = kept_bins;
  for (size_t p = 0; p < tx_sequence.size(); ++p) desc.tx_sequence[p] = tx_sequence[p];

  // Scaling
  desc.range_scale = 0;
  desc.range_shift = log2_samples - 4;
  desc.doppler_scale = 0;
  desc.doppler_shift = log2_doppler - 1;
  desc.map_shift = static_cast<uint32_t>(std::ceil(std::log2(16.0 * desc.tx_count)));

  // List, capture and timeouts
  desc.list_address = family.list_base + family.list_stride * index;
  desc.list_capacity = 256;
  desc.raw_address = 0;
  desc.raw_first = 0;
  desc.raw_count = 0;
  desc.chirp_timeout = family.chirp_timeout;
  desc.frame_timeout = family.frame_timeout;
  desc.intf_enable = false;
  desc.adc_level = 32768;

  // CFAR
  desc.guard_range = 1;
  desc.train_range = 4;
  desc.rank = 2;
  desc.guard_doppler = 1;
  desc.train_doppler_log2 = 1;
  desc.offset_range = 4096;
  desc.offset_doppler = 4096;

  // Angle
  desc.log2_azimuth = log2_azimuth;
  desc.az_scale = 0;
  desc.az_shift = 4;
  desc.el_scale = 0;
  desc.el_shift = 2;
  desc.second_threshold = 64;
  desc.reciprocal = static_cast<uint32_t>(std::llround(4294967296.0 / desc.chirps()));
  desc.tag = family.tag_base + index;
  return desc;
}

std::vector<uint32_t> tx_slots(uint32_t count) {
  std::vector<uint32_t> sequence(count);
  for (uint32_t p = 0; p < count; ++p) sequence[p] = p;
  return sequence;
}

std::vector<std::string> case_names() {
  std::vector<std::string> names = {"smoke",    "backpressure",   "review-1",  "review-2", "review-3",
                                    "review-4", "review-8",       "ingress-faults", "mem-error", "latency"};
  for (const std::string &name : control_case_names()) names.push_back(name);
  names.insert(names.end(), {"adc-interference", "raw-capture", "raw-full", "skew", "range-saturation", "raw-stress",
                             "skid-full", "raw-frames", "saturation-edge", "chirp-deadline",
                             "raw-back-to-back"});
  for (const std::string &name : review_case_names()) names.push_back(name);
  for (const std::string &name : full_case_names()) names.push_back(name);
  for (const std::string &name : audit_case_names()) names.push_back(name);
  for (const std::string &name : memory_case_names()) names.push_back(name);
  for (const std::string &name : abort_burst_case_names()) names.push_back(name);
  for (const std::string &name : reach_case_names()) names.push_back(name);
  for (const std::string &name : legal_case_names()) names.push_back(name);
  for (const std::string &name : edge_case_names()) names.push_back(name);
  names.push_back("random-stress-<seed>");
  return names;
}

bool find_case(const std::string &name, CaseSpec *spec) {
  if (name == "smoke") *spec = smoke();
  else if (name == "backpressure") *spec = backpressure();
  else if (name == "review-1") *spec = review_1();
  else if (name == "review-2") *spec = review_2();
  else if (name == "review-3") *spec = review_3();
  else if (name == "review-4") *spec = review_4();
  else if (name == "review-8") *spec = review_8();
  else if (name == "ingress-faults") *spec = ingress_faults();
  else if (name == "mem-error") *spec = mem_error();
  else if (name == "latency") *spec = latency();
  else if (find_control_case(name, spec)) return true;
  else if (find_ingest_case(name, spec)) return true;
  else if (find_review_case(name, spec)) return true;
  else if (find_full_case(name, spec)) return true;
  else if (find_audit_case(name, spec)) return true;
  else if (find_memory_case(name, spec)) return true;
  else if (find_reach_case(name, spec)) return true;
  else if (find_stress_case(name, spec)) return true;
  else if (find_abort_burst_case(name, spec)) return true;
  else if (find_legal_case(name, spec)) return true;
  else if (find_edge_case(name, spec)) return true;
  else return false;
  return true;
}

}  // namespace top_tb
