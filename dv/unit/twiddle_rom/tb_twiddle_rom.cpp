// Twiddle ROM testbench

#include <memory>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"

namespace {

constexpr uint32_t kAddresses = 256;
constexpr uint32_t kDiagonal = 128;

// Magnitudes of cos and sin of W(1024, k)
// Every address with bit 7 set reads the diagonal entry, k = 128.
void expected_parts(uint32_t address, uint32_t &cosine, uint32_t &sine) {
  const uint32_t k = address >= kDiagonal ? kDiagonal : address;
  const hr::Cplx w = hr::twiddle(1024, k);
  cosine = static_cast<uint32_t>(w.re);
  sine = static_cast<uint32_t>(-w.im);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("twiddle_rom", 100'000);
  hr_unit::Random random(0x5eed0018);

  auto tick = [&](bool enable, uint32_t address) {
    top->enable = enable;
    top->read_address = address;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
  };

  // Check that the reference parts fit the unsigned port
  for (uint32_t k = 0; k <= kDiagonal; k++) {
    const hr::Cplx w = hr::twiddle(1024, k);
    checker.check(w.re >= 0 && w.re < (1 << 17) && -w.im >= 0 && -w.im < (1 << 17),
                  "reference parts of k = %u outside the port", k);
  }

  // Read every address in order, then in a random order, with the enable held
  uint32_t held_cosine = 0;
  uint32_t held_sine = 0;
  uint64_t reads = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (uint32_t index = 0; index < kAddresses; index++) {
      const uint32_t address = pass == 0 ? index : static_cast<uint32_t>(random.below(kAddresses));
      tick(true, address);
      uint32_t cosine = 0;
      uint32_t sine = 0;
      expected_parts(address, cosine, sine);
      checker.check(top->read_cosine == cosine && top->read_sine == sine,
                    "address %u: cosine %u sine %u, expected %u and %u", address, top->read_cosine,
                    top->read_sine, cosine, sine);
      held_cosine = cosine;
      held_sine = sine;
      reads++;

      // Hold the output through a few cycles without the enable at another address
      if (random.chance(0.25)) {
        for (uint64_t hold = 1 + random.below(3); hold > 0; hold--) {
          tick(false, static_cast<uint32_t>(random.below(kAddresses)));
          checker.check(top->read_cosine == held_cosine && top->read_sine == held_sine,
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
