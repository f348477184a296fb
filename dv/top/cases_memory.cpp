// Aborts and reads against a busy memory
#include <algorithm>
#include <cstdio>
#include <iterator>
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
constexpr uint64_t kFrameLimit = 400'000;
constexpr uint64_t kRawBase = 0x3'0000'0000;

// Cycles that the memory refuses every AW and W beat around an abort in the hold setting
constexpr uint64_t kHoldCycles = 600;

// Longest wait for the abort to find a W burst half sent, where a point asks for one
constexpr uint64_t kBurstWait = 400;

// Interleaved read beats below which read-interleave-long did not do what it is for
constexpr uint64_t kInterleavedMin = 200;

enum class Stress { kWriteGrant, kAwHeld, kArHeld, kLateResponse, kReadInterleave, kWriteHold };

const char *stress_name(Stress stress) {
  switch (stress) {
    case Stress::kWriteGrant:
      return "W grant 8 %";
    case Stress::kAwHeld:
      return "AW ready 2 %";
    case Stress::kArHeld:
      return "AR ready 2 % and W grant 50 %";
    case Stress::kLateResponse:
      return "responses 1,200 cycles late, B offered at 25 %";
    case Stress::kReadInterleave:
      return "R beats interleaved at a 30 % grant and W grant 30 %";
    case Stress::kWriteHold:
      return "AW and W held across the abort write and W grant 30 %";
  }
  return "";
}

MemoryConfig stress_memory(Stress stress) {
  MemoryConfig memory;
  switch (stress) {
    case Stress::kWriteGrant:
      memory.w_grant = 0.08;
      memory.write_latency = 64;
      break;
    case Stress::kAwHeld:
      memory.aw_ready = 0.02;
      break;
    case Stress::kArHeld:
      memory.ar_ready = 0.02;
      memory.w_grant = 0.5;
      break;
    case Stress::kLateResponse:
      memory.write_latency = 1200;
      memory.read_latency = 1200;
      memory.b_offer = 0.25;
      memory.reorder = true;
      break;
    case Stress::kReadInterleave:
      memory.read_latency = 300;
      memory.r_grant = 0.3;
      memory.reorder = true;
      memory.interleave = true;
      memory.w_grant = 0.3;
      break;
    case Stress::kWriteHold:
      memory.w_grant = 0.3;
      break;
  }
  return memory;
}

// Where an abort of the post sweep lands
enum class PostPoint { kOutput, kFirstReport, kStatistics, kHeader };

struct PostAbort {
  PostPoint point;
  double fraction;
  Stress stress;
  bool mid_burst;
};

const PostAbort kPostAborts[] = {
    {PostPoint::kOutput, 0.0, Stress::kWriteGrant, false},
    {PostPoint::kOutput, 0.12, Stress::kWriteGrant, true},
    {PostPoint::kOutput, 0.25, Stress::kAwHeld, false},
    {PostPoint::kOutput, 0.37, Stress::kArHeld, false},
    {PostPoint::kOutput, 0.5, Stress::kLateResponse, true},
    {PostPoint::kOutput, 0.62, Stress::kReadInterleave, true},
    {PostPoint::kOutput, 0.75, Stress::kWriteHold, false},
    {PostPoint::kOutput, 0.87, Stress::kWriteGrant, true},
    {PostPoint::kOutput, 1.0, Stress::kLateResponse, false},
    {PostPoint::kFirstReport, 0.0, Stress::kWriteGrant, true},
    {PostPoint::kFirstReport, 0.0, Stress::kReadInterleave, false},
    {PostPoint::kStatistics, 0.0, Stress::kWriteGrant, true},
    {PostPoint::kStatistics, 0.0, Stress::kWriteHold, false},
    {PostPoint::kStatistics, 0.0, Stress::kAwHeld, false},
    {PostPoint::kHeader, 0.0, Stress::kLateResponse, false},
};

// Where an abort of the ingest sweep lands: cycles after the trigger of a chirp, with or without a previous frame
// in post
struct IngestAbort {
  uint32_t chirp;
  uint32_t delay;
  Stress stress;
  bool overlap;
  bool mid_burst;
};

