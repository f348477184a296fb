// Run of one top-level case
#include "case_runner.h"

#include <algorithm>
#include <map>

#include "observe_check.h"
#include "tables.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint16_t kRegId = 0x0000;
constexpr uint16_t kRegVersion = 0x0004;
constexpr uint16_t kRegCtrl = 0x0008;
constexpr uint16_t kRegStatus = 0x000C;
constexpr uint16_t kRegIrqStatus = 0x0010;
constexpr uint16_t kRegIrqEnable = 0x0014;
constexpr uint16_t kRegExpectedFrame = 0x0018;
constexpr uint16_t kRegStatusMask = 0x001C;
constexpr uint16_t kRegCubeA = 0x0020;
constexpr uint16_t kRegCubeB = 0x0028;
constexpr uint16_t kRegSpare = 0x0030;
constexpr uint16_t kRegRingProducer = 0x0044;
constexpr uint16_t kRegRingConsumer = 0x0048;
constexpr uint16_t kRegFrameNumber = 0x004C;
constexpr uint16_t kRegDescriptors = 0x0800;

constexpr uint16_t kCountBadHeader = 0x0100;
constexpr uint16_t kCountCrc = 0x0110;
constexpr uint16_t kCountLength = 0x0120;
constexpr uint16_t kCountGap = 0x0130;
constexpr uint16_t kCountLateDuplicate = 0x0140;
constexpr uint16_t kCountAlignerLate = 0x0150;
constexpr uint16_t kCountMissing = 0x0154;
constexpr uint16_t kCountChirpsClosed = 0x0158;
constexpr uint16_t kCountFramesDone = 0x015C;
constexpr uint16_t kCountFramesSkipped = 0x0160;
constexpr uint16_t kCountDopplerSaturation = 0x0168;
constexpr uint16_t kCountMemoryErrors = 0x0170;

constexpr uint32_t kIdValue = 0x48525350;
constexpr uint32_t kVersionValue = 0x00010000;
constexpr uint32_t kCtrlEnable = 1;

// The first frame number sits just below the wrap, so two-frame cases cross it
constexpr uint32_t kFirstFrame = 0xFFFF;

// Fragments leave a few cycles after their trigger, so that the trigger count is never raced
constexpr uint64_t kTriggerLead = 4;

constexpr uint64_t kProgressInterval = 100'000;
constexpr uint64_t kDrainLimit = 20'000;

uint32_t saturate32(uint64_t value) { return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(value); }

}  // namespace

CaseRunner::CaseRunner(const CaseSpec &spec, std::string scenes, hr_unit::Checker &checker,
                       VerilatedContext *context)
    : spec_(spec),
      scenes_(std::move(scenes)),
      checker_(checker),
      random_(spec.seed),
      bench_(checker, random_, context) {}

std::unique_ptr<FramePlan> load_frame_plan(const CaseSpec &spec, size_t k, const std::string &scenes,
                                           const hr::Limits &limits, hr::Tables &tables,
                                           std::map<uint32_t, const hr::Descriptor *> &bank_owner,
                                           hr_unit::Checker &checker) {
  const FrameSpec &frame = spec.frames[k];
  auto plan = std::make_unique<FramePlan>();
  plan->scene_path = scenes + "/" + spec.name + "_f" + std::to_string(k) + ".bin";
  std::string error;
  if (!checker.check(plan->scene.load(plan->scene_path, &error), "%s", error.c_str())) return nullptr;
  plan->desc = frame.desc;
  plan->bank = frame.bank;
  const bool bank = frame.bank != 0;
  plan->desc.bank_range_window = bank;
  plan->desc.bank_rx_cal = bank;
  plan->desc.bank_doppler_window = bank;
  plan->desc.bank_va_cal = bank;
  plan->desc.bank_antenna = bank;
  plan->faults = frame.faults;

  // Check the scene against the descriptor
  const Scene &scene = plan->scene;
  const hr::Descriptor &desc = plan->desc;
  bool matches = scene.log2_samples() == desc.log2_samples && scene.tx_count() == desc.tx_count &&
                 scene.log2_doppler() == desc.log2_doppler;
  for (uint32_t p = 0; p < desc.tx_count && matches; ++p) matches = scene.tx_index(p) == desc.tx_sequence[p];
  if (!checker.check(matches, "frame %zu: scene %s does not match the descriptor sizes", k,
                     plan->scene_path.c_str())) {
    return nullptr;
  }
  if (!checker.check(hr::descriptor_valid(desc, limits), "frame %zu: descriptor breaks a limit", k)) return nullptr;

  // Fill a bank on first use, and make later frames of the bank agree on what it holds
  const auto owner = bank_owner.find(frame.bank);
  if (owner != bank_owner.end()) {
    const hr::Descriptor &other = *owner->second;
    const bool agree = other.log2_samples == desc.log2_samples && other.log2_doppler == desc.log2_doppler &&
                       other.tx_count == desc.tx_count && other.tx_sequence == desc.tx_sequence;
    if (!checker.check(agree, "frame %zu: bank %u already holds tables of other sizes", k, frame.bank)) return nullptr;
  } else {
    bank_owner[frame.bank] = &plan->desc;
    make_tables(tables, frame.bank, desc);
    if (spec.tables) spec.tables(tables, frame.bank, desc);
  }
  return plan;
}

