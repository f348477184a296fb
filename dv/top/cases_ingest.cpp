// Top-level cases of the detector, raw capture, logs and histograms
#include <cmath>

#include "test_case.h"

namespace top_tb {

namespace {

constexpr uint64_t kRawBase = 0x3'0000'0000;

// Start from the smoke frame and change its sizes, keeping its scaling rules
FrameSpec resized(uint32_t log2_samples, uint32_t kept_bins, std::vector<uint32_t> tx_sequence, uint32_t log2_doppler,
                  uint32_t index) {
  CaseSpec smoke;
  find_case("smoke", &smoke);
  FrameSpec frame = smoke.frames[0];
  hr::Descriptor &desc = frame.desc;
  desc.tx_count = static_cast<uint32_t>(tx_sequence.size());
  for (size_t p = 0; p < tx_sequence.size(); ++p) desc.tx_sequence[p] = tx_sequence[p];
  desc.log2_samples = log2_samples;
  desc.log2_doppler = log2_doppler;
  desc.kept_bins = kept_bins;
  desc.range_shift = log2_samples - 4;
  desc.doppler_shift = log2_doppler - 1;
  desc.acc_preshift = static_cast<uint32_t>(std::ceil(std::log2(16.0 * desc.tx_count)));
  desc.reciprocal = static_cast<uint32_t>(std::llround(4294967296.0 / desc.chirps()));
  desc.list_address += 0x10000 * uint64_t{index};
  desc.tag += index;
  return frame;
}

MemoryConfig quarter_grant() {
  MemoryConfig memory;
  memory.read_latency = 144;
  memory.write_latency = 144;
  memory.aw_ready = 0.5;
  memory.w_grant = 0.25;
  memory.b_offer = 0.5;
  memory.ar_ready = 0.5;
  memory.r_grant = 0.25;
  memory.reorder = true;
  return memory;
}

// Bursts at the chirp edges on several RX, the ADC level below full scale in the first frame and at 32,768 in the
// second, which starts before the first frame's last trailer so that the last and first chirps meet
CaseSpec adc_interference() {
  CaseSpec spec;
  spec.name = "adc-interference";
  spec.seed = 121;
  spec.cycle_limit = 400'000;
  FrameSpec first = resized(6, 32, {0, 1}, 4, 0);
  first.desc.intf_enable = true;
  first.desc.adc_level = 30000;
  first.desc.intf_ratio = 0x40;
  first.desc.intf_tc = 3;
  first.desc.est_init = 3000;
  FrameSpec second = resized(6, 32, {0, 1}, 4, 1);
  second.desc.intf_enable = true;
  second.desc.adc_level = 32768;
  second.desc.intf_ratio = 0x30;
  second.desc.intf_tc = 2;
  second.desc.est_init = 2500;
  second.start_after_previous = 30;

  // Capture chirps with bursts, which must reach the raw region as sent, before the detector
  first.desc.raw_address = kRawBase;
  first.desc.raw_first = 0;
  first.desc.raw_count = 4;
  second.desc.raw_address = kRawBase + 0x10'0000;
  second.desc.raw_first = 28;
  second.desc.raw_count = 4;
  spec.frames = {first, second};
  spec.need_raw_complete = true;
  spec.skew = {0, 20, 40, 60};
  spec.memory.reorder = true;
  spec.check_observe = true;
  spec.tready_always_high = true;
  return spec;
}

// Captures at full grant: in the first frame an empty chirp, one with two dropped fragments and one with a CRC
// error, in the second the largest capture (16 chirps of 16 samples) up to the frame's last chirp
CaseSpec raw_capture() {
  CaseSpec spec;
  spec.name = "raw-capture";
  spec.seed = 122;
  spec.cycle_limit = 400'000;
  FrameSpec first = resized(6, 32, {0, 1}, 4, 0);
  first.desc.raw_address = kRawBase;
  first.desc.raw_first = 3;
  first.desc.raw_count = 3;
  first.desc.chirp_timeout = 400;
  first.desc.frame_timeout = 40000;
  first.faults = {{3, 0, Fault::kDrop}, {3, 1, Fault::kDrop}, {3, 2, Fault::kDrop}, {3, 3, Fault::kDrop},
                  {4, 0, Fault::kDrop}, {4, 2, Fault::kDrop}, {5, 1, Fault::kCrc}};
  FrameSpec second = resized(4, 16, {0, 1}, 4, 1);
  second.bank = 1;
  second.desc.raw_address = kRawBase + 0x10'0000;
  second.desc.raw_first = 16;
  second.desc.raw_count = 16;
  second.desc.chirp_timeout = 400;
  second.desc.frame_timeout = 40000;
  second.faults = {{20, 3, Fault::kDrop}, {31, 0, Fault::kCrc}};
  spec.frames = {first, second};
  spec.skew = {0, 30, 60, 90};
  spec.check_observe = true;
  spec.need_raw_complete = true;
  spec.tready_always_high = true;
  return spec;
}

// Two consecutive 512-sample chirps captured at a 25 % grant while the previous frame's Doppler pass runs
CaseSpec raw_full() {
  CaseSpec spec;
  spec.name = "raw-full";
  spec.seed = 123;
  spec.cycle_limit = 1'500'000;
  FrameSpec first = resized(6, 64, {0, 1}, 6, 0);
  FrameSpec second = resized(9, 32, {0}, 4, 1);
  second.bank = 1;
  second.trigger_period = 5000;
  second.start_after_previous = 200;
  second.desc.raw_address = kRawBase;
  // Capture chirps 7 and 8, which arrive while the Doppler engine writes its first groups' output. Earlier chirps
  // meet only the reads of group 0, which leave the W channel to the capture.
  second.desc.raw_first = 7;
  second.desc.raw_count = 2;

  // A dropped fragment in the second capture puts zero rows behind the samples of lane 0
  second.desc.chirp_timeout = 1500;
  second.faults = {{8, 0, Fault::kDrop}};

  // A later frame without capture must leave RAW_STATUS as the capture left it
  FrameSpec third = resized(9, 32, {0}, 4, 2);
  third.bank = 1;
  third.trigger_period = 5000;
  third.start_after_previous = 20000;
  spec.frames = {first, second, third};
  spec.memory = quarter_grant();
  spec.skew = {0, 15, 30, 45};
  spec.check_observe = true;
  spec.need_raw_incomplete = true;
  spec.need_raw_during_post = true;
  spec.tready_always_high = true;
  return spec;
}

// Links with different skews and jitter across the histogram bins, CRC faults that wrap the log, and the second
// frame_start before the first frame's last trailer, whose CRC error must be charged to the first frame
CaseSpec skew() {
  CaseSpec spec;
  spec.name = "skew";
  spec.seed = 124;
  spec.cycle_limit = 600'000;
  FrameSpec first = resized(6, 32, {0, 1}, 4, 0);
  FrameSpec second = resized(6, 32, {0, 1}, 4, 1);
  for (FrameSpec *frame : {&first, &second}) frame->trigger_period = 1000;
  first.faults = {{1, 1, Fault::kCrc}, {4, 1, Fault::kCrc}, {8, 1, Fault::kCrc}, {9, 1, Fault::kCrc},
                  {15, 1, Fault::kCrc}, {22, 2, Fault::kCrc}, {30, 1, Fault::kCrc}, {31, 3, Fault::kCrc}};
  second.faults = {{0, 1, Fault::kCrc}, {6, 1, Fault::kCrc}, {7, 1, Fault::kCrc}, {19, 3, Fault::kCrc}};
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.skew = {0, 45, 170, 610};
  spec.jitter = 40;
  spec.link.stall = 0.15;
  spec.link.stall_max = 5;
  spec.skew_shift = 5;
  spec.memory.reorder = true;
  spec.check_observe = true;
  return spec;
}

// Sixteen short captures at a 25 % grant while the previous frame writes its Doppler output, with an empty chirp,
// dropped fragments and a CRC error among them, so that complete and cut captures meet zero rows
CaseSpec raw_stress() {
  CaseSpec spec;
  spec.name = "raw-stress";
  spec.seed = 126;
  spec.cycle_limit = 1'000'000;
  FrameSpec first = resized(6, 64, {0, 1}, 6, 0);
  FrameSpec second = resized(6, 32, {0, 1}, 4, 1);
  second.bank = 1;
  second.start_after_previous = 15000;
  second.desc.raw_address = kRawBase;
  second.desc.raw_first = 16;
  second.desc.raw_count = 16;
  second.desc.chirp_timeout = 400;
  second.faults = {{18, 0, Fault::kDrop}, {18, 1, Fault::kDrop}, {18, 2, Fault::kDrop}, {18, 3, Fault::kDrop},
                   {20, 1, Fault::kDrop}, {23, 2, Fault::kCrc},  {27, 0, Fault::kDrop}, {27, 3, Fault::kDrop}};
  spec.frames = {first, second};
  spec.memory = quarter_grant();
  spec.skew = {0, 15, 30, 45};
  spec.check_observe = true;
  spec.need_raw_incomplete = true;
  spec.need_raw_during_post = true;
  spec.tready_always_high = true;
  return spec;
}

// Captures of the last chirps of one frame and the first chirps of the next, which starts before the first frame's
// last trailer, under a long write latency, each frame into its own region
CaseSpec raw_frames() {
  CaseSpec spec;
  spec.name = "raw-frames";
  spec.seed = 128;
  spec.cycle_limit = 400'000;
  FrameSpec first = resized(6, 32, {0, 1}, 4, 0);
  FrameSpec second = resized(6, 32, {0, 1}, 4, 1);
  first.desc.raw_address = kRawBase;
  first.desc.raw_first = 28;
  first.desc.raw_count = 4;
  second.desc.raw_address = kRawBase + 0x10'0000;
  second.desc.raw_first = 0;
  second.desc.raw_count = 4;
  for (FrameSpec *frame : {&first, &second}) frame->desc.chirp_timeout = 400;
  first.faults = {{30, 1, Fault::kDrop}};
  second.faults = {{1, 3, Fault::kCrc}};
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.memory.write_latency = 400;
  spec.memory.read_latency = 144;
  spec.memory.w_grant = 0.5;
  spec.memory.reorder = true;
  spec.skew = {0, 20, 40, 60};
  spec.check_observe = true;
  return spec;
}

// Triggers every 300 cycles against a readout of 512 cycles per chirp, so the ring backs up into the skid FIFOs
// and tready drops. A dropped fragment keeps its chirp open until chirp c + 3 needs the slot.
CaseSpec skid_full() {
  CaseSpec spec;
  spec.name = "skid-full";
  spec.seed = 127;
  spec.cycle_limit = 300'000;
  FrameSpec frame = resized(6, 32, {0, 1}, 4, 0);
  frame.trigger_period = 300;
  frame.faults = {{17, 0, Fault::kDrop}};
  spec.frames = {frame};
  spec.skew = {0, 12, 24, 36};
  spec.check_observe = true;
  spec.need_tready_low = true;
  return spec;
}

// A full-scale tone that saturates the range FFT and the cube conversion in every chirp of two frames, the second
// starting before the first frame's last trailer, so that each frame's events must stay with it
CaseSpec range_saturation() {
  CaseSpec spec;
  spec.name = "range-saturation";
  spec.seed = 125;
  spec.cycle_limit = 600'000;
  FrameSpec first = resized(10, 32, {0}, 4, 0);
  FrameSpec second = resized(10, 32, {0}, 4, 1);
  for (FrameSpec *frame : {&first, &second}) frame->trigger_period = 9000;
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.skew = {0, 10, 20, 30};
  spec.memory.reorder = true;
  spec.check_observe = true;
  spec.need_range_saturation = true;
  return spec;
}

}  // namespace

bool find_ingest_case(const std::string &name, CaseSpec *spec) {
  if (name == "adc-interference") *spec = adc_interference();
  else if (name == "raw-capture") *spec = raw_capture();
  else if (name == "raw-full") *spec = raw_full();
  else if (name == "skew") *spec = skew();
  else if (name == "range-saturation") *spec = range_saturation();
  else if (name == "raw-stress") *spec = raw_stress();
  else if (name == "skid-full") *spec = skid_full();
  else if (name == "raw-frames") *spec = raw_frames();
  else return false;
  return true;
}

}  // namespace top_tb
