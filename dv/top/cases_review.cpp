// Top-level cases of the third design review

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <memory>

#include "hr_model_observe.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint64_t kRawBase = 0x3'0000'0000;

FrameSpec review_frame(uint32_t log2_samples, uint32_t kept_bins, std::vector<uint32_t> tx_sequence,
                       uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, log2_samples, kept_bins, tx_sequence, 4, 4, index);
  frame.trigger_period = 800;
  frame.desc.frame_timeout = 40000;
  return frame;
}

// Delay the fragment of one MMIC past the first headers of chirp + 3, with the port's next three fragments behind
// it so that the port keeps chirp order
void send_after_later_chirp(FrameSpec &frame, uint32_t chirp, uint32_t mmic, uint32_t cycles) {
  for (uint32_t k = 0; k < 4; ++k) {
    frame.delays.push_back({chirp + k, mmic, cycles - std::min(cycles, k * frame.trigger_period)});
  }
}

// Fragment of a frame decided by a later chirp's header
struct Expectation {
  uint32_t chirp = 0;
  uint32_t mmic = 0;
  hr::StampOutcome outcome = hr::StampOutcome::kNone;
};

const char *outcome_text(uint8_t outcome) {
  switch (static_cast<hr::StampOutcome>(outcome)) {
    case hr::StampOutcome::kGood: return "good";
    case hr::StampOutcome::kMissing: return "missing";
    case hr::StampOutcome::kLate: return "late";
    default: return "not at the aligner";
  }
}

// Check the outcome that the tracker gave each listed fragment from its stamps, and that a header of a later
// chirp set the cutoff
void check_outcomes(const FramePlan &plan, const std::vector<Expectation> &expected, hr_unit::Checker &checker) {
  for (const Expectation &entry : expected) {
    const size_t bit = size_t{entry.chirp} * 4 + entry.mmic;
    if (!checker.check(bit < plan.outcome.size(), "chirp %u MMIC %u has no outcome", entry.chirp, entry.mmic)) {
      continue;
    }
    checker.progress("chirp %u MMIC %u: %s by its stamps, cutoff at cycle %llu set by %s", entry.chirp, entry.mmic,
                     outcome_text(plan.outcome[bit]), static_cast<ull>(plan.cutoff[bit]),
                     plan.by_later[bit] ? "a later chirp's header" : "the deadline");
    checker.check(plan.outcome[bit] == static_cast<uint8_t>(entry.outcome),
                  "chirp %u MMIC %u is %s by its stamps, the case needs it %s", entry.chirp, entry.mmic,
                  outcome_text(plan.outcome[bit]), outcome_text(static_cast<uint8_t>(entry.outcome)));
    checker.check(plan.by_later[bit] != 0, "chirp %u: the cutoff came from the deadline, not from a later chirp",
                  entry.chirp);
  }
}

class OutcomeProbe : public Probe {
 public:
  explicit OutcomeProbe(std::vector<Expectation> expected) : expected_(std::move(expected)) {}

  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    (void)checker;
    plan_ = plans.front();
    return true;
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    check_outcomes(*plan_, expected_, checker);
  }

 private:
  std::vector<Expectation> expected_;
  const FramePlan *plan_ = nullptr;
};

// Fragments whose headers come after the first header of chirp c + 3 and whose payloads also fail: a CRC error
// on MMIC 1, a long fragment on MMIC 2 and a short one on MMIC 3. Each counts at its port as that error and at the
// aligner as late.
CaseSpec late_faults() {
  CaseSpec spec;
  spec.name = "late-faults";
  spec.seed = 141;
  spec.cycle_limit = 400'000;
  FrameSpec frame = review_frame(6, 32, {0, 1}, 0);
  frame.desc.chirp_timeout = 4000;
  frame.faults = {{5, 1, Fault::kCrc}, {14, 2, Fault::kLong}, {23, 3, Fault::kShort}};
  send_after_later_chirp(frame, 5, 1, 2500);
  send_after_later_chirp(frame, 14, 2, 2500);
  send_after_later_chirp(frame, 23, 3, 2500);
  spec.frames = {frame};
  spec.skew = {0, 40, 80, 120};
  spec.memory.reorder = true;
  spec.check_port_counters = true;
  spec.check_observe = true;
  spec.probe = std::make_shared<OutcomeProbe>(std::vector<Expectation>{
      {5, 1, hr::StampOutcome::kLate}, {14, 2, hr::StampOutcome::kLate}, {23, 3, hr::StampOutcome::kLate}});
  return spec;
}