bool CaseRunner::plan() {
  std::map<uint32_t, const hr::Descriptor *> bank_owner;
  uint64_t flagged = 0;
  uint64_t adc_flagged = 0;
  for (size_t k = 0; k < spec_.frames.size(); ++k) {
    auto plan = load_frame_plan(spec_, k, scenes_, limits_, tables_, bank_owner, checker_);
    if (!plan) return false;
    plan->number = (kFirstFrame + k) & 0xFFFF;
    const Scene &scene = plan->scene;
    const hr::Descriptor &desc = plan->desc;

    // Predict the frame
    plan->predict(tables_);
    const hr::ReportResult &report = plan->report;
    size_t second_peaks = 0;
    for (const hr::Record &record : report.records) second_peaks += record.flags & 1;
    checker_.progress(
        "frame %zu: N=%u K=%u T=%u D=%u A=%u C=%u, targets %u; model gives %u detections, %zu records "
        "(%zu second peaks, %u dropped, %u not forwarded), %u missing fragments, saturation %llu + %llu + %llu, "
        "%llu map clamp events",
        k, desc.samples(), desc.kept_bins, desc.tx_count, desc.doppler(), desc.azimuth(), desc.list_capacity,
        scene.targets(), report.detections, report.records.size(), second_peaks, report.dropped, report.not_forwarded,
        plan->missing,
        static_cast<ull>(plan->ingest_counts.cal_saturation + plan->ingest_counts.range_saturation),
        static_cast<ull>(plan->post_counts.doppler_saturation), static_cast<ull>(report.angle_saturation),
        static_cast<ull>(plan->post_counts.map_clamp));

    // Refuse a scene that does not exercise what the case is for
    checker_.check(report.detections >= spec_.min_detections, "frame %zu: scene gives %u detections, need %u", k,
                   report.detections, spec_.min_detections);
    if (spec_.need_dropped) checker_.check(report.dropped > 0, "frame %zu: scene drops no record", k);
    if (spec_.need_second_peaks) checker_.check(second_peaks > 0, "frame %zu: scene has no second peak", k);
    if (spec_.need_range_saturation) {
      checker_.check(plan->ingest_counts.range_fft_saturation > 0 && plan->ingest_counts.cube_saturation > 0,
                     "frame %zu: scene saturates neither the range FFT nor the cube conversion", k);
    }
    flagged += plan->ingest_counts.intf_flagged;
    adc_flagged += plan->ingest_counts.adc_saturated;

    bench_.tracker().add_frame(plan.get());
    plans_.push_back(std::move(plan));
  }
  if (spec_.need_adc_and_burst) {
    checker_.progress("model flags %llu samples, %llu of them at ADC_LEVEL", static_cast<ull>(flagged),
                      static_cast<ull>(adc_flagged));
    checker_.check(adc_flagged > 0 && flagged > adc_flagged,
                   "the scenes need samples flagged at ADC_LEVEL and samples flagged by the detector alone");
  }
  seen_irq_.assign(plans_.size(), 0);
  irq_checked_.assign(plans_.size(), 0);
  last_trigger_.assign(plans_.size(), 0);
  return checker_.errors() == 0;
}