const IngestAbort kIngestAborts[] = {
    {0, 61, Stress::kWriteGrant, false, false},
    {1, 137, Stress::kWriteGrant, false, true},
    {3, 29, Stress::kAwHeld, false, false},
    {5, 211, Stress::kLateResponse, false, true},
    {7, 97, Stress::kWriteHold, false, false},
    {9, 5, Stress::kWriteGrant, false, true},
    {11, 173, Stress::kLateResponse, false, false},
    {15, 250, Stress::kWriteGrant, false, true},
    {16, 400, Stress::kWriteGrant, false, true},
    {2, 83, Stress::kReadInterleave, true, false},
    {4, 151, Stress::kArHeld, true, false},
    {6, 43, Stress::kWriteGrant, true, true},
    {10, 119, Stress::kLateResponse, true, false},
};

// Aborts of abort-memory-output, at 3 % to 94 % of the Doppler output in steps of 6.1 %, where the port's write buffer
// stays full
const PostAbort kOutputAborts[] = {
    {PostPoint::kOutput, 0.03, Stress::kWriteGrant, true},  {PostPoint::kOutput, 0.091, Stress::kAwHeld, false},
    {PostPoint::kOutput, 0.152, Stress::kWriteGrant, false}, {PostPoint::kOutput, 0.213, Stress::kWriteHold, true},
    {PostPoint::kOutput, 0.274, Stress::kWriteGrant, true},  {PostPoint::kOutput, 0.335, Stress::kAwHeld, true},
    {PostPoint::kOutput, 0.396, Stress::kWriteGrant, false}, {PostPoint::kOutput, 0.457, Stress::kWriteHold, false},
    {PostPoint::kOutput, 0.518, Stress::kWriteGrant, true},  {PostPoint::kOutput, 0.579, Stress::kAwHeld, false},
    {PostPoint::kOutput, 0.64, Stress::kWriteGrant, false},  {PostPoint::kOutput, 0.701, Stress::kWriteHold, true},
    {PostPoint::kOutput, 0.762, Stress::kWriteGrant, true},  {PostPoint::kOutput, 0.823, Stress::kAwHeld, true},
    {PostPoint::kOutput, 0.884, Stress::kWriteGrant, false}, {PostPoint::kOutput, 0.945, Stress::kWriteHold, false},
};

constexpr uint32_t kPostFrames = 2 * (sizeof kPostAborts / sizeof kPostAborts[0]);
constexpr uint32_t kOutputFrames = 2 * (sizeof kOutputAborts / sizeof kOutputAborts[0]);
constexpr uint32_t kIngestFrames = 3 * (sizeof kIngestAborts / sizeof kIngestAborts[0]);

// N = 32, K = 32, T = 1, D = 16: two range groups and 16 chirps
FrameSpec mid_frame(uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 5, 32, {0}, 4, 4, index);
  frame.trigger_period = 300;
  return frame;
}

// Counts over the aborts of a case, and the release of a write hold during an abort
class AbortSweep {
 public:
  explicit AbortSweep(ControlRunner &runner) : runner_(runner) {
    runner.bench().on_cycle([this](uint64_t cycle) { watch(cycle); });
  }
  ~AbortSweep() { runner_.bench().on_cycle({}); }

  // Release a write hold, and name every AW that the memory takes during an abort with the cycle it was raised
  void watch(uint64_t cycle) {
    Bench &bench = runner_.bench();
    const Vtb &top = bench.top();
    if (release_at_ != 0 && cycle >= release_at_) {
      bench.memory().hold_writes(false);
      release_at_ = 0;
    }
    if (!top.m_axi_awvalid) {
      aw_raised_ = 0;
      return;
    }
    if (aw_raised_ == 0) aw_raised_ = cycle;
    if (!top.m_axi_awready) return;
    if (aborting_) {
      runner_.checker().progress("abort %u: AW id %u at 0x%llx taken at cycle %llu, raised at cycle %llu, with %lld "
                                 "W beats sent ahead of their AW",
                                 aborts_, top.m_axi_awid, static_cast<ull>(top.m_axi_awaddr), static_cast<ull>(cycle),
                                 static_cast<ull>(aw_raised_), static_cast<long long>(w_lead()));
    }
    aw_raised_ = 0;
  }

  // W beats sent beyond the beats of the AW bursts taken, negative when beats are owed
  int64_t w_lead() const {
    return static_cast<int64_t>(runner_.bench().memory().write_beats()) - static_cast<int64_t>(aw_beats());
  }