// The worked example of the close by a later chirp. Chirps 4 to 7 follow chirp 3 faster than its readout of 512
// cycles, so port 3's fragment of chirp 7 waits in the skid for the slot of chirp 4 until the skid is full, and the
// header of chirp 8 enters behind it. Once that header is taken, MMIC 0's trailer of chirp 5 follows 20 cycles
// later and MMIC 1's header of chirp 5 50 cycles later, both before the header of chirp 8 can leave the skid.
class ExampleProbe : public Probe {
 public:
  static constexpr uint64_t kTrailerAfter = 20;
  static constexpr uint64_t kHeaderAfter = 50;

  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    (void)checker;
    plan_ = plans.front();
    return true;
  }

  void cycle(Bench &bench, uint64_t cycle) override {
    if (header_ != 0) return;

    // A low tready means a full skid, and each later cycle without a beat taken may lose one beat of it
    const Vtb &top = bench.top();
    if (!top.s3_axis_tready) {
      last_low_ = cycle;
      idle_ = 0;
    } else if (!top.s3_axis_tvalid) {
      ++idle_;
    }
    for (const FragmentRecord &record : bench.mmic(3).records()) {
      if (record.frame_number != plan_->number || record.chirp != 8 || !record.header_seen) continue;
      header_ = record.header_cycle;
      bench.mmic(0).release_trailer(header_ + kTrailerAfter);
      released_ = bench.mmic(1).release(plan_->number, 5, header_ + kHeaderAfter);
    }
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    if (!checker.check(header_ != 0, "port 3 never took the header of chirp 8")) return;

    // The skid held at least 63 beats after its last full cycle. It drains at most one beat per cycle, and port 3
    // took a beat in every later cycle but the idle ones, so each idle cycle may have lost one of them.
    const uint64_t ahead = last_low_ == 0 || idle_ > 63 ? 0 : 63 - idle_;
    checker.progress("header of chirp 8 taken on port 3 at stamp %u, %llu cycles after its skid was last full, with "
                     "%llu idle cycles between, so at least %llu beats were ahead of it",
                     bench.stamp(header_), static_cast<ull>(header_ - last_low_), static_cast<ull>(idle_),
                     static_cast<ull>(ahead));
    checker.check(ahead >= 40, "fewer than 40 beats may have been ahead of the header of chirp 8 in port 3's skid");

    // MMIC 0's trailer and MMIC 1's header of chirp 5 as placed
    const FragmentRecord *trailer = find(bench, 0);
    const FragmentRecord *late = find(bench, 1);
    checker.check(released_ && late != nullptr && late->header_seen && late->header_cycle == header_ + kHeaderAfter,
                  "MMIC 1's header of chirp 5 not taken %llu cycles after the header of chirp 8",
                  static_cast<ull>(kHeaderAfter));
    checker.check(trailer != nullptr && trailer->trailer_seen && trailer->trailer_cycle == header_ + kTrailerAfter,
                  "MMIC 0's trailer of chirp 5 not taken %llu cycles after the header of chirp 8",
                  static_cast<ull>(kTrailerAfter));

    // Port 2 opened chirp 5, and the header of chirp 8 set its cutoff
    const FragmentRecord *opener = find(bench, 2);
    const size_t bit = 5 * 4;
    checker.check(opener != nullptr && plan_->cutoff.size() > bit && plan_->cutoff[bit] == header_,
                  "the cutoff of chirp 5 is not the stamp of port 3's header of chirp 8");
    if (opener != nullptr) {
      checker.progress("chirp 5 opened at stamp %u on port 2, deadline at stamp %u, cutoff at stamp %u",
                       bench.stamp(opener->header_cycle), bench.stamp(opener->header_cycle) + plan_->desc.chirp_timeout,
                       bench.stamp(header_));
    }
    check_outcomes(*plan_,
                   {{5, 0, hr::StampOutcome::kMissing},
                    {5, 1, hr::StampOutcome::kLate},
                    {5, 2, hr::StampOutcome::kGood},
                    {5, 3, hr::StampOutcome::kGood}},
                   checker);
  }

 private:
  const FragmentRecord *find(Bench &bench, uint32_t port) const {
    for (const FragmentRecord &record : bench.mmic(port).records()) {
      if (record.frame_number == plan_->number && record.chirp == 5 && record.copy == 0) return &record;
    }
    return nullptr;
  }

  const FramePlan *plan_ = nullptr;
  uint64_t header_ = 0;
  uint64_t last_low_ = 0;
  uint64_t idle_ = 0;
  bool released_ = false;
};

