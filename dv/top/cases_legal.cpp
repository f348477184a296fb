// Legal input at the edges of the bound checkers
#include <array>
#include <cstdint>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "control_runner.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr int kReaders = 2;
constexpr int kDopplerReader = 0;

// Read command handshakes at the memory port, fed every cycle by the probe bound into the port
struct ReadProbe {
  std::array<bool, kReaders> waiting{};
  std::array<bool, kReaders> waiting_at_abort{};
  bool abort = false;
  uint64_t aborts = 0;
};

ReadProbe read_probe;

// Cycles in which the aligner took headers of one chirp with different stamps, fed by the probe bound into it
struct HeaderProbe {
  uint64_t cycles = 0;
  std::set<uint32_t> chirps;
};

HeaderProbe header_probe;

}  // namespace

}  // namespace top_tb

// Note which readers had a command waiting at the port in the cycle before its abort began
extern "C" void tb_port_read_cycle(int abort_active, int cmd_valid, int cmd_ready) {
  using top_tb::read_probe;
  if (abort_active && !read_probe.abort) {
    read_probe.aborts++;
    read_probe.waiting_at_abort = read_probe.waiting;
  }
  read_probe.abort = abort_active != 0;
  for (int reader = 0; reader < top_tb::kReaders; ++reader) {
    read_probe.waiting[reader] = (cmd_valid & ~cmd_ready) >> reader & 1;
  }
}

// Count each cycle in which the aligner took several headers of one chirp with different stamps
extern "C" void tb_header_cycle(int chirp, int ports) {
  (void)ports;
  top_tb::header_probe.cycles++;
  top_tb::header_probe.chirps.insert(static_cast<uint32_t>(chirp));
}

namespace top_tb {

namespace {

// Frame of T D = 1,024 chirps whose triggers stop after chirp 2, so that the frame-end timer closes the rest
FrameSpec timer_frame(uint32_t tx_count, uint32_t log2_doppler, uint32_t index) {
  constexpr uint32_t kTriggered = 3;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 4, 16, tx_slots(tx_count), log2_doppler, 4, index);
  frame.trigger_period = 800;
  frame.triggers = kTriggered;
  frame.desc.frame_timeout = 4 * frame.trigger_period;
  for (uint32_t chirp = kTriggered; chirp < frame.desc.chirps(); ++chirp) {
    for (uint32_t mmic = 0; mmic < 4; ++mmic) frame.faults.push_back({chirp, mmic, Fault::kDrop});
  }
  return frame;
}

// Two frames of 1,024 chirps (T 4, D 256, then T 8, D 128), each with three chirps sent
CaseSpec timer_close_1024() {
  CaseSpec spec;
  spec.name = "timer-close-1024";
  spec.seed = 601;
  spec.cycle_limit = 1'000'000;
  FrameSpec first = timer_frame(4, 8, 0);
  FrameSpec second = timer_frame(8, 7, 1);
  second.bank = 1;

  // Start the second frame after the first frame's timer has expired, so that the timer and not the opening of
  // the second frame closes chirps 3 to 1,023
  second.start_after_previous = first.desc.frame_timeout + 200;
  spec.frames = {first, second};
  spec.min_detections = 0;
  spec.check_port_counters = true;
  spec.check_observe = true;
  return spec;
}

// Abort during a stall of AR, with a Doppler read command waiting at the memory port, then a clean frame
constexpr uint64_t kAbortBound = 2048;
constexpr uint64_t kFrameLimit = 400'000;
constexpr uint64_t kReadStall = 600;
constexpr uint64_t kAbortAfter = 50;

void read_stall_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  runner.start(0x0F00, kIrqAll);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();

  // Read the counters once every fragment is sent, because the reads take longer than the wait for the abort
  uint32_t number = 0x0F00;
  runner.push(runner.plan(0).desc);
  runner.send(0, runner.cycle() + 10, number);
  const auto sent = [&bench] {
    for (uint32_t port = 0; port < 4; ++port) {
      if (!bench.mmic(port).idle()) return false;
    }
    return true;
  };
  if (!runner.run_until(sent, kFrameLimit, "the last fragment")) return;
  runner.snapshot();

