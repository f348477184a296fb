// Aborts that cut a writer's burst at the memory port
#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "control_runner.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint64_t kAbortBound = 2048;
constexpr uint64_t kFrameLimit = 400'000;
constexpr int kWriters = 4;
constexpr int kDopplerWriter = 2;
constexpr std::array<const char *, kWriters> kWriterNames = {"cube", "raw", "Doppler", "report"};

// Where a writer's streams stand at the port: between bursts, or cut after the command alone, after beats that
// lead their command, or after the command and some of its beats
enum Cut { kBoundary, kCommandOnly, kBeatsFirst, kCommandAndBeats, kCuts };
constexpr std::array<const char *, kCuts> kCutNames = {"between bursts", "command alone", "beats ahead of command",
                                                       "command and some beats"};

// Burst framing of each write requester at the memory port, fed every cycle by the probe bound into the port
struct PortProbe {
  std::array<int64_t, kWriters> owed{};
  std::array<uint32_t, kWriters> run{};
  std::array<bool, kWriters> stalled{};
  bool abort = false;
  uint64_t cycles = 0;
  uint64_t aborts = 0;
  std::array<Cut, kWriters> cut{};
  std::array<bool, kWriters> cut_stalled{};

  Cut shape(int writer) const {
    if (owed[writer] < 0) return kBeatsFirst;
    if (owed[writer] > 0) return run[writer] != 0 ? kCommandAndBeats : kCommandOnly;
    return kBoundary;
  }
};

PortProbe probe;

}  // namespace

}  // namespace top_tb

// Record the shape of every writer's streams in the first cycle of the port's abort, then apply the handshakes
extern "C" void tb_port_cycle(int abort_active, int cmd_valid, int cmd_ready, int beat_valid, int beat_ready,
                              int beat_last, int lengths) {
  using top_tb::probe;
  probe.cycles++;
  if (abort_active && !probe.abort) {
    probe.aborts++;
    for (int writer = 0; writer < top_tb::kWriters; ++writer) {
      probe.cut[writer] = probe.shape(writer);
      probe.cut_stalled[writer] = probe.stalled[writer];
    }
  }
  probe.abort = abort_active != 0;
  for (int writer = 0; writer < top_tb::kWriters; ++writer) {
    const bool cmd_fire = (cmd_valid & cmd_ready) >> writer & 1;
    const bool beat_fire = (beat_valid & beat_ready) >> writer & 1;
    const bool last = beat_last >> writer & 1;
    if (cmd_fire) probe.owed[writer] += (static_cast<uint32_t>(lengths) >> (8 * writer) & 0xFF) + 1;
    if (beat_fire) {
      probe.owed[writer]--;
      probe.run[writer] = last ? 0 : probe.run[writer] + 1;
    }
    probe.stalled[writer] = (beat_valid & ~beat_ready) >> writer & 1;
  }
}

namespace top_tb {

namespace {

// How the memory holds the Doppler engine before the abort: not at all, AW and W refused from the first output
// write or from the start of post, W at a 5 % grant, or AR refused from the start of post
enum class Stall { kNone, kHold, kHoldEarly, kThrottle, kReadHold };
constexpr std::array<const char *, 5> kStallNames = {"running freely", "with AW and W held",
                                                     "with AW and W held from the start of post",
                                                     "with W at a 5 % grant", "with AR held from the start of post"};

// Cycles to the CTRL.ABORT write from the frame's first output write, from the port's first output command when
// AW and W are held from the start of post, or from the start of post when AR is held
struct AbortPoint {
  Stall stall;
  uint64_t offset;
};

// Cycles for which a held memory stays held after the abort write
constexpr uint64_t kRelease = 200;

// Run one frame into its Doppler output, stall the memory, abort, then run a clean frame
void cut_and_recover(ControlRunner &runner, const AbortPoint &point, uint32_t aborted, uint32_t *number,
                     std::array<std::array<uint32_t, kCuts>, kWriters> &counts, uint32_t *doppler_cut) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  const uint32_t clean = aborted + 1;

  // Run the frame into post and wait for its first output write
  runner.push(runner.plan(aborted).desc);
  runner.send(aborted, runner.cycle() + 10, *number);
  if (!runner.run_until([&tracker, aborted] { return tracker.in_post(aborted); }, kFrameLimit, "post of the frame")) {
    return;
  }
  runner.snapshot();
  MemoryConfig reads_held = runner.spec().memory;
  reads_held.ar_ready = 0.0;
  if (point.stall == Stall::kReadHold) {
    bench.memory().configure(reads_held);
  } else if (point.stall == Stall::kHoldEarly) {
    bench.memory().hold_writes(true);
    if (!runner.run_until([] { return probe.shape(kDopplerWriter) != kBoundary; }, kFrameLimit,
                          "the first output command at the port")) {
      return;
    }
  } else {
    const uint64_t before = runner.beats_issued(kIdDoppler);
    if (!runner.run_until([&] { return runner.beats_issued(kIdDoppler) > before; }, kFrameLimit,
                          "the first output write")) {
      return;
    }
  }

