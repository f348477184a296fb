// Log2 testbench

#include <cmath>
#include <deque>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kLatency = 3;

// Q5.11 log2 with midpoint correction
uint16_t reference_log2(uint32_t x) {
  static const int kCorrection[16] = {27, 73, 109, 137, 156, 169, 175, 176, 171, 161, 147, 128, 106, 80, 50, 17};
  if (x == 0) return 0;
  int e = 31;
  while (((x >> e) & 1u) == 0) e--;
  uint32_t f = ((static_cast<uint64_t>(x) << (31 - e)) >> 20) & 0x7FFu;
  int64_t value = (int64_t{e} << 11) + f + kCorrection[f >> 7];
  if (value > 0xFFFF) value = 0xFFFF;
  return static_cast<uint16_t>(value);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("log2", 2'000'000);
  hr_unit::Random random(0x5eed0003);

  // Collect the stimulus
  std::vector<uint32_t> inputs;
  for (uint32_t value = 0; value < 65536; value++) inputs.push_back(value);
  for (int bit = 0; bit < 32; bit++) {
    uint32_t power = uint32_t{1} << bit;
    for (int64_t offset = -2; offset <= 2; offset++) inputs.push_back(static_cast<uint32_t>(power + offset));
  }
  inputs.push_back(0xFFFFFFFFu);
  inputs.push_back(0xFFFFFFFEu);
  inputs.push_back(0xFFC00000u);
  for (int index = 0; index < 200'000; index++) inputs.push_back(static_cast<uint32_t>(random.bits(32)));

  // Check the accuracy bound of the definition itself
  double worst_error = 0.0;
  for (uint32_t value : inputs) {
    if (value == 0) continue;
    double error = std::fabs(reference_log2(value) / 2048.0 - std::log2(static_cast<double>(value)));
    if (error > worst_error) worst_error = error;
  }
  checker.check(worst_error < 0.014, "reference error %.5f octave", worst_error);
  checker.progress("reference worst error %.5f octave over %zu inputs", worst_error, inputs.size());

  // Mirror the pipeline occupancy
  struct Slot {
    bool valid = false;
    uint16_t expected = 0;
    uint32_t input = 0;
  };
  std::deque<Slot> pipeline(kLatency);
  uint64_t outputs = 0;

  auto tick = [&](bool enable, bool valid, uint32_t value) {
    top->enable = enable;
    top->in_valid = valid;
    top->in_value = value;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
    if (enable) {
      pipeline.pop_back();
      pipeline.push_front({valid, reference_log2(value), value});
    }
    const Slot &last = pipeline.back();
    checker.check(top->out_valid == last.valid, "cycle %llu: out_valid %d, expected %d",
                  static_cast<unsigned long long>(checker.cycles()), top->out_valid, last.valid);
    if (last.valid && top->out_valid) {
      if (enable) outputs++;
      checker.check(top->out_value == last.expected, "lg(%u) = %u, expected %u", last.input, top->out_value,
                    last.expected);
    }
  };

  // Reset, then check the pipeline is empty
  top->rst_n = 0;
  top->clear = 0;
  top->clk = 0;
  top->eval();
  for (int cycle = 0; cycle < 4; cycle++) {
    top->clk = !top->clk;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();
  for (auto &slot : pipeline) slot.valid = false;
  checker.check(!top->out_valid, "out_valid set after reset");

  // Stream the inputs with gaps and stalls
  checker.progress("streaming %zu inputs", inputs.size());
  size_t next = 0;
  while (next < inputs.size()) {
    bool phase_dense = (next / 4096) % 2 == 0;
    bool enable = phase_dense || !random.chance(0.2);
    bool valid = phase_dense || !random.chance(0.3);
    uint32_t value = valid ? inputs[next] : static_cast<uint32_t>(random.bits(32));
    tick(enable, valid, value);
    if (enable && valid) next++;
  }
  for (int cycle = 0; cycle < kLatency + 2; cycle++) tick(true, false, 0);

  checker.check(outputs == inputs.size(), "%llu results for %zu inputs", static_cast<unsigned long long>(outputs),
                inputs.size());
  checker.progress("%llu results in %llu cycles", static_cast<unsigned long long>(outputs),
                   static_cast<unsigned long long>(checker.cycles()));
  top->final();
  return checker.finish();
}
