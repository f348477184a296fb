// Top-level cases of the detector, raw capture, logs and histograms

#include <algorithm>
#include <array>
#include <cstdint>
#include <memory>

#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

constexpr uint64_t kRawBase = 0x3'0000'0000;

// A frame of the smoke case's trigger period with other sizes
FrameSpec resized(uint32_t log2_samples, uint32_t kept_bins, std::vector<uint32_t> tx_sequence, uint32_t log2_doppler,
                  uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, log2_samples, kept_bins, tx_sequence, log2_doppler, 4, index);
  frame.trigger_period = 800;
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
  spec.need_adc_and_burst = true;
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

// Range FFT saturation in the model's prediction of every frame
class SaturationProbe : public Probe {
 public:
  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    for (size_t k = 0; k < plans.size(); ++k) {
      checker.progress("frame %zu: model gives %llu range FFT and %llu cube conversion saturation events", k,
                       static_cast<unsigned long long>(plans[k]->ingest_counts.range_fft_saturation),
                       static_cast<unsigned long long>(plans[k]->ingest_counts.cube_saturation));
      checker.check(plans[k]->ingest_counts.range_fft_saturation > 0,
                    "frame %zu: scene does not saturate the range FFT", k);
    }
    return checker.errors() == 0;
  }
};

// Bursts that saturate the range FFT in the last chirp of one frame and the first chirp of the next, which starts
// right after the first frame's last trigger. Triggers come faster than the 8 N cycles of readout, so the chirps
// pass the FFT back to back. The first burst sits in bin N - 1, which leaves the FFT last, and the second in bin
// N / 2, which leaves second, so each frame's events come next to the other frame's samples. No other chirp
// saturates, and the range window is flat to reach saturation at N = 512.
CaseSpec saturation_edge() {
  CaseSpec spec;
  spec.name = "saturation-edge";
  spec.seed = 129;
  spec.cycle_limit = 500'000;
  FrameSpec first = resized(9, 32, {0}, 4, 0);
  FrameSpec second = resized(9, 32, {0}, 4, 1);
  for (FrameSpec *frame : {&first, &second}) frame->trigger_period = 4000;
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.tables = [](hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc) {
    for (uint32_t n = 0; n < desc.samples(); ++n) tables.range_window[bank][n] = 32767;
  };
  spec.skew = {0, 10, 20, 30};
  spec.memory.reorder = true;
  spec.check_observe = true;
  spec.probe = std::make_shared<SaturationProbe>();
  return spec;
}

// Fragments of a frame whose trailer misses the chirp deadline, for links that send one beat per cycle without
// stalls or jitter. Chirp c's first stamp is the earliest header of c or of any later chirp, and a trailer meets
// the deadline when it comes at most the chirp timeout less one cycle after it.
std::vector<FaultSpec> deadline_misses(const FrameSpec &frame, const std::array<uint32_t, 4> &skew) {
  const uint32_t chirps = frame.desc.chirps();
  const uint64_t beats = frame.desc.samples() + 2;
  std::vector<std::array<uint64_t, 4>> header(chirps);
  std::vector<std::array<uint64_t, 4>> trailer(chirps);

  // Send the fragments of each port one after the other, from the first trigger on
  for (uint32_t port = 0; port < 4; ++port) {
    uint64_t idle = 0;
    for (uint32_t c = 0; c < chirps; ++c) {
      const uint64_t release = uint64_t{c} * frame.trigger_period + skew[port] + frame.delay_of(c, port);
      header[c][port] = std::max(release, idle);
      trailer[c][port] = header[c][port] + beats - 1;
      idle = trailer[c][port] + 1;
    }
  }

  // Compare each trailer with the deadline of its chirp
  std::vector<FaultSpec> misses;
  uint64_t first = UINT64_MAX;
  for (uint32_t c = chirps; c-- > 0;) {
    for (uint32_t port = 0; port < 4; ++port) first = std::min(first, header[c][port]);
    for (uint32_t port = 0; port < 4; ++port) {
      if (trailer[c][port] - first > frame.desc.chirp_timeout - 1) misses.push_back({c, port, Fault::kDeadline});
    }
  }
  return misses;
}

