// Legal input at the edges of the bound checkers
#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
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

// First stamps of every chirp, rebuilt from the header handshakes that the probe bound into the aligner reports
struct HeaderProbe {
  struct Take {
    uint32_t port;
    uint32_t ctx;
    uint32_t chirp;
    uint32_t stamp;
  };
  struct Context {
    uint64_t opened = 0;
    std::vector<bool> valid;
    std::vector<uint32_t> first;
    std::vector<bool> written;
  };
  std::vector<Take> takes;
  std::vector<std::pair<uint32_t, uint32_t>> opens;
  std::map<uint32_t, Context> contexts;
  uint64_t opened = 0;
  uint64_t cycles = 0;
  uint64_t entries = 0;
  std::set<uint32_t> chirps;
};

HeaderProbe header_probe;

bool stamp_before(uint32_t stamp, uint32_t reference) { return static_cast<int32_t>(stamp - reference) < 0; }

void grow(HeaderProbe::Context &context, uint32_t chirps) {
  if (context.valid.size() >= chirps) return;
  context.valid.resize(chirps, false);
  context.first.resize(chirps, 0);
  context.written.resize(chirps, false);
}

// Lower the first stamps by the headers of one cycle, and count the entries where the last port would have won
void take_headers(HeaderProbe &probe) {
  std::stable_sort(probe.takes.begin(), probe.takes.end(),
                   [](const HeaderProbe::Take &a, const HeaderProbe::Take &b) { return a.port < b.port; });
  for (const HeaderProbe::Take &take : probe.takes) grow(probe.contexts[take.ctx], take.chirp + 1);
  bool differs = false;
  for (auto &[ctx, context] : probe.contexts) {
    const bool opening = std::any_of(probe.opens.begin(), probe.opens.end(),
                                     [ctx = ctx](const std::pair<uint32_t, uint32_t> &open) { return open.first == ctx; });
    if (opening) continue;
    for (uint32_t chirp = 0; chirp < context.valid.size(); ++chirp) {
      bool valid = context.valid[chirp];
      uint32_t earliest = context.first[chirp];
      bool replaced = false;
      uint32_t last = 0;
      for (const HeaderProbe::Take &take : probe.takes) {
        // Cover the header's own chirp, the earlier ones and every chirp of an older frame
        const HeaderProbe::Context &own = probe.contexts.at(take.ctx);
        const bool covers = take.ctx == ctx ? chirp <= take.chirp : context.opened != 0 && context.opened < own.opened;
        if (!covers) continue;

        // Apply the last-port rule, which compares each header with the stamp held before this cycle
        if (!context.valid[chirp] || stamp_before(take.stamp, context.first[chirp])) {
          replaced = true;
          last = take.stamp;
        }
        if (!valid || stamp_before(take.stamp, earliest)) {
          valid = true;
          earliest = take.stamp;
        }
      }

      // Count only chirps whose map write is still to come
      if (replaced && last != earliest && !context.written[chirp]) {
        differs = true;
        probe.entries++;
        probe.chirps.insert(chirp);
      }
      context.valid[chirp] = valid;
      context.first[chirp] = earliest;
    }
  }
  if (differs) probe.cycles++;
}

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

// Collect the headers that the aligner takes in a cycle, in port order
extern "C" void tb_header_take(int port, int ctx, int chirp, unsigned int stamp) {
  top_tb::header_probe.takes.push_back(
      {static_cast<uint32_t>(port), static_cast<uint32_t>(ctx), static_cast<uint32_t>(chirp), stamp});
}

// Collect the contexts that open in a cycle, with their chirp counts
extern "C" void tb_header_open(int ctx, int chirps) {
  top_tb::header_probe.opens.push_back({static_cast<uint32_t>(ctx), static_cast<uint32_t>(chirps)});
}

// Settle one cycle of the aligner: a discard, the map write, the headers taken and the contexts opened
extern "C" void tb_header_cycle(int discard, int write_valid, int write_ctx, int write_chirp) {
  using top_tb::header_probe;
  if (discard) {
    for (auto &entry : header_probe.contexts) {
      top_tb::HeaderProbe::Context &context = entry.second;
      std::fill(context.valid.begin(), context.valid.end(), false);
      std::fill(context.written.begin(), context.written.end(), false);
    }
    header_probe.takes.clear();
  }

  // Mark the chirp recorded in this cycle, whose decision used the stamps held before it
  if (write_valid && !discard) {
    top_tb::HeaderProbe::Context &context = header_probe.contexts[static_cast<uint32_t>(write_ctx)];
    top_tb::grow(context, static_cast<uint32_t>(write_chirp) + 1);
    context.written[static_cast<uint32_t>(write_chirp)] = true;
  }

  // Drop the headers of a context that opens in this cycle, and leave its chirps alone
  auto &takes = header_probe.takes;
  for (const auto &open : header_probe.opens) {
    takes.erase(std::remove_if(takes.begin(), takes.end(),
                               [&open](const top_tb::HeaderProbe::Take &take) { return take.ctx == open.first; }),
                takes.end());
  }
  if (!header_probe.takes.empty()) top_tb::take_headers(header_probe);
  header_probe.takes.clear();

  // Start each opened context empty, newer than every other
  for (const auto &[ctx, chirps] : header_probe.opens) {
    top_tb::HeaderProbe::Context &context = header_probe.contexts[ctx];
    context.opened = ++header_probe.opened;
    context.valid.assign(chirps, false);
    context.first.assign(chirps, 0);
    context.written.assign(chirps, false);
  }
  header_probe.opens.clear();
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

// The case must take headers in one cycle whose stamps the last-port rule would have kept wrongly
class SharedHeaderProbe : public Probe {
 public:
  void finish(Bench &bench, hr_unit::Checker &checker) override {
    (void)bench;
    std::string chirps;
    for (uint32_t chirp : header_probe.chirps) chirps += (chirps.empty() ? "" : ", ") + std::to_string(chirp);
    checker.progress("the last-port rule and the earliest stamp differ in %llu cycles, for %llu first stamps of "
                     "chirps not yet recorded (chirps %s)",
                     static_cast<ull>(header_probe.cycles), static_cast<ull>(header_probe.entries),
                     chirps.empty() ? "none" : chirps.c_str());
    checker.check(header_probe.cycles > 0,
                  "no cycle took headers where the last port's stamp differs from the earliest for a chirp to record");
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
