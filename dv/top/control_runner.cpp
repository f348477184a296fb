// Runner of the control cases
#include "control_runner.h"

#include <algorithm>
#include <map>

#include "tables.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint32_t kIdValue = 0x48525350;
constexpr uint32_t kVersionValue = 0x00010000;

// Fragments leave a few cycles after their trigger, so that the trigger count is never raced
constexpr uint64_t kTriggerLead = 4;

// Cycles after the CTRL write in which the abort may still be on its way to the ports and the memory port
// An AW or AR raised by the last of them may be taken later, and so may the AW of a burst whose first W
// beat went out by then.
constexpr uint64_t kAbortGrace = 2;

uint32_t saturate32(uint64_t value) { return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(value); }

uint32_t word_at(const uint8_t *bytes) {
  return uint32_t{bytes[0]} | uint32_t{bytes[1]} << 8 | uint32_t{bytes[2]} << 16 | uint32_t{bytes[3]} << 24;
}

bool bad_header(Fault fault) { return header_fault(fault); }

}  // namespace

ControlBench::ControlBench(hr_unit::Checker &checker, hr_unit::Random &random, VerilatedContext *context,
                           std::function<void(uint64_t)> watch)
    : Bench(checker, random, context), watch_(std::move(watch)) {
  Bench::on_cycle([this](uint64_t cycle) {
    watch_(cycle);
    if (handler_) handler_(cycle);
  });
}

ControlRunner::ControlRunner(const CaseSpec &spec, std::string scenes, hr_unit::Checker &checker,
                             VerilatedContext *context)
    : spec_(spec),
      scenes_(std::move(scenes)),
      checker_(checker),
      random_(spec.seed),
      bench_(checker, random_, context, [this](uint64_t cycle) { watch_requests(cycle); }) {
  bench_.memory().set_observer(this);
  bench_.on_pulse([this](const PulseEvent &event, uint64_t cycle) {
    if (event.kind == Pulse::kFrameStart && event.frame != kNoFrame) bench_.tracker().frame_started(event.frame, cycle);
  });
}

bool ControlRunner::prepare(const hr::Limits &limits) {
  std::map<uint32_t, const hr::Descriptor *> bank_owner;
  for (size_t k = 0; k < spec_.frames.size(); ++k) {
    const FrameSpec &frame = spec_.frames[k];
    auto plan = load_frame_plan(spec_, k, scenes_, limits, tables_, bank_owner, checker_);
    if (!plan) return false;
    const hr::Descriptor &desc = plan->desc;

    // Predict the frame
    plan->predict(tables_);
    const hr::ReportResult &report = plan->report;
    checker_.progress("frame %zu: N=%u K=%u T=%u D=%u C=%u bank %u; model gives %u detections, %zu records "
                      "(%u dropped, %u not forwarded), %u missing fragments",
                      k, desc.samples(), desc.kept_bins, desc.tx_count, desc.doppler(), desc.list_capacity, frame.bank,
                      report.detections, report.records.size(), report.dropped, report.not_forwarded, plan->missing);
    for (const FaultSpec &fault : plan->faults) {
      checker_.progress("frame %zu: %s fragment of chirp %u from MMIC %u", k, fault_name(fault.fault), fault.chirp,
                        fault.mmic);
    }
    checker_.check(report.detections >= spec_.min_detections, "frame %zu: scene gives %u detections, need %u", k,
                   report.detections, spec_.min_detections);
    bench_.tracker().add_frame(plan.get());
    plans_.push_back(std::move(plan));
  }
  post_errors_.assign(plans_.size(), {0, 0, 0, 0});
  for (uint32_t bank = 0; bank < 2; ++bank) {
    const auto owner = bank_owner.find(bank);
    bank_desc_[bank] = owner == bank_owner.end() ? nullptr : owner->second;
  }
  return checker_.errors() == 0;
}