void CaseRunner::configure() {
  bench_.reset(10);
  checker_.progress("reset released at cycle %llu", static_cast<ull>(bench_.cycle()));

  // Identify the block, with the first access in the first cycle after reset
  checker_.check(bench_.apb_read(kRegId) == kIdValue, "ID register differs from 0x%08x", kIdValue);
  checker_.check(bench_.apb_read(kRegVersion) == kVersionValue, "VERSION register differs from 0x%08x",
                 kVersionValue);
  const uint32_t status = bench_.apb_read(kRegStatus);
  checker_.check(status == 1, "STATUS after reset is 0x%08x, expected 0x00000001", status);
  checker_.check(bench_.apb_read(kRegStatusMask) == 0xFF, "STATUS_MASK after reset is not 0xFF");

  // The fourth sample point after the release follows the third rising edge
  checker_.check(bench_.ready_delay() >= 1 && bench_.ready_delay() <= 4,
                 "tready of every port high %llu cycles after the release of rst_n, expected at most 4",
                 static_cast<ull>(bench_.ready_delay()));

  // Refused accesses
  bench_.apb_write(kRegId, 0, true);
  bench_.apb_read(kRegId + 2, true);

  // Buffers, frame number and interrupts
  bench_.memory().configure(spec_.memory);
  if (spec_.policy) bench_.memory().set_write_policy(spec_.policy);
  for (const ErrorRule &rule : spec_.errors) bench_.memory().add_error(rule);
  bench_.tracker().set_regions(spec_.cube_a, spec_.cube_b, spec_.spare);
  const uint64_t bases[3] = {spec_.cube_a, spec_.cube_b, spec_.spare};
  const uint16_t base_registers[3] = {kRegCubeA, kRegCubeB, kRegSpare};
  for (int i = 0; i < 3; ++i) {
    bench_.apb_write(base_registers[i], static_cast<uint32_t>(bases[i]) & 0xFFFFF000u);
    bench_.apb_write(base_registers[i] + 4, static_cast<uint32_t>(bases[i] >> 32) & 0xFF);
  }
  bench_.apb_write(kRegExpectedFrame, kFirstFrame);
  bench_.apb_write(kRegIrqEnable, kIrqAll);
  if (spec_.skew_shift != kSkewShiftReset) bench_.apb_write(kRegSkewShift, spec_.skew_shift);
  if (spec_.status_mask != 0xFF) {
    bench_.apb_write(kRegStatusMask, spec_.status_mask);
    const uint32_t mask = bench_.apb_read(kRegStatusMask);
    checker_.check(mask == spec_.status_mask, "STATUS_MASK reads 0x%02x after writing 0x%02x", mask, spec_.status_mask);
  }

  // Tables of every bank in use, each read back once
  std::vector<uint32_t> banks;
  for (const auto &plan : plans_) {
    if (std::find(banks.begin(), banks.end(), plan->bank) != banks.end()) continue;
    banks.push_back(plan->bank);
    const uint32_t bank = plan->bank;
    const hr::Descriptor &desc = plan->desc;
    checker_.progress("writing table bank %u", bank);
    for (uint32_t n = 0; n < desc.samples(); ++n) {
      bench_.apb_write(range_window_address(bank, n), static_cast<uint16_t>(tables_.range_window[bank][n]));
    }
    for (uint32_t d = 0; d < desc.doppler(); ++d) {
      bench_.apb_write(doppler_window_address(bank, d), static_cast<uint16_t>(tables_.doppler_window[bank][d]));
    }
    for (uint32_t rx = 0; rx < 16; ++rx) bench_.apb_write(rx_cal_address(bank, rx), cal_word(tables_.rx_cal[bank][rx]));
    for (uint32_t v = 0; v < desc.channels(); ++v) {
      bench_.apb_write(va_cal_address(bank, v), cal_word(tables_.va_cal[bank][v]));
      bench_.apb_write(antenna_address(bank, v), tables_.antenna[bank][v]);
    }
    const uint32_t window = bench_.apb_read(range_window_address(bank, 1)) & 0xFFFF;
    checker_.check(window == static_cast<uint16_t>(tables_.range_window[bank][1]),
                   "range window bank %u entry 1 reads 0x%04x", bank, window);
    const uint32_t cal = bench_.apb_read(rx_cal_address(bank, 3));
    checker_.check(cal == cal_word(tables_.rx_cal[bank][3]), "RX calibration bank %u entry 3 reads 0x%08x", bank, cal);
    const uint32_t antenna = bench_.apb_read(antenna_address(bank, 5)) & 0xFFFF;
    checker_.check(antenna == tables_.antenna[bank][5], "antenna bank %u entry 5 reads 0x%04x", bank, antenna);
  }

  // Descriptors into the ring
  for (const auto &plan : plans_) {
    uint32_t words[16];
    hr::encode_descriptor(plan->desc, words);
    const uint16_t entry = static_cast<uint16_t>(kRegDescriptors + 0x40 * (producer_ % 4));
    for (int i = 0; i < 16; ++i) bench_.apb_write(static_cast<uint16_t>(entry + 4 * i), words[i]);
    producer_ = (producer_ + 1) % 8;
    bench_.apb_write(kRegRingProducer, producer_);
  }
  const uint32_t ring = (bench_.apb_read(kRegStatus) >> 8) & 7;
  checker_.check(ring == plans_.size(), "ring count %u after %zu descriptors", ring, plans_.size());

  // A bank named by a descriptor in the ring is locked
  for (uint32_t bank : banks) {
    bench_.apb_write(doppler_window_address(bank, 0), static_cast<uint16_t>(tables_.doppler_window[bank][0]), true);
  }

  bench_.apb_write(kRegCtrl, kCtrlEnable);
  checker_.progress("configured at cycle %llu", static_cast<ull>(bench_.cycle()));
}