CaseSpec cutoff_example() {
  CaseSpec spec;
  spec.name = "cutoff-example";
  spec.seed = 142;
  spec.cycle_limit = 400'000;
  FrameSpec frame = review_frame(6, 32, {0, 1}, 0);
  frame.desc.chirp_timeout = 1000;

  // Chirp 7 comes before the readout of chirp 4 can begin, and chirp 8 right behind it
  frame.trigger_gaps = {{4, 125}, {5, 125}, {6, 125}, {7, 125}, {8, 40}};
  frame.holds = {{5, 0, true}, {5, 1, false}};

  // Port 2 opens chirp 5 and sends chirps 6 to 8 late, so that port 3 gives the first header of chirp 8
  for (uint32_t chirp = 6; chirp <= 8; ++chirp) frame.delays.push_back({chirp, 2, 400});
  spec.frames = {frame};
  spec.skew = {20, 20, 0, 10};
  spec.check_port_counters = true;
  spec.check_observe = true;
  spec.probe = std::make_shared<ExampleProbe>();
  return spec;
}

// Two frames capture into one region, the first frame up to its last chirp, which has no MMIC 0 fragment, and the
// second from its chirp 0. In raw-frame-order the memory takes no write from the deadline of the first frame's last
// chirp until both chirps have been read out, so the first frame's zero rows and the second frame's samples wait in
// the capture FIFO together. In raw-frame-order-full the first frame captures its last four chirps and the second
// all of its chirps at a 10 % W grant, which the cube writes alone need, so the capture FIFO fills and a capture
// of the second frame must end early.
class FrameOrderProbe : public Probe, public MemoryObserver {
 public:
  FrameOrderProbe(uint64_t hold_cycles, bool cut) : hold_cycles_(hold_cycles), cut_(cut) {}

  bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) override {
    (void)checker;
    plans_ = plans;
    return true;
  }

  void attach(Bench &bench, hr_unit::Checker &checker) override {
    (void)checker;
    bench.memory().add_watcher(this);
  }

  void set_cube_b(uint64_t base) { cube_b_ = base; }

  void cycle(Bench &bench, uint64_t cycle) override {
    if (hold_cycles_ > 0) hold(bench, cycle);

    // The region once the second frame is done
    if (region_.empty() && bench.tracker().done(1)) {
      const FramePlan &second = *plans_[1];
      region_.resize(second.raw_bytes());
      bench.memory().read(second.desc.raw_address, region_.data(), region_.size());
    }
  }

  // Hold the memory from the deadline of the first frame's last chirp
  void hold(Bench &bench, uint64_t cycle) {
    const FramePlan &first = *plans_[0];
    const uint32_t last_chirp = first.desc.chirps() - 1;
    if (hold_start_ == 0) {
      for (uint32_t port = 0; port < 4; ++port) {
        for (const FragmentRecord &record : bench.mmic(port).records()) {
          if (record.frame_number != first.number || record.chirp != last_chirp || !record.header_seen) continue;
          const uint64_t deadline = record.header_cycle + first.desc.chirp_timeout;
          hold_start_ = hold_start_ == 0 ? deadline : std::min(hold_start_, deadline);
        }
      }
    } else if (!holding_ && hold_end_ == 0 && cycle + 1 >= hold_start_) {
      holding_ = true;
      bench.memory().hold_writes(true);
    } else if (holding_ && cycle + 1 >= hold_start_ + hold_cycles_) {
      holding_ = false;
      hold_end_ = cycle + 1;
      raw_before_end_ = writes_.size();
      bench.memory().hold_writes(false);
    }
  }

  void write_issued(const Burst &burst, uint64_t cycle) override {
    if (burst.id == 0 && burst.address >= cube_b_ && hold_end_ != 0) {
      second_rows_.push_back(cycle);
      return;
    }
    if (burst.id != 1) return;
    writes_.push_back({burst.serial, burst.address, cycle, {}});
  }

  void write_completed(const Burst &burst, uint64_t cycle) override {
    (void)cycle;
    for (Write &write : writes_) {
      if (write.serial == burst.serial) write.data = burst.data;
    }
  }

  void read_issued(const Burst &burst, uint64_t cycle) override {
    (void)burst;
    (void)cycle;
  }

  void read_completed(const Burst &burst, uint64_t cycle) override {
    (void)burst;
    (void)cycle;
  }

  void finish(Bench &bench, hr_unit::Checker &checker) override {
    if (hold_cycles_ > 0) check_hold(bench, checker);

    // The bursts of each frame as the model gives them, by offset in the shared region
    std::array<std::map<uint64_t, hr::RawBurst>, 2> bursts;
    for (size_t k = 0; k < 2; ++k) {
      const FramePlan &plan = *plans_[k];
      size_t zero = 0;
      for (hr::RawBurst &burst : hr::raw_bursts(plan.raw_expected, plan.good, plan.desc)) {
        zero += burst.zero ? 1 : 0;
        bursts[k][burst.offset] = std::move(burst);
      }
      checker.progress("frame %zu: the model gives %zu raw bursts, %zu of zero rows", k, bursts[k].size(), zero);
    }

    // Each write belongs to the frame whose data it carries, and no write of the first frame follows one of the
    // second
    std::array<size_t, 2> written{};
    std::vector<uint8_t> want(plans_[1]->raw_bytes());
    std::vector<uint8_t> covered(want.size() / kBurstBytes, 0);
    size_t later = 0;
    int latest = -1;
    for (size_t i = 0; i < writes_.size(); ++i) {
      const Write &write = writes_[i];
      const uint64_t offset = write.address - plans_[1]->desc.raw_address;
      int frame = -1;
      for (int k = 1; k >= 0; --k) {
        const auto found = bursts[k].find(offset);
        if (found != bursts[k].end() && found->second.bytes == write.data) frame = k;
      }
      const char *kind = frame < 0 ? "data of neither frame" : bursts[frame][offset].zero ? "zero rows" : "samples";
      checker.progress("raw write %zu at cycle %llu, offset 0x%llx: frame %d %s", i, ull(write.cycle), ull(offset),
                       frame, kind);
      if (!checker.check(frame >= 0, "raw write %zu at offset 0x%llx carries the data of neither frame", i,
                         ull(offset))) {
        continue;
      }
      if (frame < latest) {
        ++later;
        checker.check(false, "raw write %zu of the first frame at cycle %llu, offset 0x%llx, after a raw write of the "
                             "second frame", i, ull(write.cycle), ull(offset));
      }
      latest = std::max(latest, frame);
      ++written[frame];
      std::copy(write.data.begin(), write.data.end(), want.begin() + static_cast<long>(offset));
      covered[offset / kBurstBytes] = 1;
    }
    checker.progress("%zu raw writes of the first frame and %zu of the second, %zu out of frame order", written[0],
                     written[1], later);
    checker.check(raw_before_end_ == 0, "%zu raw writes issued before the memory resumed", raw_before_end_);
    if (cut_) {
      checker.check(written[1] < bursts[1].size(), "the second frame's capture was written whole, so its FIFO never "
                                                   "filled");
    } else {
      checker.check(written[0] == bursts[0].size() && written[1] == bursts[1].size(),
                    "%zu and %zu raw writes, the model gives %zu and %zu", written[0], written[1], bursts[0].size(),
                    bursts[1].size());
    }

    // The region after the second frame's frame-done holds the last data written to each burst
    if (!checker.check(!region_.empty(), "the second frame never finished")) return;
    uint32_t wrong = 0;
    for (size_t at = 0; at < region_.size(); at += kBurstBytes) {
      if (!covered[at / kBurstBytes]) continue;
      if (!std::equal(want.begin() + static_cast<long>(at), want.begin() + static_cast<long>(at + kBurstBytes),
                      region_.begin() + static_cast<long>(at))) {
        ++wrong;
      }
    }
    checker.check(wrong == 0, "%u bursts of the capture region differ after the second frame's frame-done", wrong);
  }

 private:
  static constexpr size_t kBurstBytes = 256;

  struct Write {
    uint64_t serial = 0;
    uint64_t address = 0;
    uint64_t cycle = 0;
    std::vector<uint8_t> data;
  };

  // The hold began before the first frame's last chirp was read out and outlasted the second frame's chirp 0
  void check_hold(Bench &bench, hr_unit::Checker &checker) const {
    checker.check(hold_end_ != 0, "the memory was never held");
    checker.progress("memory held from cycle %llu to cycle %llu", ull(hold_start_), ull(hold_end_));
    uint64_t arrived = 0;
    for (uint32_t port = 0; port < 4; ++port) {
      for (const FragmentRecord &record : bench.mmic(port).records()) {
        if (record.frame_number == plans_[1]->number && record.chirp == 0 && record.trailer_seen) {
          arrived = std::max(arrived, record.trailer_cycle);
        }
      }
    }
    checker.progress("second frame's chirp 0 arrived whole at cycle %llu", ull(arrived));
    checker.check(arrived != 0 && arrived + 200 < hold_end_,
                  "the second frame's chirp 0 was not in before the memory resumed, so no sample could wait");
    if (second_rows_.size() >= 8) {
      checker.progress("second frame's first 8 row writes at cycles %llu to %llu, the memory resumed at cycle %llu",
                       ull(second_rows_[0]), ull(second_rows_[7]), ull(hold_end_));
    }
  }

  uint64_t hold_cycles_ = 0;
  bool cut_ = false;
  std::vector<const FramePlan *> plans_;
  std::vector<Write> writes_;
  uint64_t cube_b_ = 0;
  std::vector<uint64_t> second_rows_;
  uint64_t hold_start_ = 0;
  uint64_t hold_end_ = 0;
  bool holding_ = false;
  size_t raw_before_end_ = 0;
  std::vector<uint8_t> region_;
};