void ControlRunner::start(uint32_t expected_frame, uint32_t irq_enable) {
  bench_.reset(10);
  checker_.progress("reset released at cycle %llu", static_cast<ull>(cycle()));
  checker_.check(bench_.apb_read(kRegId) == kIdValue, "ID register differs from 0x%08x", kIdValue);
  checker_.check(bench_.apb_read(kRegVersion) == kVersionValue, "VERSION register differs");
  check_status(0xFFFFFFFF, kStatusAbortDone, "after reset");

  bench_.memory().configure(spec_.memory);
  if (spec_.policy) bench_.memory().set_write_policy(spec_.policy);
  for (const ErrorRule &rule : spec_.errors) bench_.memory().add_error(rule);
  bench_.tracker().set_regions(spec_.cube_a, spec_.cube_b, spec_.spare);
  const uint64_t bases[3] = {spec_.cube_a, spec_.cube_b, spec_.spare};
  const uint16_t registers[3] = {kRegCubeA, kRegCubeB, kRegSpare};
  for (int i = 0; i < 3; ++i) {
    bench_.apb_write(registers[i], static_cast<uint32_t>(bases[i]) & 0xFFFFF000u);
    bench_.apb_write(registers[i] + 4, static_cast<uint32_t>(bases[i] >> 32) & 0xFF);
  }
  set_expected_frame(expected_frame);
  set_irq_enable(irq_enable);
}

void ControlRunner::set_irq_enable(uint32_t bits) {
  irq_enable_ = bits;
  bench_.apb_write(kRegIrqEnable, bits);
}

void ControlRunner::set_expected_frame(uint32_t number) {
  bench_.apb_write(kRegExpectedFrame, number);
  const uint32_t got = bench_.apb_read(kRegExpectedFrame);
  checker_.check(got == (number & 0xFFFF), "EXPECTED_FRAME reads 0x%08x after writing 0x%04x", got, number);
}

void ControlRunner::write_tables(uint32_t bank) {
  const hr::Descriptor *desc = bank_desc_[bank];
  if (!checker_.check(desc != nullptr, "no frame of the case uses bank %u", bank)) return;
  checker_.progress("writing table bank %u at cycle %llu", bank, static_cast<ull>(cycle()));
  for (uint32_t n = 0; n < desc->samples(); ++n) {
    bench_.apb_write(range_window_address(bank, n), static_cast<uint16_t>(tables_.range_window[bank][n]));
  }
  for (uint32_t d = 0; d < desc->doppler(); ++d) {
    bench_.apb_write(doppler_window_address(bank, d), static_cast<uint16_t>(tables_.doppler_window[bank][d]));
  }
  for (uint32_t rx = 0; rx < 16; ++rx) bench_.apb_write(rx_cal_address(bank, rx), cal_word(tables_.rx_cal[bank][rx]));
  for (uint32_t v = 0; v < desc->channels(); ++v) {
    bench_.apb_write(va_cal_address(bank, v), cal_word(tables_.va_cal[bank][v]));
    bench_.apb_write(antenna_address(bank, v), tables_.antenna[bank][v]);
  }
  const uint32_t cal = bench_.apb_read(rx_cal_address(bank, 3));
  checker_.check(cal == cal_word(tables_.rx_cal[bank][3]), "RX calibration bank %u entry 3 reads 0x%08x", bank, cal);
}

void ControlRunner::push(const uint32_t words[16], bool ring_full) {
  // A full ring's producer entry is the consumer's, so only the producer write is tried
  if (!ring_full) {
    const uint16_t entry = static_cast<uint16_t>(kRegDescriptors + 0x40 * (producer_ % 4));
    for (int i = 0; i < 16; ++i) bench_.apb_write(static_cast<uint16_t>(entry + 4 * i), words[i]);
  }
  bench_.apb_write(kRegRingProducer, (producer_ + 1) % 8, ring_full);
  if (!ring_full) producer_ = (producer_ + 1) % 8;
  const uint32_t got = bench_.apb_read(kRegRingProducer);
  checker_.check(got == producer_, "RING_PRODUCER reads %u, expected %u", got, producer_);
}

void ControlRunner::push(const hr::Descriptor &desc) {
  uint32_t words[16];
  hr::encode_descriptor(desc, words);
  push(words);
}

void ControlRunner::enable() {
  bench_.apb_write(kRegCtrl, kCtrlEnable);
  checker_.progress("enabled at cycle %llu", static_cast<ull>(cycle()));
}