void CaseRunner::schedule() {
  bench_.on_pulse([this](const PulseEvent &event, uint64_t cycle) {
    if (event.kind == Pulse::kFrameStart) bench_.tracker().frame_started(event.frame, cycle);
  });

  std::array<std::vector<FragmentOrder>, 4> orders;
  uint64_t start = bench_.cycle() + 50;
  for (size_t k = 0; k < plans_.size(); ++k) {
    const FrameSpec &frame = spec_.frames[k];
    const FramePlan &plan = *plans_[k];
    const uint32_t chirps = frame.triggers != 0 ? std::min(frame.triggers, plan.desc.chirps()) : plan.desc.chirps();
    if (k > 0) start = last_trigger_[k - 1] + frame.start_after_previous;
    bench_.timing().schedule(start, {Pulse::kFrameStart, static_cast<uint32_t>(k), 0});

    // Triggers, then each fragment after its own trigger
    for (uint32_t c = 0; c < chirps; ++c) {
      uint64_t trigger = start + frame.first_trigger + frame.trigger_offset(c);
      if (c + 1 == chirps) trigger += frame.last_trigger_delay;
      bench_.timing().schedule(trigger, {Pulse::kChirpTrigger, static_cast<uint32_t>(k), c});
      last_trigger_[k] = trigger;
      for (uint32_t port = 0; port < 4; ++port) {
        FragmentOrder order;
        order.scene = &plan.scene;
        order.frame_number = plan.number;
        order.chirp = c;
        order.fault = plan.fault_of(c, port);
        order.release_cycle = trigger + kTriggerLead + spec_.skew[port] + random_.below(spec_.jitter + 1);
        if (order.fault == Fault::kLate) order.release_cycle += frame.late_delay;
        order.release_cycle += frame.delay_of(c, port);
      frame.hold(order, port);
        orders[port].push_back(order);
      }
    }
    checker_.progress("frame %zu: frame_start at cycle %llu, last trigger at cycle %llu", k,
                      static_cast<ull>(start), static_cast<ull>(last_trigger_[k]));
  }

  for (uint32_t port = 0; port < 4; ++port) {
    std::stable_sort(orders[port].begin(), orders[port].end(),
                     [](const FragmentOrder &a, const FragmentOrder &b) { return a.release_cycle < b.release_cycle; });
    const auto own = spec_.port_links.find(port);
    bench_.mmic(port).set_timing(own == spec_.port_links.end() ? spec_.link : own->second);
    for (const FragmentOrder &order : orders[port]) bench_.mmic(port).queue(order);
  }
}

void CaseRunner::note_status(uint32_t status) {
  check_frame_done_bits(status, bench_.cycle(), checker_);

  // Every bit must belong to a frame in flight
  uint32_t allowed = kIrqFrameDone;
  for (size_t k = 0; k < plans_.size(); ++k) {
    if (!bench_.tracker().started(k) || irq_checked_[k]) continue;
    seen_irq_[k] |= status;
    allowed |= plans_[k]->expected_irq(bench_.memory().error_responses() > 0);
    if (plans_[k]->desc.raw_count > 0) allowed |= kIrqRawIncomplete;
  }

  // A fragment whose header came at or after its chirp's cutoff is late at the aligner before its frame is settled
  if ((status & ~allowed & kIrqIngressError) && bench_.tracker().late_at_aligner()) allowed |= kIrqIngressError;
  checker_.check((status & ~allowed) == 0, "IRQ_STATUS 0x%03x has bits 0x%03x that no frame in flight explains",
                 status, status & ~allowed);
}

