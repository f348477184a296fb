// Square sum testbench

#include <string>
#include <type_traits>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int64_t kMin = -(int64_t{1} << (WIDTH - 1));
constexpr int64_t kMax = (int64_t{1} << (WIDTH - 1)) - 1;
constexpr uint64_t kValueMask = (uint64_t{1} << WIDTH) - 1;
constexpr uint64_t kSumMask = (uint64_t{1} << SUM_WIDTH) - 1;

// Load packed words into a port of any width
template <typename Port>
void drive(Port &port, const uint32_t *packed, int words) {
  if constexpr (std::is_integral_v<Port>) {
    uint64_t value = packed[0];
    if (words > 1) value |= static_cast<uint64_t>(packed[1]) << 32;
    port = static_cast<Port>(value);
  } else {
    for (int word = 0; word < words; word++) port[word] = packed[word];
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  const std::string name = "square_w" + std::to_string(WIDTH) + "_t" + std::to_string(TERMS);
  hr_unit::Checker checker(name, 0);
  hr_unit::Random random(0x5eed5a0e);

  // Drive one set of values and compare the total with the sum of their squares
  std::vector<int64_t> values(TERMS);
  auto check = [&]() {
    constexpr int kWords = (WIDTH * TERMS + 31) / 32;
    uint32_t packed[kWords] = {};
    int64_t expected = 0;
    for (int term = 0; term < TERMS; term++) {
      uint64_t bits = static_cast<uint64_t>(values[term]) & kValueMask;
      for (int bit = 0; bit < WIDTH; bit++) {
        int position = WIDTH * term + bit;
        if ((bits >> bit) & 1) packed[position / 32] |= 1u << (position % 32);
      }
      expected += values[term] * values[term];
    }
    drive(top->values, packed, kWords);
    top->eval();
    uint64_t got = static_cast<uint64_t>(top->total) & kSumMask;
    checker.check(got == static_cast<uint64_t>(expected), "values from %lld: got %llu, expected %lld",
                  static_cast<long long>(values[0]), static_cast<unsigned long long>(got),
                  static_cast<long long>(expected));
  };

  // Give every term the same corner value
  const std::vector<int64_t> corners = {kMin, kMin + 1, -2, -1, 0, 1, 2, kMax - 1, kMax};
  checker.progress("%zu corner values on every term", corners.size());
  for (int64_t corner : corners) {
    for (int term = 0; term < TERMS; term++) values[term] = corner;
    check();
  }

  // Sweep every pair of values when the width is small
  if (WIDTH <= 8 && TERMS == 2) {
    checker.progress("every pair of %d-bit values", WIDTH);
    for (int64_t first = kMin; first <= kMax; first++)
      for (int64_t second = kMin; second <= kMax; second++) {
        values[0] = first;
        values[1] = second;
        check();
      }
  }

  // Draw random values, a tenth of them from the corners
  const int random_count = 200'000;
  checker.progress("%d random value sets", random_count);
  for (int index = 0; index < random_count; index++) {
    for (int term = 0; term < TERMS; term++)
      values[term] = random.chance(0.1) ? corners[random.below(corners.size())]
                                        : hr_unit::sign_extend(random.bits(WIDTH), WIDTH);
    check();
  }

  top->final();
  return checker.finish();
}