uint64_t ControlRunner::send(uint32_t index, uint64_t start, uint32_t number) {
  FramePlan &plan = *plans_[index];
  const FrameSpec &frame = spec_.frames[index];
  plan.number = number & 0xFFFF;
  Flight flight;
  flight.index = index;
  flights_.push_back(flight);
  bench_.timing().schedule(start, {Pulse::kFrameStart, index, 0});

  // Triggers, and each fragment after its own trigger in chirp order, so a late fragment holds up its port
  uint64_t last_trigger = start;
  const uint32_t chirps = plan.desc.chirps();
  for (uint32_t c = 0; c < chirps; ++c) {
    uint64_t trigger = start + frame.first_trigger + frame.trigger_offset(c);
    if (c + 1 == chirps) trigger += frame.last_trigger_delay;
    bench_.timing().schedule(trigger, {Pulse::kChirpTrigger, index, c});
    last_trigger = trigger;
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
      bench_.mmic(port).set_timing(spec_.link);
      bench_.mmic(port).queue(order);
    }
  }
  checker_.progress("frame %u (number 0x%04x): frame_start at cycle %llu, last trigger at cycle %llu", index,
                    plan.number, static_cast<ull>(start), static_cast<ull>(last_trigger));
  return last_trigger;
}

void ControlRunner::drop_flight(uint32_t index) {
  for (Flight &flight : flights_) {
    if (flight.index == index && !flight.done) flight.dropped = true;
  }
}

void ControlRunner::pulse_frame_start(uint64_t at) { bench_.timing().schedule(at, {Pulse::kFrameStart, kNoFrame, 0}); }

void ControlRunner::step() {
  bench_.tick();
  const Vtb &top = bench_.top();
  if (aborting_) abort_cycle_checks();
  if (auto_irq_) {
    if (top.irq_frame_done) {
      handle_frame_done();
    } else if (top.irq_error && !error_pin_) {
      read_irq();
    }
  }
  error_pin_ = bench_.top().irq_error;
}

bool ControlRunner::run_until(const std::function<bool()> &condition, uint64_t limit, const char *what) {
  const uint64_t end = cycle() + limit;
  while (!condition() && cycle() < end) step();
  return checker_.check(condition(), "%s did not happen within %llu cycles (cycle %llu)", what,
                        static_cast<ull>(limit), static_cast<ull>(cycle()));
}

bool ControlRunner::wait_done(uint32_t index, uint64_t limit) {
  const bool ok = run_until(
      [this, index] {
        for (const Flight &flight : flights_) {
          if (flight.index == index) return flight.done;
        }
        return false;
      },
      limit, "frame done");
  if (!ok) checker_.progress("frame %u not done at cycle %llu", index, static_cast<ull>(cycle()));
  return ok;
}

void ControlRunner::run_for(uint64_t cycles) {
  const uint64_t end = cycle() + cycles;
  while (cycle() < end) step();
}

void ControlRunner::note_irq(uint32_t status) {
  uint32_t allowed = kIrqFrameDone | allowed_irq_;
  for (Flight &flight : flights_) {
    if (flight.done || flight.dropped) continue;
    flight.seen |= status;
    const bool error = bench_.tracker().memory_error(flight.index) || bench_.memory().error_responses() > 0;
    allowed |= plans_[flight.index]->expected_irq(error);
  }

  // A fragment whose header came at or after its chirp's cutoff is late at the aligner
  if ((status & ~allowed & kIrqIngressError) && bench_.tracker().late_at_aligner()) allowed |= kIrqIngressError;
  checker_.check((status & ~allowed) == 0, "cycle %llu: IRQ_STATUS 0x%03x has bits 0x%03x that nothing explains",
                 static_cast<ull>(cycle()), status, status & ~allowed);
}

uint32_t ControlRunner::read_irq() {
  const uint32_t status = bench_.apb_read(kRegIrqStatus);
  check_frame_done_bits(status, cycle(), checker_);
  note_irq(status);
  return status;
}