  // Stall the memory, and abort once the offset has passed
  MemoryConfig throttled = runner.spec().memory;
  throttled.w_grant = 0.05;
  if (point.stall == Stall::kHold) bench.memory().hold_writes(true);
  if (point.stall == Stall::kThrottle) bench.memory().configure(throttled);
  runner.run_for(point.offset);
  const char *start = point.stall == Stall::kReadHold  ? "the start of post"
                      : point.stall == Stall::kHoldEarly ? "its first output command at the port"
                                                         : "its first output write";
  checker.progress("abort of frame %u %s, %llu cycles after %s", aborted, kStallNames[static_cast<int>(point.stall)],
                   static_cast<ull>(point.offset), start);
  const uint64_t aborts_before = probe.aborts;
  runner.begin_abort();
  runner.run_for(kRelease);
  bench.memory().hold_writes(false);
  bench.memory().configure(runner.spec().memory);
  runner.finish_abort(kAbortBound, false, false);

  // Report what the abort found at the port
  if (!checker.check(probe.aborts == aborts_before + 1, "the port probe saw %llu aborts, expected one",
                     static_cast<ull>(probe.aborts - aborts_before))) {
    return;
  }
  for (int writer = 0; writer < kWriters; ++writer) {
    counts[writer][probe.cut[writer]]++;
    if (probe.cut[writer] == kBoundary) continue;
    checker.progress("the abort found the %s writer cut with its %s in the port, %s", kWriterNames[writer],
                     kCutNames[probe.cut[writer]], probe.cut_stalled[writer] ? "a beat stalled" : "no beat stalled");
  }
  if (probe.cut[kDopplerWriter] != kBoundary) ++*doppler_cut;
  checker.check(!tracker.done(aborted), "frame %u done before its abort", aborted);

  // Run the next frame, which must be bit-exact
  *number += 0x10;
  runner.set_expected_frame(*number);
  runner.push(runner.plan(clean).desc);
  runner.send(clean, runner.cycle() + 10, *number);
  runner.wait_done(clean, kFrameLimit);
  runner.check_stats(clean, {0, 0, 0, 0});
  *number += 1;
}

// Aborts of the Doppler output at a sweep of points, each followed by a clean frame
void abort_burst_flow(ControlRunner &runner, const std::vector<AbortPoint> &points) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  runner.start(0x0F00, kIrqAll);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();

  std::array<std::array<uint32_t, kCuts>, kWriters> counts{};
  uint32_t doppler_cut = 0;
  uint32_t number = 0x0F00;
  for (size_t index = 0; index < points.size(); ++index) {
    cut_and_recover(runner, points[index], static_cast<uint32_t>(2 * index), &number, counts, &doppler_cut);
  }

  // Summarize the sweep
  checker.progress("port probe: %llu cycles seen, %llu aborts", static_cast<ull>(probe.cycles),
                   static_cast<ull>(probe.aborts));
  for (int writer = 0; writer < kWriters; ++writer) {
    checker.progress("%s writer at the aborts: %u between bursts, %u with the command alone, %u with beats ahead of "
                     "the command, %u with the command and some beats",
                     kWriterNames[writer], counts[writer][kBoundary], counts[writer][kCommandOnly],
                     counts[writer][kBeatsFirst], counts[writer][kCommandAndBeats]);
  }
  checker.progress("%u of %zu aborts fell inside a Doppler output burst", doppler_cut, points.size());
  checker.check(doppler_cut > 0, "no abort fell inside a Doppler output burst");
  const uint32_t done = bench.apb_read(kCountFramesDone);
  checker.check(done == points.size(), "frames-done counter %u, expected %zu clean frames", done, points.size());
  runner.check_status(0xFFFFFFFF, 0, "after the last clean frame");
}

std::vector<AbortPoint> abort_points() {
  return {{Stall::kHold, 0},         {Stall::kHold, 30},        {Stall::kHold, 90},     {Stall::kHold, 250},
          {Stall::kHoldEarly, 0},    {Stall::kHoldEarly, 300},  {Stall::kThrottle, 100}, {Stall::kThrottle, 400},
          {Stall::kThrottle, 1200},  {Stall::kNone, 20},        {Stall::kNone, 300},    {Stall::kReadHold, 100}};
}

CaseSpec abort_burst() {
  CaseSpec spec;
  spec.name = "abort-burst";
  spec.seed = 231;
  spec.cycle_limit = 1'500'000;
  const std::vector<AbortPoint> points = abort_points();
  spec.control = [points](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                          VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (runner.prepare(hr::Limits{})) abort_burst_flow(runner, points);
    return runner.finish();
  };
  for (uint32_t k = 0; k < 2 * points.size(); ++k) {
    FrameSpec frame;
    frame.desc = make_descriptor(kControlFamily, 6, 32, {0, 1}, 4, 4, k);
    frame.trigger_period = 400;
    spec.frames.push_back(frame);
  }
  return spec;
}

}  // namespace

std::vector<std::string> abort_burst_case_names() { return {"abort-burst"}; }

bool find_abort_burst_case(const std::string &name, CaseSpec *spec) {
  if (name != "abort-burst") return false;
  *spec = abort_burst();
  return true;
}

}  // namespace top_tb