  // Refuse every AR from the Doppler engine's first one on, and abort once the stall has run for a while
  if (!runner.run_until([&runner] { return runner.reads_issued(kIdDoppler) > 0; }, kFrameLimit,
                        "the first Doppler read")) {
    return;
  }
  MemoryConfig held = runner.spec().memory;
  held.ar_ready = 0.0;
  bench.memory().configure(held);
  const uint64_t stall_start = runner.cycle();
  runner.run_for(kAbortAfter);
  checker.progress("AR refused from cycle %llu, abort write at cycle %llu", static_cast<ull>(stall_start),
                   static_cast<ull>(runner.cycle()));
  const uint64_t aborts_before = read_probe.aborts;
  runner.begin_abort();
  if (runner.cycle() < stall_start + kReadStall) runner.run_for(stall_start + kReadStall - runner.cycle());
  bench.memory().configure(runner.spec().memory);
  runner.finish_abort(kAbortBound, false, false);

  // The abort must have met a Doppler read command that the port had not taken
  checker.check(read_probe.aborts == aborts_before + 1, "the port probe saw %llu aborts, expected one",
                static_cast<ull>(read_probe.aborts - aborts_before));
  checker.progress("the abort found a Doppler read command %s at the port",
                   read_probe.waiting_at_abort[kDopplerReader] ? "waiting" : "not waiting");
  checker.check(read_probe.waiting_at_abort[kDopplerReader],
                "no Doppler read command waited at the port when the abort reached it");
  checker.check(!bench.tracker().done(0), "frame 0 done before its abort");

  // Run a clean frame, which must be bit-exact
  number += 0x10;
  runner.set_expected_frame(number);
  runner.push(runner.plan(1).desc);
  runner.send(1, runner.cycle() + 10, number);
  runner.wait_done(1, kFrameLimit);
  runner.check_stats(1, {0, 0, 0, 0});
  const uint32_t done = bench.apb_read(kCountFramesDone);
  checker.check(done == 1, "frames-done counter %u, expected 1", done);
  runner.check_status(0xFFFFFFFF, 0, "after the clean frame");
}

CaseSpec abort_read_stall() {
  CaseSpec spec;
  spec.name = "abort-read-stall";
  spec.seed = 602;
  spec.cycle_limit = 400'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (runner.prepare(hr::Limits{})) read_stall_flow(runner);
    return runner.finish();
  };
  for (uint32_t k = 0; k < 2; ++k) {
    FrameSpec frame;
    frame.desc = make_descriptor(kControlFamily, 4, 16, {0}, 4, 4, k);
    frame.trigger_period = 400;
    spec.frames.push_back(frame);
  }
  return spec;
}

// The case must reach the aligner with headers of one chirp taken together
class SharedHeaderProbe : public Probe {
 public:
  void finish(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    std::string chirps;
    for (uint32_t chirp : header_probe.chirps) chirps += (chirps.empty() ? "" : ", ") + std::to_string(chirp);
    checker.progress("the aligner took headers of one chirp with different stamps together in %llu cycles (chirps %s)",
                     static_cast<ull>(header_probe.cycles), chirps.empty() ? "none" : chirps.c_str());
    checker.check(header_probe.cycles > 0, "the aligner never took two headers of one chirp in the same cycle");
  }
};

// Ports 0 to 2 send each fragment at once and port 3 at a link rate with 50 to 90 % idle cycles, so that port 3
// falls behind, ports 0 to 2 back up behind the ring, and their headers of one chirp reach the aligner together
CaseSpec same_cycle_headers() {
  CaseSpec spec;
  spec.name = "same-cycle-headers";
  spec.seed = 603;
  spec.cycle_limit = 400'000;
  FrameSpec frame;
  frame.desc = make_descriptor(kCaseFamily, 4, 16, {0}, 4, 4, 0);
  frame.desc.chirp_timeout = 334;
  frame.trigger_period = 57;
  spec.frames = {frame};
  LinkTiming slow;
  slow.beat_interval_x16 = 32;
  slow.stall = 0.6;
  slow.stall_max = 8;
  spec.port_links[3] = slow;
  spec.check_port_counters = true;
  spec.check_observe = true;
  spec.probe = std::make_shared<SharedHeaderProbe>();
  return spec;
}

}  // namespace

std::vector<std::string> legal_case_names() { return {"timer-close-1024", "abort-read-stall", "same-cycle-headers"}; }

bool find_legal_case(const std::string &name, CaseSpec *spec) {
  if (name == "timer-close-1024") *spec = timer_close_1024();
  else if (name == "abort-read-stall") *spec = abort_read_stall();
  else if (name == "same-cycle-headers") *spec = same_cycle_headers();
  else return false;
  return true;
}

}  // namespace top_tb