void ControlRunner::handle_frame_done() {
  const bool error_pin = bench_.top().irq_error;
  const uint32_t status = read_irq();
  const uint32_t done = bench_.apb_read(kCountFramesDone);
  if (!checker_.check((status & kIrqFrameDone) && done > frames_done_,
                      "cycle %llu: irq_frame_done high with IRQ_STATUS 0x%03x and %u frames counted done",
                      static_cast<ull>(cycle()), status, done)) {
    std::fflush(stdout);
    std::exit(checker_.finish());
  }

  // Frames finish in the order they started, skipping the dropped ones
  const bool single = done == frames_done_ + 1;
  while (frames_done_ < done) {
    Flight *next = nullptr;
    for (Flight &flight : flights_) {
      if (!flight.done && !flight.dropped) {
        next = &flight;
        break;
      }
    }
    if (!checker_.check(next != nullptr, "cycle %llu: %u frames counted done, but no frame is in flight",
                        static_cast<ull>(cycle()), done)) {
      std::fflush(stdout);
      std::exit(checker_.finish());
    }
    const uint32_t k = next->index;
    checker_.check(bench_.tracker().done(k), "frame %u counted done before its header had a response", k);
    const uint32_t expected = plans_[k]->expected_irq(bench_.tracker().memory_error(k));
    checker_.check((next->seen & expected) == expected, "frame %u: interrupt bits 0x%03x never seen (saw 0x%03x)", k,
                   expected & ~next->seen, next->seen);

    if (exact_memory_error_ && single) {
      const bool bad = bench_.tracker().memory_error(k);
      checker_.check(((status & kIrqMemError) != 0) == bad, "frame %u done with IRQ_STATUS 0x%03x, MEM_ERROR %s", k,
                     status, bad ? "expected" : "not expected");
    }

    // MEM_ERROR is set in the cycle of FRAME_DONE, so both registered lines rise together
    if (bench_.tracker().memory_error(k) && (irq_enable_ & kIrqMemError)) {
      checker_.check(error_pin, "frame %u: irq_error low when irq_frame_done rose for a frame with a memory error", k);
    }
    next->done = true;
    ++frames_done_;
    checker_.progress("frame %u done at cycle %llu", k, static_cast<ull>(cycle()));
  }

  // Clear what was read, then let the registered outputs follow
  bench_.apb_write(kRegIrqStatus, status);
  for (int i = 0; i < 4; ++i) bench_.tick();
}

void ControlRunner::abort_cycle_checks() {
  if (cycle() <= abort_cycle_ + kAbortGrace) return;
  const Vtb &top = bench_.top();
  const bool ready = top.s0_axis_tready && top.s1_axis_tready && top.s2_axis_tready && top.s3_axis_tready;
  if (!ready && !tready_reported_) {
    tready_reported_ = true;
    checker_.check(false, "cycle %llu: tready low on a port while the abort runs", static_cast<ull>(cycle()));
  }
  if (top.irq_frame_done && !frame_done_reported_) {
    frame_done_reported_ = true;
    checker_.check(false, "cycle %llu: irq_frame_done high while the abort runs", static_cast<ull>(cycle()));
  }
}

void ControlRunner::snapshot() {
  counters_before_.clear();
  for (uint16_t address = kCountFirst; address <= kCountLast; address += 4) {
    counters_before_.push_back(bench_.apb_read(address));
  }
  number_before_ = bench_.apb_read(kRegFrameNumber) & 0xFFFF;
  done_before_ = bench_.apb_read(kCountFramesDone);
  skipped_before_ = bench_.apb_read(kCountFramesSkipped);
  snapshot_taken_ = true;
}

void ControlRunner::begin_abort() {
  if (!snapshot_taken_) snapshot();
  snapshot_taken_ = false;

  // Start from a clear IRQ_STATUS, so that irq_error rises with ABORT_DONE alone
  const uint32_t status = read_irq();
  bench_.apb_write(kRegIrqStatus, status);

  bench_.apb_write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  aborting_ = true;
  abort_cycle_ = cycle();
  last_response_ = cycle();
  w_beats_by_grace_ = bench_.memory().write_beats();
  tready_reported_ = false;
  frame_done_reported_ = false;
  checker_.progress("abort written at cycle %llu with %u reads and %u writes outstanding", static_cast<ull>(cycle()),
                    bench_.memory().outstanding_reads(), bench_.memory().outstanding_writes());
  bench_.tracker().drop_in_flight();
  for (Flight &flight : flights_) flight.dropped = flight.dropped || !flight.done;
  for (uint32_t port = 0; port < 4; ++port) bench_.mmic(port).drop_orders();
}

