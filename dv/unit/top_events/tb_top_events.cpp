// Top-level event collection unit test

#include <cinttypes>
#include <deque>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kCounters = 29;
constexpr int kCountOverflow = 27;
constexpr uint64_t kCycleLimit = 2'000'000;

// Running counts as the report writer and CFAR emit them, and the count of 0x016C they imply
struct OverflowModel {
  uint32_t dropped = 0;
  uint32_t not_forwarded = 0;
  uint64_t counter = 0;

  void rise(uint32_t dropped_rise, uint32_t not_forwarded_rise) {
    dropped += dropped_rise;
    not_forwarded += not_forwarded_rise;
    counter += dropped_rise + not_forwarded_rise;
  }
};

class Bench {
 public:
  Bench(int argc, char **argv) : context_(std::make_unique<VerilatedContext>()), checker_("top_events", kCycleLimit) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtb>(context_.get());
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  hr_unit::Checker &checker() { return checker_; }
  hr_unit::Random &random() { return random_; }
  OverflowModel &model() { return model_; }

  void reset() {
    top_->rst_n = 0;
    for (int cycle = 0; cycle < 3; ++cycle) edge();
    top_->rst_n = 1;
    model_ = OverflowModel{};
    pending_.clear();
  }

  // One cycle with the model's counts on the inputs
  void step() {
    top_->records_dropped = model_.dropped;
    top_->detections_not_forwarded = model_.not_forwarded;
    edge();

    // The counter shows the counts of a cycle two edges after it
    pending_.push_back(model_.counter);
    if (pending_.size() > 1) {
      const uint64_t want = pending_.front();
      pending_.pop_front();
      const uint32_t got = top_->overflow_count;
      checker_.check(got == want, "cycle %" PRIu64 ": 0x016C counter is %u, expected %" PRIu64, checker_.cycles(), got,
                     want);
    }
  }

  void rise_and_step(uint32_t dropped_rise, uint32_t not_forwarded_rise) {
    model_.rise(dropped_rise, not_forwarded_rise);
    step();
  }

  // A unit start returns its count to zero, which steps no counter
  void restart_dropped() { model_.dropped = 0; }
  void restart_not_forwarded() { model_.not_forwarded = 0; }

  // Let the counter catch up, and check that no other counter moved
  void settle() {
    for (int cycle = 0; cycle < 4; ++cycle) step();
    for (int index = 0; index < kCounters; ++index) {
      if (index == kCountOverflow) continue;
      checker_.check(top_->counter_value[index] == 0, "counter %d stepped with its events idle", index);
    }
  }

  void finish_check() {
    if (context_->gotError()) checker_.check(false, "assertion failed in a bound checker");
  }

 private:
  void edge() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    checker_.count_cycle();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_{0x0E7E0016Cu};
  OverflowModel model_;
  std::deque<uint64_t> pending_;
};

// Every map cell passes with a capacity of one, two detections a cycle beyond it
void test_pairs(Bench &bench) {
  bench.checker().progress("two detections not forwarded in every cycle");
  bench.reset();
  bench.settle();
  bench.rise_and_step(0, 1);
  for (int cycle = 0; cycle < 127; ++cycle) bench.rise_and_step(0, 2);
  bench.settle();
  const uint64_t got = bench.model().counter;
  bench.checker().check(got == 255, "model counted %" PRIu64 " detections, expected 255", got);
}

// Pairs of detections beyond the capacity beside records dropped in the same cycles
void test_pairs_and_drops(Bench &bench) {
  bench.checker().progress("records dropped beside pairs of detections");
  bench.reset();
  bench.settle();
  for (int cycle = 0; cycle < 85; ++cycle) bench.rise_and_step(0, 2);
  bench.rise_and_step(0, 1);
  for (int cycle = 0; cycle < 11; ++cycle) {
    bench.step();
    bench.rise_and_step(1, 0);
  }
  bench.settle();
  for (int cycle = 0; cycle < 6; ++cycle) bench.rise_and_step(1, 2);
  bench.settle();
}

// Random rises and unit starts, long enough to pass the step's low bits many times
void test_random(Bench &bench) {
  bench.checker().progress("random rises and unit starts");
  bench.reset();
  auto &random = bench.random();
  for (int frame = 0; frame < 200; ++frame) {
    if (random.chance(0.5)) bench.restart_dropped();
    if (random.chance(0.5)) bench.restart_not_forwarded();
    bench.step();
    const uint32_t cycles = 200 + static_cast<uint32_t>(random.below(3000));
    const double busy = random.chance(0.3) ? 0.95 : 0.3;
    for (uint32_t cycle = 0; cycle < cycles; ++cycle) {
      uint32_t dropped_rise = 0;
      uint32_t not_forwarded_rise = 0;
      if (random.chance(busy)) {
        dropped_rise = static_cast<uint32_t>(random.below(2));
        not_forwarded_rise = static_cast<uint32_t>(random.below(3));
      }
      // A rise wider than the sources give, which the step must still carry
      if (random.chance(0.001)) not_forwarded_rise = 3 + static_cast<uint32_t>(random.below(200));
      bench.rise_and_step(dropped_rise, not_forwarded_rise);
    }
    if ((frame + 1) % 50 == 0) {
      bench.checker().progress("frame %d, counter %" PRIu64 ", cycle %" PRIu64, frame + 1, bench.model().counter,
                               bench.checker().cycles());
    }
  }
  bench.settle();
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  test_pairs(bench);
  test_pairs_and_drops(bench);
  test_random(bench);
  bench.finish_check();
  return bench.checker().finish();
}