void CaseRunner::handle_error_rise() {
  const uint32_t status = bench_.apb_read(kRegIrqStatus);
  checker_.progress("irq_error rose, IRQ_STATUS 0x%03x at cycle %llu", status, static_cast<ull>(bench_.cycle()));
  note_status(status);
}

void CaseRunner::handle_frame_done() {
  const bool error_pin = bench_.top().irq_error;
  const uint32_t status = bench_.apb_read(kRegIrqStatus);
  const uint32_t done = bench_.apb_read(kCountFramesDone);
  note_status(status);
  checker_.check(!error_pin || (status & kIrqAll & ~kIrqFrameDone) != 0,
                 "irq_error was high with no error bit in IRQ_STATUS 0x%03x", status);

  // Bits stay until cleared, so the registered output must show the ones just read
  for (int i = 0; i < 4; ++i) bench_.tick();
  checker_.check(bench_.top().irq_error || (status & kIrqAll & ~kIrqFrameDone) == 0,
                 "irq_error low while IRQ_STATUS 0x%03x holds enabled error bits", status);

  // The clear could swallow the bit of a frame that ends within these few cycles. Post runs one frame at a
  // time, so frames end thousands of cycles apart and that cannot happen in these cases.
  bench_.apb_write(kRegIrqStatus, status);

  // A frame-done interrupt with nothing new to report cannot repeat, so stop the test
  if (!checker_.check((status & kIrqFrameDone) && done > frames_handled_,
                      "irq_frame_done high with IRQ_STATUS 0x%03x and %u frames counted done", status, done)) {
    std::fflush(stdout);
    std::exit(checker_.finish());
  }
  checker_.check(done <= bench_.tracker().completed(),
                 "%u frames counted done at cycle %llu, but only %u headers have their responses", done,
                 static_cast<ull>(bench_.cycle()), bench_.tracker().completed());

  // Each frame done must have raised its own bits, and MEM_ERROR only for a frame that owns an error
  const bool single = done == frames_handled_ + 1;
  while (frames_handled_ < std::min<uint32_t>(done, plans_.size())) {
    const uint32_t k = frames_handled_;
    checker_.check(bench_.tracker().done(k), "frame %u counted done before its header had a response", k);
    if (single) {
      const bool bad = bench_.tracker().memory_error(k);
      checker_.check(((status & kIrqMemError) != 0) == bad, "frame %u done with IRQ_STATUS 0x%03x, MEM_ERROR %s", k,
                     status, bad ? "expected" : "not expected");
    }
    const uint32_t expected = plans_[k]->expected_irq(bench_.tracker().memory_error(k));
    checker_.check((seen_irq_[k] & expected) == expected, "frame %u: interrupt bits 0x%03x never seen (saw 0x%03x)",
                   k, expected & ~seen_irq_[k], seen_irq_[k]);
    irq_checked_[k] = 1;
    ++frames_handled_;
    checker_.progress("frame %u done at cycle %llu (%u of %zu)", k, static_cast<ull>(bench_.cycle()), frames_handled_,
                      plans_.size());
  }

  // Let the registered outputs follow the clear
  for (int i = 0; i < 4; ++i) bench_.tick();
}

void CaseRunner::wait_frames() {
  bool error_pin = false;
  uint64_t next_progress = bench_.cycle() + kProgressInterval;
  while (frames_handled_ < plans_.size()) {
    bench_.tick();
    if (bench_.top().irq_frame_done) {
      checker_.check(bench_.tracker().completed() > frames_handled_,
                     "cycle %llu: irq_frame_done before the header of frame %u has its response",
                     static_cast<ull>(bench_.cycle()), frames_handled_);
      handle_frame_done();
    } else if (bench_.top().irq_error && !error_pin) {
      handle_error_rise();
    }
    error_pin = bench_.top().irq_error;
    if (bench_.cycle() >= next_progress) {
      next_progress += kProgressInterval;
      checker_.progress("cycle %llu: %u of %zu frames done, %llu W beats, %llu R beats, %llu errors",
                        static_cast<ull>(bench_.cycle()), frames_handled_, plans_.size(),
                        static_cast<ull>(bench_.memory().write_beats()), static_cast<ull>(bench_.memory().read_beats()),
                        static_cast<ull>(checker_.errors()));
    }
  }
}