  uint64_t aw_beats() const {
    uint64_t beats = 0;
    for (uint32_t id = 0; id < 16; ++id) beats += runner_.beats_issued(id);
    return beats;
  }

  // Abort at this cycle, or once a W burst is half sent, then check the memory after it
  void abort(const char *where, Stress stress, bool mid_burst) {
    Bench &bench = runner_.bench();
    hr_unit::Checker &checker = runner_.checker();
    if (mid_burst) {
      const uint64_t end = runner_.cycle() + kBurstWait;
      while (!runner_.write_burst_partial() && runner_.cycle() < end) runner_.step();
    }
    if (stress == Stress::kWriteHold) bench.memory().hold_writes(true);
    ++aborts_;
    aborting_ = true;
    runner_.begin_abort();
    if (stress == Stress::kWriteHold) release_at_ = runner_.cycle() + kHoldCycles;

    // Beats still owed to bursts whose AW was issued, and a burst half sent
    const bool inside = runner_.write_burst_partial();
    const uint64_t issued = aw_beats();
    const uint64_t sent = bench.memory().write_beats();
    const uint64_t owed = issued > sent ? issued - sent : 0;
    if (inside) ++inside_burst_;
    if (owed > 0) ++owing_;
    if (bench.memory().outstanding_reads() > 0) ++with_reads_;
    checker.progress("abort %u %s under %s: W burst %s, %llu W beats owed, %lld sent ahead of their AW, AW %s, "
                     "AR %s",
                     aborts_, where, stress_name(stress), inside ? "half sent" : "not half sent", static_cast<ull>(owed),
                     static_cast<long long>(std::max<int64_t>(0, w_lead())),
                     bench.top().m_axi_awvalid ? "valid" : "idle", bench.top().m_axi_arvalid ? "valid" : "idle");

    const uint64_t start = runner_.cycle();
    const uint64_t done = runner_.finish_abort(kAbortBound, false, false);
    aborting_ = false;
    if (done > start) longest_ = std::max(longest_, done - start);

    // No W beat is left over or sent for a burst that was never issued, and nothing was sent after the abort
    const uint64_t issued_after = aw_beats();
    const uint64_t sent_after = bench.memory().write_beats();
    checker.check(issued_after == sent_after, "abort %u: %llu W beats sent for %llu AW beats after the abort",
                  aborts_, static_cast<ull>(sent_after), static_cast<ull>(issued_after));
    checker.check(bench.memory().idle(), "abort %u: memory not idle 3,000 cycles after ABORT_DONE", aborts_);
    checker.check(!bench.top().m_axi_wvalid && !bench.top().m_axi_awvalid && !bench.top().m_axi_arvalid,
                  "abort %u: a request is valid 3,000 cycles after ABORT_DONE", aborts_);
    checker.check(release_at_ == 0, "abort %u: the write hold was not released", aborts_);
    bench.memory().hold_writes(false);
    release_at_ = 0;
  }

  void report() const {
    runner_.checker().progress("%u aborts: %u inside a W burst, %u with W beats owed, %u with reads outstanding; "
                               "longest from the abort write to ABORT_DONE %llu cycles",
                               aborts_, inside_burst_, owing_, with_reads_, static_cast<ull>(longest_));
    runner_.checker().check(inside_burst_ > 0, "no abort fell inside a W burst, so the sweep did not try one");
  }

 private:
  ControlRunner &runner_;
  uint64_t release_at_ = 0;
  uint64_t aw_raised_ = 0;
  bool aborting_ = false;
  uint32_t aborts_ = 0;
  uint32_t inside_burst_ = 0;
  uint32_t owing_ = 0;
  uint32_t with_reads_ = 0;
  uint64_t longest_ = 0;
};

// Run a clean frame after an abort and check it with its statistics block
void clean_frame(ControlRunner &runner, uint32_t index, uint32_t number) {
  runner.set_expected_frame(number);
  runner.push(runner.plan(index).desc);
  runner.send(index, runner.cycle() + 10, number);
  runner.wait_done(index, kFrameLimit);
  runner.check_stats(index, {0, 0, 0, 0});
}

