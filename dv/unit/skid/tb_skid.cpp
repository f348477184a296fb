// Skid buffer testbench

#include <deque>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kWidth = 24;
constexpr size_t kEntries = 2;

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("skid", 500'000);
  hr_unit::Random random(0x5eed0007);

  std::deque<uint32_t> model;
  uint64_t transfers_in = 0;
  uint64_t transfers_out = 0;

  // Run one cycle, sampling handshakes before the clock edge
  auto tick = [&](bool in_valid, bool out_ready) {
    uint32_t data = static_cast<uint32_t>(random.bits(kWidth));
    top->in_valid = in_valid;
    top->in_data = data;
    top->out_ready = out_ready;
    top->clk = 0;
    top->eval();

    // Flip the inputs and confirm no output follows them in the same cycle
    bool in_ready = top->in_ready;
    bool out_valid = top->out_valid;
    uint32_t out_data = top->out_data;
    top->in_valid = !in_valid;
    top->out_ready = !out_ready;
    top->in_data = ~data & ((1u << kWidth) - 1);
    top->eval();
    checker.check(top->in_ready == in_ready && top->out_valid == out_valid && top->out_data == out_data,
                  "an output follows an input combinationally");
    top->in_valid = in_valid;
    top->out_ready = out_ready;
    top->in_data = data;
    top->eval();

    checker.check(!out_valid || !model.empty(), "out_valid with an empty model");
    if (out_valid && !model.empty()) checker.check(out_data == model.front(), "out_data %06x, expected %06x", out_data, model.front());
    checker.check(!in_ready || model.size() < kEntries, "in_ready with %zu entries held", model.size());
    if (out_valid && out_ready) {
      model.pop_front();
      transfers_out++;
    }
    if (in_valid && in_ready) {
      model.push_back(data);
      transfers_in++;
    }
    top->clk = 1;
    top->eval();
    checker.count_cycle();
    checker.check(model.empty() || top->out_valid, "entries held but out_valid low");
  };

  // Hold reset for a few cycles, then release it between clock edges
  auto reset = [&](int cycles) {
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int cycle = 0; cycle < cycles; cycle++) {
      checker.check(!top->in_ready && !top->out_valid, "port open in reset");
      top->in_valid = random.chance(0.5);
      top->out_ready = random.chance(0.5);
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      checker.count_cycle();
    }
    checker.check(!top->in_ready && !top->out_valid, "port open in reset");
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
    top->eval();
    model.clear();
  };

  // Hold the synchronous clear for a few cycles, which empties the buffer at the first clock edge
  auto clear = [&](int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) {
      top->clear = 1;
      top->in_valid = random.chance(0.5);
      top->out_ready = random.chance(0.5);
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      checker.count_cycle();
      checker.check(!top->in_ready && !top->out_valid, "port open after a clear edge");
    }
    top->clk = 0;
    top->clear = 0;
    top->eval();
    model.clear();
  };

  top->clk = 0;
  top->clear = 0;
  reset(3);

  // Offer a beat in the first cycle after reset
  checker.progress("access in the first cycle after reset");
  tick(true, true);
  tick(true, true);

  // Stream at full rate
  checker.progress("full-rate streaming");
  uint64_t before = transfers_out;
  const int stream_cycles = 5000;
  for (int cycle = 0; cycle < stream_cycles; cycle++) tick(true, true);
  checker.check(transfers_out - before >= stream_cycles - 1, "%llu transfers in %d cycles",
                static_cast<unsigned long long>(transfers_out - before), stream_cycles);

  // Run random traffic with resets in mid-stream
  checker.progress("random traffic with resets and clears");
  for (int phase = 0; phase < 300; phase++) {
    double in_rate = 0.1 + 0.9 * random.below(4) / 3.0;
    double out_rate = 0.1 + 0.9 * random.below(4) / 3.0;
    int length = 20 + static_cast<int>(random.below(200));
    for (int cycle = 0; cycle < length; cycle++) tick(random.chance(in_rate), random.chance(out_rate));
    if (phase % 15 == 14) {
      reset(1 + static_cast<int>(random.below(3)));
      tick(true, random.chance(0.5));
    }
    if (phase % 15 == 7) {
      clear(1 + static_cast<int>(random.below(3)));
      tick(true, random.chance(0.5));
    }
  }

  checker.progress("%llu beats in, %llu out, %llu cycles", static_cast<unsigned long long>(transfers_in),
                   static_cast<unsigned long long>(transfers_out), static_cast<unsigned long long>(checker.cycles()));
  top->final();
  return checker.finish();
}