void CaseRunner::drain() {
  const uint64_t limit = bench_.cycle() + kDrainLimit;
  auto quiet = [this] {
    bool idle = bench_.memory().idle() && bench_.timing().idle();
    for (uint32_t port = 0; port < 4; ++port) idle = idle && bench_.mmic(port).idle();
    return idle;
  };
  while (!quiet() && bench_.cycle() < limit) bench_.tick();
  checker_.check(quiet(), "traffic still in flight %llu cycles after the last frame: %u reads, %u writes",
                 static_cast<ull>(kDrainLimit), bench_.memory().outstanding_reads(),
                 bench_.memory().outstanding_writes());
}

void CaseRunner::check_counters() {
  uint64_t missing = 0;
  uint64_t chirps = 0;
  uint64_t doppler_saturation = 0;
  for (const auto &plan : plans_) {
    missing += plan->missing;
    chirps += plan->desc.chirps();
    doppler_saturation += plan->post_counts.doppler_saturation;
  }

  // Frame counters and the state left behind
  const uint32_t frames = static_cast<uint32_t>(plans_.size());
  checker_.check(bench_.apb_read(kCountFramesDone) == frames, "frames-done counter differs from %u", frames);
  checker_.check(bench_.apb_read(kCountFramesSkipped) == 0, "frames-skipped counter is not 0");
  const uint32_t missing_count = bench_.apb_read(kCountMissing);
  checker_.check(missing_count == saturate32(missing), "missing-fragment counter %u, model %llu", missing_count,
                 static_cast<ull>(missing));
  const uint32_t closed = bench_.apb_read(kCountChirpsClosed);
  checker_.check(closed == saturate32(chirps), "chirps-closed counter %u, expected %llu", closed,
                 static_cast<ull>(chirps));
  const uint32_t saturation = bench_.apb_read(kCountDopplerSaturation);
  checker_.check(saturation == saturate32(doppler_saturation), "Doppler saturation counter %u, model %llu",
                 saturation, static_cast<ull>(doppler_saturation));
  const uint32_t memory_errors = bench_.apb_read(kCountMemoryErrors);
  checker_.check(memory_errors == saturate32(bench_.memory().error_responses()),
                 "memory-error counter %u, %llu error responses given", memory_errors,
                 static_cast<ull>(bench_.memory().error_responses()));
  const uint32_t status = bench_.apb_read(kRegStatus);
  checker_.check(status == 0, "STATUS 0x%08x after the last frame, expected every buffer free and the ring empty",
                 status);
  checker_.check(bench_.apb_read(kRegRingConsumer) == producer_, "ring consumer index differs from the producer %u",
                 producer_);
  const uint32_t number = bench_.apb_read(kRegFrameNumber) & 0xFFFF;
  checker_.check(number == plans_.back()->number, "FRAME_NUMBER 0x%04x, expected 0x%04x", number,
                 plans_.back()->number);

  // Interrupt outputs follow IRQ_STATUS and IRQ_ENABLE
  const uint32_t irq = bench_.apb_read(kRegIrqStatus);
  note_status(irq);
  for (int i = 0; i < 4; ++i) bench_.tick();
  checker_.check(bench_.top().irq_frame_done == ((irq & kIrqFrameDone) != 0) &&
                     bench_.top().irq_error == ((irq & kIrqAll & ~kIrqFrameDone) != 0),
                 "interrupt outputs (%d, %d) do not follow IRQ_STATUS 0x%03x", bench_.top().irq_frame_done,
                 bench_.top().irq_error, irq);
  bench_.apb_write(kRegIrqEnable, 0);
  for (int i = 0; i < 4; ++i) bench_.tick();
  checker_.check(!bench_.top().irq_frame_done && !bench_.top().irq_error, "interrupt outputs high with IRQ_ENABLE 0");

  if (!spec_.check_port_counters) return;

  // Per-port counters from the faults of the frames
  uint32_t aligner_late = 0;
  for (uint32_t port = 0; port < 4; ++port) {
    uint32_t bad_header = 0;
    uint32_t crc = 0;
    uint32_t length = 0;
    uint32_t duplicate = 0;
    uint32_t gaps = 0;
    for (const auto &plan : plans_) {
      aligner_late += plan->aligner_late[port];
      uint32_t next = 0;
      for (uint32_t c = 0; c < plan->desc.chirps(); ++c) {
        const Fault fault = plan->fault_of(c, port);
        if (header_fault(fault)) ++bad_header;
        if (fault == Fault::kCrc) ++crc;
        if (length_fault(fault)) ++length;
        if (fault == Fault::kDuplicate) ++duplicate;

        // An accepted header moves the next expected index, whatever happens to the rest of its fragment
        if (fault == Fault::kDrop || header_fault(fault)) continue;
        if (c > next) ++gaps;
        next = c + 1;
      }
    }
    const uint32_t got_bad = bench_.apb_read(kCountBadHeader + 4 * port);
    checker_.check(got_bad == bad_header, "port %u: %u bad headers counted, %u sent", port, got_bad, bad_header);
    const uint32_t got_crc = bench_.apb_read(kCountCrc + 4 * port);
    checker_.check(got_crc == crc, "port %u: %u CRC errors counted, %u sent", port, got_crc, crc);
    const uint32_t got_length = bench_.apb_read(kCountLength + 4 * port);
    checker_.check(got_length == length, "port %u: %u length errors counted, %u sent", port, got_length, length);
    const uint32_t got_duplicate = bench_.apb_read(kCountLateDuplicate + 4 * port);
    checker_.check(got_duplicate == duplicate, "port %u: %u late or duplicate fragments counted, %u sent", port,
                   got_duplicate, duplicate);
    const uint32_t got_gaps = bench_.apb_read(kCountGap + 4 * port);
    checker_.check(got_gaps == gaps, "port %u: %u sequence gaps counted, %u expected", port, got_gaps, gaps);
  }
  const uint32_t got_late = bench_.apb_read(kCountAlignerLate);
  checker_.check(got_late == aligner_late, "%u fragments counted late at the aligner, %u sent late", got_late,
                 aligner_late);
}