void abort_post_flow(ControlRunner &runner, const std::vector<PostAbort> &aborts) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  runner.start(0x0D00, kIrqAll);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();
  AbortSweep sweep(runner);

  const char *names[] = {"in the Doppler output", "at the first report write", "at the statistics block write",
                         "with the header outstanding"};
  uint32_t number = 0x0D00;
  uint32_t index = 0;
  uint32_t done = 0;
  for (const PostAbort &abort : aborts) {
    const FramePlan &plan = runner.plan(index);
    const uint64_t output_beats = uint64_t{plan.desc.kept_bins} * plan.desc.channels() * plan.desc.doppler() / 8;
    const uint64_t output_target = std::max<uint64_t>(1, static_cast<uint64_t>(abort.fraction * output_beats));
    const uint64_t output_before = runner.beats_issued(kIdDoppler);
    const uint64_t report_before = runner.beats_issued(kIdReport);
    const uint64_t list = plan.desc.list_address;
    const uint64_t target_address = abort.point == PostPoint::kStatistics ? list + plan.stats_offset() : list;
    const uint32_t writes_before = runner.writes_at(target_address);

    // Run the frame into post at full speed, then throttle the memory
    runner.push(plan.desc);
    runner.send(index, runner.cycle() + 10, number);
    if (!runner.run_until([&tracker, index] { return tracker.in_post(index); }, kFrameLimit, "post of the frame")) {
      return;
    }
    bench.memory().configure(stress_memory(abort.stress));
    runner.snapshot();
    const auto reached = [&] {
      switch (abort.point) {
        case PostPoint::kOutput:
          return runner.beats_issued(kIdDoppler) - output_before >= output_target;
        case PostPoint::kFirstReport:
          return runner.beats_issued(kIdReport) > report_before;
        default:
          return runner.writes_at(target_address) > writes_before;
      }
    };
    if (!runner.run_until(reached, kFrameLimit, names[static_cast<int>(abort.point)])) return;
    checker.check(!tracker.done(index), "frame %u done before its abort", index);
    char where[96];
    std::snprintf(where, sizeof where, "of frame %u %s (%llu of %llu output beats issued)", index,
                  names[static_cast<int>(abort.point)],
                  static_cast<ull>(runner.beats_issued(kIdDoppler) - output_before), static_cast<ull>(output_beats));
    sweep.abort(where, abort.stress, abort.mid_burst);

    // The next frame runs on a fast memory and must be bit-exact
    bench.memory().configure(MemoryConfig{});
    number += 0x10;
    clean_frame(runner, index + 1, number);
    ++done;
    checker.check(bench.apb_read(kCountFramesDone) == done, "frames-done counter differs from %u", done);
    ++number;
    index += 2;
  }
  sweep.report();
  runner.check_status(0xFFFFFFFF, 0, "after the last clean frame");
}

void abort_ingest_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  runner.start(0x0E00, kIrqAll);
  runner.allow_irq(kIrqAbortDone | kIrqRawIncomplete | kIrqIngressError);
  runner.write_tables(0);
  runner.enable();
  AbortSweep sweep(runner);

  uint32_t number = 0x0E00;
  uint32_t index = 0;
  uint32_t done = 0;
  for (const IngestAbort &abort : kIngestAborts) {
    const uint32_t previous = index;
    const uint32_t aborted = index + 1;
    const uint32_t clean = index + 2;

    // A previous frame into post, or the memory throttled from the aborted frame's start
    if (abort.overlap) {
      runner.push(runner.plan(previous).desc);
      runner.push(runner.plan(aborted).desc);
      const uint64_t last = runner.send(previous, runner.cycle() + 10, number);
      runner.send(aborted, last + 30, number + 1);
      if (!runner.run_until([&tracker, previous] { return tracker.in_post(previous); }, kFrameLimit,
                            "post of the previous frame")) {
        return;
      }
      bench.memory().configure(stress_memory(abort.stress));
    } else {
      bench.memory().configure(stress_memory(abort.stress));
      runner.push(runner.plan(aborted).desc);
      runner.send(aborted, runner.cycle() + 10, number);
    }
    const uint64_t cube_before = runner.beats_issued(kIdCubeWriter);
    const uint64_t raw_before = runner.beats_issued(kIdRaw);
    if (!runner.run_until([&tracker, aborted] { return tracker.started(aborted); }, kFrameLimit, "frame start")) {
      return;
    }
    const FrameSpec &frame = runner.spec().frames[aborted];
    const uint64_t at = runner.cycle() + frame.first_trigger + frame.trigger_offset(abort.chirp) + abort.delay;
    runner.run_for(at > runner.cycle() ? at - runner.cycle() : 0);
    runner.snapshot();
    checker.check(!abort.overlap || tracker.in_post(previous), "frame %u left post before the abort", previous);

    char where[128];
    std::snprintf(where, sizeof where, "of frame %u at chirp %u + %u cycles%s (%llu cube and %llu raw beats issued)",
                  aborted, abort.chirp, abort.delay, abort.overlap ? " with the previous frame in post" : "",
                  static_cast<ull>(runner.beats_issued(kIdCubeWriter) - cube_before),
                  static_cast<ull>(runner.beats_issued(kIdRaw) - raw_before));
    sweep.abort(where, abort.stress, abort.mid_burst);

    bench.memory().configure(MemoryConfig{});
    number += 0x10;
    clean_frame(runner, clean, number);
    ++done;
    checker.check(bench.apb_read(kCountFramesDone) == done, "frames-done counter differs from %u", done);
    ++number;
    index += 3;
  }
  sweep.report();
  runner.check_status(0xFFFFFFFF, 0, "after the last clean frame");
}