// Fragment flags from the stamps that the ports recorded, checked against the flags that the frame expects, and
// the trailers on each side of the deadline that the case must have sent
class DeadlineProbe : public Probe {
 public:
  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    (void)checker;
    plans_ = plans;
    return true;
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    uint32_t at_deadline = 0;
    uint32_t past_deadline = 0;
    for (size_t k = 0; k < plans_.size(); ++k) {
      const FramePlan &plan = *plans_[k];
      const uint32_t chirps = plan.desc.chirps();
      const uint32_t timeout = plan.desc.chirp_timeout;

      // Collect the stamps of the first copy of every fragment of the frame
      std::vector<std::array<int64_t, 4>> header(chirps);
      std::vector<std::array<int64_t, 4>> trailer(chirps);
      std::vector<std::array<Fault, 4>> fault(chirps);
      for (uint32_t c = 0; c < chirps; ++c) {
        header[c].fill(-1);
        trailer[c].fill(-1);
        fault[c].fill(Fault::kDrop);
      }
      for (uint32_t port = 0; port < 4; ++port) {
        for (const FragmentRecord &record : bench.mmic(port).records()) {
          if (record.frame_number != plan.number || record.copy != 0 || record.chirp >= chirps) continue;
          if (!record.header_seen || !record.trailer_seen) continue;
          header[record.chirp][port] = bench.stamp(record.header_cycle);
          trailer[record.chirp][port] = bench.stamp(record.trailer_cycle);
          fault[record.chirp][port] = record.fault;
        }
      }

      // Apply the deadline rule, latest chirp first so that later headers take part in the first stamp
      int64_t first = -1;
      uint32_t wrong = 0;
      for (uint32_t c = chirps; c-- > 0;) {
        for (uint32_t port = 0; port < 4; ++port) {
          const Fault kind = fault[c][port];
          const bool joins = header[c][port] >= 0 && kind != Fault::kLate && kind != Fault::kBadSync &&
                             kind != Fault::kBadMmic && kind != Fault::kBadStatus;
          if (joins && (first < 0 || header[c][port] < first)) first = header[c][port];
        }
        for (uint32_t port = 0; port < 4; ++port) {
          if (trailer[c][port] < 0 || first < 0) continue;
          const uint32_t after = static_cast<uint32_t>(trailer[c][port] - first);
          const bool meets = after <= timeout - 1;
          const bool intact = fault[c][port] == Fault::kNone || fault[c][port] == Fault::kDeadline;
          const bool good = intact && meets;
          if (after == timeout - 1) ++at_deadline;
          if (after == timeout) ++past_deadline;
          if (after + 8 >= timeout && after <= timeout + 8) {
            checker.progress("frame %zu chirp %u MMIC %u: trailer at stamp %lld, deadline %lld, so %s", k, c, port,
                             static_cast<long long>(trailer[c][port]), static_cast<long long>(first + timeout),
                             meets ? "on time" : "missing");
          }
          if (!checker.check(good == (plan.good[4 * c + port] != 0),
                             "frame %zu chirp %u MMIC %u: the stamps give the fragment %s, the case expects it %s", k,
                             c, port, good ? "good" : "missing", plan.good[4 * c + port] ? "good" : "missing")) {
            ++wrong;
          }
        }
      }
      checker.progress("frame %zu: fragment flags from the port stamps, %u differ from the expected map", k, wrong);
    }
    checker.check(at_deadline > 0, "no trailer was accepted in the last cycle before its chirp deadline");
    checker.check(past_deadline > 0, "no trailer was accepted at its chirp deadline");
  }

 private:
  std::vector<const FramePlan *> plans_;
};

