// Rounding and saturation testbench

#include <string>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

using Wide = __int128;

struct Expected {
  int64_t value;
  bool saturated;
};

// Round v / 2^s to nearest, ties to even
Wide reference_round(Wide v, int s) {
  if (s == 0) return v;
  Wide q = v >> s;
  Wide r = v - q * (Wide{1} << s);
  Wide half = Wide{1} << (s - 1);
  if (r > half) return q + 1;
  if (r < half) return q;
  return q + (q & 1);
}

// Clamp to the signed w-bit range
Expected reference_saturate(Wide v, int w) {
  Wide high = (Wide{1} << (w - 1)) - 1;
  Wide low = -(Wide{1} << (w - 1));
  if (v > high) return {static_cast<int64_t>(high), true};
  if (v < low) return {static_cast<int64_t>(low), true};
  return {static_cast<int64_t>(v), false};
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  const std::string name = "round_sat_in" + std::to_string(IN_WIDTH) + "_out" + std::to_string(OUT_WIDTH);
  hr_unit::Checker checker(name, 10'000'000);
  hr_unit::Random random(0x5eed0001);
  const int shift_limit = 1 << SHIFT_WIDTH;

  uint64_t saturations = 0;
  uint64_t ties = 0;

  // Drive one value and compare against the definition
  auto apply = [&](int64_t value, int shift) {
    top->value_in = static_cast<uint64_t>(value) & ((IN_WIDTH >= 64) ? ~uint64_t{0} : ((uint64_t{1} << IN_WIDTH) - 1));
    top->shift = shift;
    top->eval();
    checker.count_cycle();
    Expected expected = reference_saturate(reference_round(value, shift), OUT_WIDTH);
    int64_t got = hr_unit::sign_extend(top->value_out, OUT_WIDTH);
    bool got_saturated = top->saturated;
    if (expected.saturated) saturations++;
    if (shift > 0 && shift < 63 && (static_cast<uint64_t>(value) & ((uint64_t{1} << shift) - 1)) == (uint64_t{1} << (shift - 1)))
      ties++;
    checker.check(got == expected.value && got_saturated == expected.saturated,
                  "v=%lld s=%d: got %lld sat %d, expected %lld sat %d", static_cast<long long>(value), shift,
                  static_cast<long long>(got), got_saturated, static_cast<long long>(expected.value),
                  expected.saturated);
  };

  const int64_t min_value = -(int64_t{1} << (IN_WIDTH - 1));
  const int64_t max_value = (int64_t{1} << (IN_WIDTH - 1)) - 1;

  if (EXHAUSTIVE) {
    // Sweep every value and shift
    checker.progress("exhaustive sweep of %d values and %d shifts", 1 << IN_WIDTH, shift_limit);
    for (int shift = 0; shift < shift_limit; shift++) {
      for (int64_t value = min_value; value <= max_value; value++) apply(value, shift);
    }
  } else {
    // Cover the range ends and ties at every shift
    checker.progress("corner values at %d shifts", shift_limit);
    for (int shift = 0; shift < shift_limit; shift++) {
      for (int64_t value : {min_value, min_value + 1, int64_t{-1}, int64_t{0}, int64_t{1}, max_value - 1, max_value})
        apply(value, shift);
      if (shift > 0 && shift < IN_WIDTH) {
        int64_t half = int64_t{1} << (shift - 1);
        for (int64_t base : {int64_t{0}, int64_t{1}, int64_t{2}, int64_t{-1}, int64_t{-2}, int64_t{5}}) {
          int64_t scaled = base * (int64_t{1} << shift);
          for (int64_t offset : {half - 1, half, half + 1}) {
            int64_t value = scaled + offset;
            if (value >= min_value && value <= max_value) apply(value, shift);
          }
        }
      }
    }

    // Drive random values with random and in-range shifts
    const int random_count = 400'000;
    checker.progress("%d random values", random_count);
    for (int index = 0; index < random_count; index++) {
      int64_t value = hr_unit::sign_extend(random.bits(IN_WIDTH), IN_WIDTH);
      int shift = (index & 1) ? static_cast<int>(random.below(shift_limit))
                              : static_cast<int>(random.below(IN_WIDTH < shift_limit ? IN_WIDTH : shift_limit));
      apply(value, shift);
    }
  }

  checker.progress("%llu saturating cases, %llu exact ties", static_cast<unsigned long long>(saturations),
                   static_cast<unsigned long long>(ties));
  checker.check(saturations > 0 || OUT_WIDTH >= IN_WIDTH, "no saturating case was driven");
  checker.check(ties > 0, "no tie was driven");
  top->final();
  return checker.finish();
}