CaseSpec raw_frame_order(bool full) {
  CaseSpec spec;
  spec.name = full ? "raw-frame-order-full" : "raw-frame-order";
  spec.seed = full ? 144 : 143;
  spec.cycle_limit = 400'000;
  const uint32_t captures = full ? 4 : 1;
  FrameSpec first = review_frame(4, 16, {0}, 0);
  FrameSpec second = review_frame(4, 16, {0}, 1);
  for (FrameSpec *frame : {&first, &second}) {
    frame->trigger_period = 300;
    frame->desc.chirp_timeout = 400;
    frame->desc.raw_address = kRawBase;
    frame->desc.raw_count = captures;
  }
  first.desc.raw_first = first.desc.chirps() - captures;
  first.faults = {{first.desc.chirps() - 1, 0, Fault::kDrop}};
  second.desc.raw_first = 0;
  if (full) second.desc.raw_count = second.desc.chirps();
  second.start_after_previous = 30;
  spec.frames = {first, second};
  spec.skew = {0, 10, 20, 30};
  if (full) {
    spec.memory.w_grant = 0.1;
    spec.memory.write_latency = 200;
    spec.memory.reorder = true;
  }
  spec.check_observe = true;
  spec.need_raw_complete = !full;
  spec.need_raw_incomplete = full;
  auto probe = std::make_shared<FrameOrderProbe>(full ? 0 : 500, full);
  probe->set_cube_b(spec.cube_b);
  spec.probe = probe;
  return spec;
}

}  // namespace

std::vector<std::string> review_case_names() {
  return {"late-faults", "cutoff-example", "raw-frame-order", "raw-frame-order-full"};
}

bool find_review_case(const std::string &name, CaseSpec *spec) {
  if (name == "late-faults") *spec = late_faults();
  else if (name == "cutoff-example") *spec = cutoff_example();
  else if (name == "raw-frame-order") *spec = raw_frame_order(false);
  else if (name == "raw-frame-order-full") *spec = raw_frame_order(true);
  else return false;
  return true;
}

}  // namespace top_tb