// Fragments whose trailers land in the last cycle before the chirp deadline and on it, among fragments on time. In
// chirp 5 the first header is MMIC 0's, in chirp 12 MMIC 1's because MMIC 0 is held back.
CaseSpec chirp_deadline() {
  CaseSpec spec;
  spec.name = "chirp-deadline";
  spec.seed = 130;
  spec.cycle_limit = 300'000;
  FrameSpec frame = resized(6, 32, {0, 1}, 4, 0);
  frame.desc.chirp_timeout = 400;
  frame.desc.frame_timeout = 40000;
  spec.skew = {0, 20, 40, 60};

  // Place each trailer by its offset from the chirp's first header, a fragment taking N + 2 beats
  const uint32_t beats = frame.desc.samples() + 2;
  const uint32_t timeout = frame.desc.chirp_timeout;
  auto place = [&](uint32_t chirp, uint32_t mmic, uint32_t first_header, uint32_t after) {
    frame.delays.push_back({chirp, mmic, first_header + after - (beats - 1) - spec.skew[mmic]});
  };
  place(5, 2, 0, timeout - 1);
  place(5, 3, 0, timeout);
  place(12, 0, 20, timeout - 1);
  place(12, 3, 20, timeout);
  place(23, 1, 0, timeout - 2);
  place(23, 2, 0, timeout + 1);
  frame.faults = deadline_misses(frame, spec.skew);
  spec.frames = {frame};
  spec.check_port_counters = true;
  spec.check_observe = true;
  spec.probe = std::make_shared<DeadlineProbe>();
  return spec;
}

// Every capture of every frame complete, as the memory saw it
class CompleteCaptureProbe : public Probe {
 public:
  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    (void)checker;
    plans_ = plans;
    return true;
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    for (size_t k = 0; k < plans_.size(); ++k) {
      if (plans_[k]->desc.raw_count == 0) continue;
      checker.check(plans_[k]->raw_incomplete == 0, "frame %zu: captures 0x%04x ended early", k,
                    plans_[k]->raw_incomplete);
    }
  }

 private:
  std::vector<const FramePlan *> plans_;
};

// Two frames back to back, each capturing its first five chirps. The last capture of the first frame answers
// 6,000 cycles late, after the second frame's captures have passed the lanes, and every other raw write 400
// cycles late. The second frame's captures must not wait for the first frame's responses.
CaseSpec raw_back_to_back() {
  CaseSpec spec;
  spec.name = "raw-back-to-back";
  spec.seed = 131;
  spec.cycle_limit = 300'000;
  FrameSpec first = resized(4, 16, {0}, 4, 0);
  FrameSpec second = resized(4, 16, {0}, 4, 1);
  first.desc.raw_address = kRawBase;
  second.desc.raw_address = kRawBase + 0x10'0000;
  for (FrameSpec *frame : {&first, &second}) {
    frame->trigger_period = 300;
    frame->desc.raw_first = 0;
    frame->desc.raw_count = 5;
  }
  second.start_after_previous = 30;
  spec.frames = {first, second};

  // Hold back the responses of the first frame's last capture
  const uint64_t capture_bytes = uint64_t{16} * first.desc.samples() * 4;
  const uint64_t slow_low = kRawBase + 4 * capture_bytes;
  const uint64_t slow_high = kRawBase + 5 * capture_bytes;
  spec.policy = [slow_low, slow_high](uint32_t id, uint64_t address) {
    WritePolicy policy;
    if (id != 1) return policy;
    policy.extra_latency = address >= slow_low && address < slow_high ? 6000 : 400;
    return policy;
  };
  spec.skew = {0, 10, 20, 30};
  spec.memory.reorder = true;
  spec.check_observe = true;
  spec.need_raw_complete = true;
  spec.probe = std::make_shared<CompleteCaptureProbe>();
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
  else if (name == "saturation-edge") *spec = saturation_edge();
  else if (name == "chirp-deadline") *spec = chirp_deadline();
  else if (name == "raw-back-to-back") *spec = raw_back_to_back();
  else return false;
  return true;
}

}  // namespace top_tb