uint64_t ControlRunner::finish_abort(uint64_t bound, bool second_write, bool start_during) {
  if (start_during) pulse_frame_start(cycle() + 1);

  // CTRL.ABORT reads 1 while transactions are still outstanding
  const bool busy_before = !bench_.memory().idle();
  const uint32_t ctrl = bench_.apb_read(kRegCtrl);
  if (busy_before && !bench_.memory().idle()) {
    checker_.check((ctrl & kCtrlAbort) != 0, "CTRL reads 0x%08x while the abort runs, ABORT not set", ctrl);
  }
  if (second_write && !bench_.memory().idle()) {
    bench_.apb_write(kRegCtrl, kCtrlEnable | kCtrlAbort);
    checker_.progress("second abort write at cycle %llu with %u reads and %u writes outstanding",
                      static_cast<ull>(cycle()), bench_.memory().outstanding_reads(),
                      bench_.memory().outstanding_writes());
  } else if (second_write) {
    checker_.check(false, "no transaction outstanding for the second abort write, so it was not tried");
  }

  // Wait for ABORT_DONE through irq_error
  const uint64_t limit = cycle() + 20000;
  uint64_t done_cycle = 0;
  while (cycle() < limit) {
    bench_.tick();
    abort_cycle_checks();
    if (!bench_.top().irq_error) continue;
    done_cycle = cycle();
    break;
  }
  if (!checker_.check(done_cycle != 0, "no ABORT_DONE interrupt within 20,000 cycles of the abort")) {
    aborting_ = false;
    return 0;
  }
  const uint64_t after = done_cycle - last_response_;
  checker_.progress("irq_error rose at cycle %llu, %llu cycles after the later of the abort write and the last "
                    "response", static_cast<ull>(done_cycle), static_cast<ull>(after));
  checker_.check(bench_.memory().outstanding_reads() == 0 && bench_.memory().outstanding_writes() == 0,
                 "ABORT_DONE with %u reads and %u writes outstanding", bench_.memory().outstanding_reads(),
                 bench_.memory().outstanding_writes());
  checker_.check(bench_.memory().idle(), "ABORT_DONE with W beats sent for no issued burst or a burst half sent");
  checker_.check(after <= bound, "ABORT_DONE %llu cycles after the abort write or the last response, bound %llu",
                 static_cast<ull>(after), static_cast<ull>(bound));

  // State after the abort
  const uint32_t status = bench_.apb_read(kRegIrqStatus);
  checker_.check((status & kIrqAbortDone) != 0 && (status & (kIrqFrameDone | kIrqMemError)) == 0,
                 "IRQ_STATUS 0x%03x after the abort, expected ABORT_DONE and neither FRAME_DONE nor MEM_ERROR", status);
  check_status(0xFFFFFFFF, kStatusAbortDone, "after the abort");
  const uint32_t ctrl_after = bench_.apb_read(kRegCtrl);
  checker_.check(ctrl_after == kCtrlEnable, "CTRL reads 0x%08x after the abort, expected ENABLE alone", ctrl_after);
  const uint32_t consumer = bench_.apb_read(kRegRingConsumer);
  checker_.check(consumer == producer_, "RING_CONSUMER %u after the abort, producer %u", consumer, producer_);
  const uint32_t number = bench_.apb_read(kRegFrameNumber) & 0xFFFF;
  checker_.check(number == number_before_, "FRAME_NUMBER 0x%04x after the abort, 0x%04x before it", number,
                 number_before_);
  const uint32_t done = bench_.apb_read(kCountFramesDone);
  checker_.check(done == done_before_, "frames-done counter %u after the abort, %u before it", done, done_before_);
  const uint32_t skipped = bench_.apb_read(kCountFramesSkipped);
  checker_.check(skipped == skipped_before_, "frames-skipped counter %u after the abort, %u before it", skipped,
                 skipped_before_);
  for (size_t i = 0; i < counters_before_.size(); ++i) {
    const uint16_t address = static_cast<uint16_t>(kCountFirst + 4 * i);
    const uint32_t value = bench_.apb_read(address);
    checker_.check(value >= counters_before_[i], "counter 0x%04x is %u after the abort, %u before it", address, value,
                   counters_before_[i]);
  }

  // No frame-done interrupt for the dropped frames, and no traffic while idle
  bench_.apb_write(kRegIrqStatus, status);
  for (int i = 0; i < 4; ++i) bench_.tick();
  const uint64_t quiet_end = cycle() + 3000;
  while (cycle() < quiet_end) {
    bench_.tick();
    abort_cycle_checks();
  }
  const uint32_t later = bench_.apb_read(kRegIrqStatus);
  checker_.check((later & (kIrqFrameDone | kIrqAbortDone)) == 0,
                 "IRQ_STATUS 0x%03x 3,000 cycles after the abort was cleared", later);
  aborting_ = false;
  bench_.timing().clear();
  error_pin_ = bench_.top().irq_error;
  return done_cycle;
}