void CaseRunner::check_latency() {
  const FramePlan &plan = *plans_.back();
  const uint32_t index = static_cast<uint32_t>(plans_.size() - 1);
  uint64_t last_trailer = 0;
  for (uint32_t port = 0; port < 4; ++port) {
    last_trailer = std::max(last_trailer, bench_.mmic(port).last_trailer(plan.number));
  }
  const uint64_t header = bench_.tracker().header_cycle(index);
  const uint64_t record = bench_.tracker().last_record_cycle(index);
  const uint64_t latency = header - last_trailer;
  checker_.progress("frame latency %llu cycles from the last trailer (cycle %llu) to the header response (cycle %llu); "
                    "the last record response came after %llu cycles; target %llu",
                    static_cast<ull>(latency), static_cast<ull>(last_trailer), static_cast<ull>(header),
                    static_cast<ull>(record > last_trailer ? record - last_trailer : 0),
                    static_cast<ull>(spec_.latency_target));
  checker_.check(latency <= spec_.latency_target, "frame latency %llu cycles exceeds the target of %llu",
                 static_cast<ull>(latency), static_cast<ull>(spec_.latency_target));
}

int CaseRunner::run() {
  if (!plan()) return checker_.finish();
  if (spec_.probe) {
    std::vector<const FramePlan *> plans;
    for (const auto &plan : plans_) plans.push_back(plan.get());
    if (!spec_.probe->planned(plans, checker_)) return checker_.finish();
  }
  configure();
  if (spec_.probe) {
    spec_.probe->attach(bench_, checker_);
    bench_.on_cycle([this](uint64_t cycle) { spec_.probe->cycle(bench_, cycle); });
  }
  schedule();
  wait_frames();
  drain();
  check_counters();

  // RAW_INCOMPLETE only where the memory saw a capture end early
  uint32_t seen = 0;
  bool cut = false;
  for (size_t k = 0; k < plans_.size(); ++k) {
    seen |= seen_irq_[k];
    cut = cut || plans_[k]->raw_incomplete != 0;
  }
  checker_.check(cut || !(seen & kIrqRawIncomplete), "RAW_INCOMPLETE raised, but the memory saw every capture whole");
  if (spec_.latency_target > 0) check_latency();
  if (spec_.check_observe) check_observe(bench_, plans_, spec_, checker_);
  if (spec_.probe) spec_.probe->finish(bench_, checker_);
  return checker_.finish();
}

}  // namespace top_tb
