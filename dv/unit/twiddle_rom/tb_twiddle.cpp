// Twiddle ROM testbench

#include <memory>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"

#ifndef TWIDDLE_TERMS
#error "TWIDDLE_TERMS must be 0 for hr_twiddle_rom or 1 for hr_twiddle_terms_rom"
#endif

namespace {

constexpr uint32_t kAddresses = 256;
constexpr uint32_t kDiagonal = 128;
constexpr int64_t kPortLimit = int64_t{1} << 17;

struct Pair {
  int64_t first = 0;
  int64_t second = 0;
};

#if TWIDDLE_TERMS
constexpr const char *kName = "twiddle_terms";
constexpr uint32_t kSeed = 0x5eed0017;
constexpr const char *kFirstName = "sum";
constexpr const char *kSecondName = "difference";

// Sum and difference of the magnitudes of W(1024, k), cos + sin and cos - sin
Pair reference(uint32_t k) {
  const hr::Cplx w = hr::twiddle(1024, k);
  return {w.re - w.im, w.re + w.im};
}

Pair read_ports(const Vtb &top) { return {top.read_sum, top.read_difference}; }
#else
constexpr const char *kName = "twiddle_rom";
constexpr uint32_t kSeed = 0x5eed0018;
constexpr const char *kFirstName = "cosine";
constexpr const char *kSecondName = "sine";

// Magnitudes of cos and sin of W(1024, k)
Pair reference(uint32_t k) {
  const hr::Cplx w = hr::twiddle(1024, k);
  return {w.re, -w.im};
}

Pair read_ports(const Vtb &top) { return {top.read_cosine, top.read_sine}; }
#endif

// Every address with bit 7 set reads the diagonal entry, k = 128
Pair expected(uint32_t address) { return reference(address >= kDiagonal ? kDiagonal : address); }

bool fits(int64_t value) { return value >= 0 && value < kPortLimit; }

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker(kName, 100'000);
  hr_unit::Random random(kSeed);

  auto tick = [&](bool enable, uint32_t address) {
    top->enable = enable;
    top->read_address = address;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
  };

  // Check that the reference values fit the unsigned port
  for (uint32_t k = 0; k <= kDiagonal; k++) {
    const Pair value = reference(k);
    checker.check(fits(value.first) && fits(value.second),
                  "reference %s %lld or %s %lld of k = %u outside the port", kFirstName,
                  static_cast<long long>(value.first), kSecondName, static_cast<long long>(value.second), k);
  }

  // Read every address in order, then in a random order, with the enable held
  Pair held;
  uint64_t reads = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (uint32_t index = 0; index < kAddresses; index++) {
      const uint32_t address = pass == 0 ? index : static_cast<uint32_t>(random.below(kAddresses));
      tick(true, address);
      const Pair want = expected(address);
      const Pair got = read_ports(*top);
      checker.check(got.first == want.first && got.second == want.second,
                    "address %u: %s %lld %s %lld, expected %lld and %lld", address, kFirstName,
                    static_cast<long long>(got.first), kSecondName, static_cast<long long>(got.second),
                    static_cast<long long>(want.first), static_cast<long long>(want.second));
      held = want;
      reads++;

      // Hold the output through a few cycles without the enable at another address
      if (random.chance(0.25)) {
        for (uint64_t hold = 1 + random.below(3); hold > 0; hold--) {
          tick(false, static_cast<uint32_t>(random.below(kAddresses)));
          const Pair now = read_ports(*top);
          checker.check(now.first == held.first && now.second == held.second,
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