void ControlRunner::reset_block(uint32_t cycles) {
  checker_.progress("reset at cycle %llu with %u reads and %u writes outstanding, W burst %s",
                    static_cast<ull>(cycle()), bench_.memory().outstanding_reads(),
                    bench_.memory().outstanding_writes(), write_burst_partial() ? "half sent" : "not half sent");
  bench_.tracker().drop_in_flight();
  for (Flight &flight : flights_) flight.dropped = flight.dropped || !flight.done;
  bench_.timing().clear();
  for (uint32_t port = 0; port < 4; ++port) bench_.mmic(port).drop_orders();
  bench_.reset(cycles);
  burst_ends_.clear();
  aw_beats_ = bench_.memory().write_beats();
  aw_base_ = aw_beats_;
  frames_done_ = 0;
  producer_ = 0;
  error_pin_ = false;
}

bool ControlRunner::write_burst_partial() {
  const uint64_t sent = bench_.memory().write_beats();
  uint64_t previous = aw_base_;
  while (!burst_ends_.empty() && burst_ends_.front() <= sent) {
    previous = burst_ends_.front();
    burst_ends_.pop_front();
  }
  aw_base_ = previous;
  return sent > previous;
}

// Note when the pending AW and AR were raised, and count the W beats sent by the end of the abort's grace
// The memory reports a request in the cycle it is taken, before this watch runs.
void ControlRunner::watch_requests(uint64_t cycle_now) {
  const Vtb &top = bench_.top();
  if (!aw_waiting_) aw_raised_ = cycle_now;
  aw_waiting_ = top.m_axi_awvalid && !top.m_axi_awready;
  if (!ar_waiting_) ar_raised_ = cycle_now;
  ar_waiting_ = top.m_axi_arvalid && !top.m_axi_arready;
  if (aborting_ && cycle_now <= abort_cycle_ + kAbortGrace) w_beats_by_grace_ = bench_.memory().write_beats();
}

void ControlRunner::write_issued(const Burst &burst, uint64_t cycle_now) {
  const uint64_t beats_before = aw_beats_;
  beats_issued_[burst.id % 16] += burst.beats;
  aw_beats_ += burst.beats;
  burst_ends_.push_back(aw_beats_);
  ++writes_at_[burst.address];
  if (aborting_) {
    // Take the AW if it was raised by the end of the grace, or if its first W beat went out by then
    const uint64_t grace_end = abort_cycle_ + kAbortGrace;
    const uint64_t raised = aw_waiting_ ? aw_raised_ : cycle_now;
    const bool data_ahead = w_beats_by_grace_ > beats_before;
    checker_.check(raised <= grace_end || data_ahead,
                   "cycle %llu: AW id %u at 0x%llx raised at cycle %llu with no W beat sent by cycle %llu, "
                   "after the abort began at cycle %llu",
                   static_cast<ull>(cycle_now), burst.id, static_cast<ull>(burst.address), static_cast<ull>(raised),
                   static_cast<ull>(grace_end), static_cast<ull>(abort_cycle_));
    return;
  }
  bench_.tracker().write_issued(burst, cycle_now);
}

void ControlRunner::charge_error(const Burst &burst) {
  if (burst.response == 0 || aborting_) return;
  const int requester = burst.id == kIdDoppler ? 1 : burst.id == kIdAngle ? 2 : burst.id == kIdReport ? 3 : -1;
  if (requester < 0) return;
  for (const Flight &flight : flights_) {
    if (bench_.tracker().in_post(flight.index)) ++post_errors_[flight.index][requester];
  }
}

