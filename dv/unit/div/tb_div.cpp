// Divider testbench

#include <deque>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kLatency = QUOTIENT_WIDTH + 1;
constexpr uint64_t kQuotientMax = (uint64_t{1} << QUOTIENT_WIDTH) - 1;
constexpr uint64_t kDividendMax = (uint64_t{1} << DIVIDEND_WIDTH) - 1;
constexpr uint64_t kDivisorMax = (uint64_t{1} << DIVISOR_WIDTH) - 1;

// Floor division clamped to the quotient width
uint64_t reference_divide(uint64_t a, uint64_t b) {
  if (b == 0) return kQuotientMax;
  uint64_t q = a / b;
  return q > kQuotientMax ? kQuotientMax : q;
}

struct Operation {
  uint64_t dividend;
  uint64_t divisor;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  const std::string name = "div_a" + std::to_string(DIVIDEND_WIDTH) + "_b" + std::to_string(DIVISOR_WIDTH) + "_q" +
                           std::to_string(QUOTIENT_WIDTH);
  hr_unit::Checker checker(name, 2'000'000);
  hr_unit::Random random(0x5eed0004);

  // Collect corner operands
  std::vector<Operation> operations;
  std::vector<uint64_t> dividends = {0, 1, 2, 3, kDividendMax, kDividendMax - 1, kDividendMax >> 1,
                                     (kDividendMax >> 1) + 1, kQuotientMax & kDividendMax, kQuotientMax + 1};
  std::vector<uint64_t> divisors = {0, 1, 2, 3, kDivisorMax, kDivisorMax - 1, kDivisorMax >> 1, (kDivisorMax >> 1) + 1};
  for (uint64_t a : dividends)
    for (uint64_t b : divisors) operations.push_back({a & kDividendMax, b});

  // Place quotients on both sides of the clamp
  for (int index = 0; index < 2000; index++) {
    uint64_t b = 1 + random.below(kDivisorMax);
    uint64_t product = b * (kQuotientMax + 1);
    for (int64_t offset : {-1, 0, 1}) {
      uint64_t a = product + offset;
      if (product <= kDividendMax && a <= kDividendMax) operations.push_back({a, b});
    }
    uint64_t a = (b * (random.below(kQuotientMax + 1))) + random.below(b);
    if (a <= kDividendMax) operations.push_back({a, b});
  }

  // Add random operands, with small divisors and zero divisors mixed in
  for (int index = 0; index < 150'000; index++) {
    uint64_t a = random.bits(DIVIDEND_WIDTH);
    uint64_t b = random.bits(DIVISOR_WIDTH);
    if (index % 7 == 0) b = random.bits(1 + static_cast<int>(random.below(DIVISOR_WIDTH)));
    if (index % 101 == 0) b = 0;
    operations.push_back({a, b});
  }

  // Mirror the pipeline occupancy
  struct Slot {
    bool valid = false;
    uint64_t expected = 0;
    uint64_t tag = 0;
    Operation operation{};
  };
  std::deque<Slot> pipeline(kLatency);
  uint64_t results = 0;
  uint64_t clamps = 0;

  auto tick = [&](bool enable, bool valid, const Operation &operation, uint64_t tag) {
    top->enable = enable;
    top->in_valid = valid;
    top->dividend = operation.dividend;
    top->divisor = operation.divisor;
    top->in_tag = tag;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
    if (enable) {
      pipeline.pop_back();
      pipeline.push_front({valid, reference_divide(operation.dividend, operation.divisor), tag, operation});
    }
    const Slot &last = pipeline.back();
    checker.check(top->out_valid == last.valid, "cycle %llu: out_valid %d, expected %d",
                  static_cast<unsigned long long>(checker.cycles()), top->out_valid, last.valid);
    if (last.valid && top->out_valid) {
      if (enable) {
        results++;
        if (last.expected == kQuotientMax) clamps++;
      }
      checker.check(top->quotient == last.expected && top->out_tag == last.tag,
                    "%llu / %llu: quotient %llu tag %llu, expected %llu tag %llu",
                    static_cast<unsigned long long>(last.operation.dividend),
                    static_cast<unsigned long long>(last.operation.divisor),
                    static_cast<unsigned long long>(top->quotient), static_cast<unsigned long long>(top->out_tag),
                    static_cast<unsigned long long>(last.expected), static_cast<unsigned long long>(last.tag));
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
  checker.check(!top->out_valid, "out_valid set after reset");

  // Issue one division per cycle in dense phases and with stalls and gaps otherwise
  checker.progress("%zu divisions, latency %d", operations.size(), kLatency);
  size_t next = 0;
  uint64_t tag = 0;
  while (next < operations.size()) {
    bool dense = (next / 5000) % 2 == 0;
    bool enable = dense || !random.chance(0.25);
    bool valid = dense || !random.chance(0.3);
    Operation operation = valid ? operations[next] : Operation{random.bits(DIVIDEND_WIDTH), random.bits(DIVISOR_WIDTH)};
    tick(enable, valid, operation, tag & ((uint64_t{1} << TAG_WIDTH) - 1));
    if (enable && valid) {
      next++;
      tag++;
    }
  }
  for (int cycle = 0; cycle < kLatency + 2; cycle++) tick(true, false, Operation{0, 0}, 0);

  checker.check(results == operations.size(), "%llu results for %zu divisions",
                static_cast<unsigned long long>(results), operations.size());
  checker.check(clamps > 0, "no clamped result was driven");
  checker.progress("%llu results, %llu clamped, %llu cycles", static_cast<unsigned long long>(results),
                   static_cast<unsigned long long>(clamps), static_cast<unsigned long long>(checker.cycles()));
  top->final();
  return checker.finish();
}
