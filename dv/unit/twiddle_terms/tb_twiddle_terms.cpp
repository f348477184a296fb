// Twiddle term ROM testbench

#include <memory>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"

namespace {

constexpr uint32_t kAddresses = 256;
constexpr uint32_t kDiagonal = 128;
constexpr uint32_t kPortMask = (1u << 17) - 1;

// Sum and difference of the magnitudes of W(1024, k), cos + sin and cos - sin
// Every address with bit 7 set reads the diagonal entry, k = 128.
void expected_terms(uint32_t address, uint32_t &sum, uint32_t &difference) {
  const uint32_t k = address >= kDiagonal ? kDiagonal : address;
  const hr::Cplx w = hr::twiddle(1024, k);
  sum = static_cast<uint32_t>(w.re - w.im) & kPortMask;
  difference = static_cast<uint32_t>(w.re + w.im) & kPortMask;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("twiddle_terms", 100'000);
  hr_unit::Random random(0x5eed0017);

  auto tick = [&](bool enable, uint32_t address) {
    top->enable = enable;
    top->read_address = address;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
  };

  // Check that the reference terms fit the unsigned port
  for (uint32_t k = 0; k <= kDiagonal; k++) {
    const hr::Cplx w = hr::twiddle(1024, k);
    checker.check(w.re - w.im >= 0 && w.re - w.im < (1 << 17) && w.re + w.im >= 0,
                  "reference terms of k = %u outside the port", k);
  }

  // Read every address in order, then in a random order, with the enable held
  uint32_t held_sum = 0;
  uint32_t held_difference = 0;
  uint64_t reads = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (uint32_t index = 0; index < kAddresses; index++) {
      const uint32_t address = pass == 0 ? index : static_cast<uint32_t>(random.below(kAddresses));
      tick(true, address);
      uint32_t sum = 0;
      uint32_t difference = 0;
      expected_terms(address, sum, difference);
      checker.check(top->read_sum == sum && top->read_difference == difference,
                    "address %u: sum %u difference %u, expected %u and %u", address, top->read_sum,
                    top->read_difference, sum, difference);
      held_sum = sum;
      held_difference = difference;
      reads++;

      // Hold the output through a few cycles without the enable at another address
      if (random.chance(0.25)) {
        for (uint64_t hold = 1 + random.below(3); hold > 0; hold--) {
          tick(false, static_cast<uint32_t>(random.below(kAddresses)));
          checker.check(top->read_sum == held_sum && top->read_difference == held_difference,
                        "output changed without the enable after address %u", address);
        }
      }
    }
    checker.progress("pass %d: %u addresses read", pass + 1, kAddresses);
  }

  checker.progress("%llu reads compared with the reference twiddles", static_cast<unsigned long long>(reads));
  top->final();
  return checker.finish();
}