void ControlRunner::write_completed(const Burst &burst, uint64_t cycle_now) {
  last_response_ = cycle_now;
  beats_answered_[burst.id % 16] += burst.beats;
  charge_error(burst);
  bench_.tracker().write_completed(burst, cycle_now);
}

void ControlRunner::read_issued(const Burst &burst, uint64_t cycle_now) {
  ++reads_issued_[burst.id % 16];
  if (aborting_) {
    const uint64_t grace_end = abort_cycle_ + kAbortGrace;
    const uint64_t raised = ar_waiting_ ? ar_raised_ : cycle_now;
    checker_.check(raised <= grace_end, "cycle %llu: AR id %u at 0x%llx raised at cycle %llu, after the abort began "
                   "at cycle %llu",
                   static_cast<ull>(cycle_now), burst.id, static_cast<ull>(burst.address), static_cast<ull>(raised),
                   static_cast<ull>(abort_cycle_));
    return;
  }
  bench_.tracker().read_issued(burst, cycle_now);
}

void ControlRunner::read_completed(const Burst &burst, uint64_t cycle_now) {
  last_response_ = cycle_now;
  charge_error(burst);
  bench_.tracker().read_completed(burst, cycle_now);
}

void ControlRunner::check_status(uint32_t mask, uint32_t expected, const char *when) {
  const uint32_t status = bench_.apb_read(kRegStatus);
  checker_.check((status & mask) == expected, "STATUS 0x%08x %s, expected 0x%08x under mask 0x%08x", status, when,
                 expected, mask);
}

std::array<uint32_t, 64> ControlRunner::expected_stats(uint32_t index,
                                                       const std::array<uint32_t, 4> &memory_errors) const {
  const FramePlan &plan = *plans_[index];
  std::array<uint32_t, 64> words{};

  // Chirps by the fragments they closed with
  for (uint32_t c = 0; c < plan.desc.chirps(); ++c) {
    uint32_t good = 0;
    for (uint32_t m = 0; m < 4; ++m) good += plan.good[size_t{c} * 4 + m];
    if (good == 4) ++words[0];
    if (good < 4) ++words[1];
    if (good == 0) ++words[2];
    for (uint32_t m = 0; m < 4; ++m) words[34 + m] += plan.good[size_t{c} * 4 + m];
  }

  // Port outcomes of the faults, where a dropped or bad-header fragment leaves the expected index alone
  for (uint32_t port = 0; port < 4; ++port) {
    uint32_t next = 0;
    for (uint32_t c = 0; c < plan.desc.chirps(); ++c) {
      const Fault fault = plan.fault_of(c, port);
      if (bad_header(fault)) ++words[3 + port];
      if (fault == Fault::kCrc) ++words[7 + port];
      if (length_fault(fault)) ++words[11 + port];
      if (fault == Fault::kDuplicate) ++words[19 + port];
      if (fault == Fault::kDrop || bad_header(fault)) continue;
      if (c > next) ++words[15 + port];
      next = c + 1;
    }
  }

  // Fragments late at the aligner and headers that joined a chirp, both by the stamps
  for (uint32_t m = 0; m < 4; ++m) {
    words[38 + m] = plan.aligner_late[m];
    words[55 + m] = plan.joined[m];
  }
  words[23] = words[38] + words[39] + words[40] + words[41];

  // Chain counts of the model, where the block splits some by step or lane and the model gives the sums
  words[24] = saturate32(plan.ingest_counts.range_saturation);
  words[25] = saturate32(plan.post_counts.doppler_saturation);
  words[26] = saturate32(plan.ingest_counts.intf_flagged);
  words[27] = saturate32(plan.ingest_counts.adc_saturated);
  words[28] = plan.report.detections;
  words[29] = static_cast<uint32_t>(plan.report.records.size());
  for (int i = 0; i < 4; ++i) words[30 + i] = memory_errors[i];
  words[46] = saturate32(plan.ingest_counts.cal_saturation);
  words[53] = plan.number & 0xFFFF;
  words[54] = plan.desc.tag & 0xFFFF;
  words[59] = saturate32(plan.report.angle_saturation);
  words[60] = saturate32(plan.post_counts.map_clamp);
  return words;
}