CaseSpec sweep_case(const char *name, uint64_t seed, uint64_t cycle_limit, uint32_t frames,
                    void (*flow)(ControlRunner &)) {
  CaseSpec spec;
  spec.name = name;
  spec.seed = seed;
  spec.cycle_limit = cycle_limit;
  for (uint32_t k = 0; k < frames; ++k) spec.frames.push_back(mid_frame(k));
  spec.min_detections = 2;
  spec.control = [flow](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                        VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (runner.prepare(hr::Limits{})) flow(runner);
    return runner.finish();
  };
  return spec;
}

// The aborted frames of the ingest sweep capture every chirp, so raw bursts are in flight at each abort
CaseSpec abort_memory_ingest() {
  CaseSpec spec = sweep_case("abort-memory-ingest", 223, 1'500'000, kIngestFrames, abort_ingest_flow);
  for (uint32_t k = 1; k < kIngestFrames; k += 3) {
    spec.frames[k].desc.raw_address = kRawBase + 0x10'0000 * k;
    spec.frames[k].desc.raw_first = 0;
    spec.frames[k].desc.raw_count = 16;
  }
  spec.skew = {0, 20, 40, 60};
  return spec;
}

// T = 4 gives gathers of eight beats, and eight targets in each range group keep the angle engine reading while the
// Doppler engine reads the next group. A slow R channel keeps bursts of both IDs ready in the memory together.
CaseSpec read_interleave_long() {
  CaseSpec spec;
  spec.name = "read-interleave-long";
  spec.seed = 224;
  spec.cycle_limit = 1'000'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 7, 128, {0, 1, 2, 3}, 4, 4, 0);
  frame.trigger_period = 400;
  spec.frames = {frame};
  spec.memory.read_latency = 600;
  spec.memory.r_grant = 0.2;
  spec.memory.reorder = true;
  spec.memory.interleave = true;
  spec.min_detections = 40;
  spec.check_observe = true;
  spec.probe = std::make_shared<InterleaveProbe>(kInterleavedMin);
  return spec;
}

}  // namespace

std::vector<std::string> memory_case_names() {
  return {"abort-memory-post", "abort-memory-output", "abort-memory-ingest", "read-interleave-long"};
}

bool find_memory_case(const std::string &name, CaseSpec *spec) {
  if (name == "abort-memory-post") {
    *spec = sweep_case("abort-memory-post", 222, 1'500'000, kPostFrames, [](ControlRunner &runner) {
      abort_post_flow(runner, std::vector<PostAbort>(std::begin(kPostAborts), std::end(kPostAborts)));
    });
  } else if (name == "abort-memory-output") {
    *spec = sweep_case("abort-memory-output", 225, 1'500'000, kOutputFrames, [](ControlRunner &runner) {
      abort_post_flow(runner, std::vector<PostAbort>(std::begin(kOutputAborts), std::end(kOutputAborts)));
    });
  } else if (name == "abort-memory-ingest") {
    *spec = abort_memory_ingest();
  } else if (name == "read-interleave-long") {
    *spec = read_interleave_long();
  } else {
    return false;
  }
  return true;
}

}  // namespace top_tb