void ControlRunner::check_stats(uint32_t index, const std::array<uint32_t, 4> &memory_errors) {
  FramePlan &plan = *plans_[index];
  std::vector<uint8_t> bytes(256);
  bench_.memory().read(plan.desc.list_address + plan.stats_offset(), bytes.data(), bytes.size());
  std::array<uint32_t, 64> got_words{};
  for (uint32_t word = 0; word < 64; ++word) got_words[word] = word_at(&bytes[4 * word]);

  const std::array<uint32_t, 64> want = expected_stats(index, memory_errors);

  // Words split by step or lane are checked as sums, and the arrival offsets not at all
  const uint32_t sums[3][3] = {{47, 48, 24}, {49, 50, 26}, {51, 52, 27}};
  for (const auto &sum : sums) {
    const uint32_t total = got_words[sum[0]] + got_words[sum[1]];
    checker_.check(total == want[sum[2]], "frame %u: statistics words %u and %u add up to %u, expected %u", index,
                   sum[0], sum[1], total, want[sum[2]]);
  }
  uint32_t wrong = 0;
  for (uint32_t word = 0; word < 64; ++word) {
    const bool unchecked = (word >= 42 && word <= 45) || (word >= 47 && word <= 52);
    const uint32_t got = got_words[word];
    if (unchecked || got == want[word]) continue;
    ++wrong;
    checker_.check(false, "frame %u: statistics word %u is %u, expected %u", index, word, got, want[word]);
  }
  checker_.check(wrong == 0, "frame %u: %u statistics words differ", index, wrong);
  checker_.progress("frame %u: statistics block checked, %u words differ", index, wrong);
}

void ControlRunner::check_counters(const std::vector<uint32_t> &done, uint32_t skipped, bool port_counters) {
  // Sums over the frames run since reset
  uint64_t missing = 0;
  uint64_t chirps = 0;
  uint64_t range_saturation = 0;
  uint64_t doppler_saturation = 0;
  uint64_t overflow = 0;
  std::array<uint32_t, 24> ports{};
  for (uint32_t k : done) {
    const FramePlan &plan = *plans_[k];
    missing += plan.missing;
    chirps += plan.desc.chirps();
    range_saturation += plan.ingest_counts.range_saturation;
    doppler_saturation += plan.post_counts.doppler_saturation;
    overflow += plan.report.dropped + plan.report.not_forwarded;
    const std::array<uint32_t, 64> stats = expected_stats(k, {0, 0, 0, 0});
    for (int i = 0; i < 21; ++i) ports[i] += stats[3 + i];
  }
  const std::pair<uint16_t, uint64_t> expected[] = {
      {kCountMissing, missing},
      {kCountChirpsClosed, chirps},
      {kCountFramesDone, done.size()},
      {kCountFramesSkipped, skipped},
      {kCountRangeSaturation, range_saturation},
      {kCountDopplerSaturation, doppler_saturation},
      {kCountListOverflow, overflow},
      {kCountMemoryErrors, bench_.memory().error_responses()},
  };
  for (const auto &[address, value] : expected) {
    const uint32_t got = bench_.apb_read(address);
    checker_.check(got == saturate32(value), "counter 0x%04x is %u, expected %llu", address, got,
                   static_cast<ull>(value));
  }
  if (!port_counters) return;
  for (uint32_t port = 0; port < 4; ++port) {
    const std::pair<uint16_t, uint32_t> per_port[] = {
        {kCountBadHeader, ports[port]},          {kCountCrc, ports[4 + port]},
        {kCountLength, ports[8 + port]},         {kCountGap, ports[12 + port]},
        {kCountLateDuplicate, ports[16 + port]},
    };
    for (const auto &[base, value] : per_port) {
      const uint16_t address = static_cast<uint16_t>(base + 4 * port);
      const uint32_t got = bench_.apb_read(address);
      checker_.check(got == value, "counter 0x%04x (port %u) is %u, expected %u", address, port, got, value);
    }
  }
  const uint32_t late = bench_.apb_read(kCountAlignerLate);
  checker_.check(late == ports[20], "aligner-late counter is %u, expected %u", late, ports[20]);
}

}  // namespace top_tb
