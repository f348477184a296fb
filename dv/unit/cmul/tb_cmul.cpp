// Complex multiplier testbench

#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kProductWidth = A_WIDTH + B_WIDTH + 1;
constexpr int64_t kAMin = -(int64_t{1} << (A_WIDTH - 1));
constexpr int64_t kAMax = (int64_t{1} << (A_WIDTH - 1)) - 1;
constexpr int64_t kBMin = -(int64_t{1} << (B_WIDTH - 1));
constexpr int64_t kBMax = (int64_t{1} << (B_WIDTH - 1)) - 1;

struct Operands {
  int64_t a_re;
  int64_t a_im;
  int64_t b_re;
  int64_t b_im;
};

uint64_t mask(int64_t value, int width) { return static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1); }

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  const std::string name = "cmul_a" + std::to_string(A_WIDTH) + "_b" + std::to_string(B_WIDTH);
  hr_unit::Checker checker(name, 2'000'000);
  hr_unit::Random random(0x5eed0c31);

  // Pipeline of the model, one entry per register stage
  Operands stage1{};
  Operands stage2{};
  Operands stage3{};
  int filled = 0;
  uint64_t holds = 0;

  // Check the tree on one operand pair
  auto check_tree = [&](int64_t a, int64_t b) {
    top->tree_a = mask(a, A_WIDTH);
    top->tree_b = mask(b, B_WIDTH);
    top->eval();
    int64_t got = hr_unit::sign_extend(top->tree_product, A_WIDTH + B_WIDTH);
    checker.check(got == a * b, "tree %lld * %lld: got %lld, expected %lld", static_cast<long long>(a),
                  static_cast<long long>(b), static_cast<long long>(got), static_cast<long long>(a * b));
  };

  // Clock one cycle, then compare the outputs with the model's last stage
  auto step = [&](const Operands &in, bool enable) {
    top->a_re = mask(in.a_re, A_WIDTH);
    top->a_im = mask(in.a_im, A_WIDTH);
    top->b_re = mask(in.b_re, B_WIDTH);
    top->b_im = mask(in.b_im, B_WIDTH);
    top->enable = enable;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
    if (enable) {
      stage3 = stage2;
      stage2 = stage1;
      stage1 = in;
      filled++;
    } else {
      holds++;
    }
    if (filled < 3) return;
    int64_t expected_re = stage3.a_re * stage3.b_re - stage3.a_im * stage3.b_im;
    int64_t expected_im = stage3.a_re * stage3.b_im + stage3.a_im * stage3.b_re;
    int64_t got_re = hr_unit::sign_extend(top->product_re, kProductWidth);
    int64_t got_im = hr_unit::sign_extend(top->product_im, kProductWidth);
    checker.check(got_re == expected_re && got_im == expected_im,
                  "(%lld, %lld) * (%lld, %lld): got (%lld, %lld), expected (%lld, %lld)",
                  static_cast<long long>(stage3.a_re), static_cast<long long>(stage3.a_im),
                  static_cast<long long>(stage3.b_re), static_cast<long long>(stage3.b_im),
                  static_cast<long long>(got_re), static_cast<long long>(got_im),
                  static_cast<long long>(expected_re), static_cast<long long>(expected_im));
  };

  // Sweep every combination of corner operands
  const std::vector<int64_t> a_corners = {kAMin, kAMin + 1, -1, 0, 1, kAMax - 1, kAMax};
  const std::vector<int64_t> b_corners = {kBMin, kBMin + 1, -1, 0, 1, kBMax - 1, kBMax};
  checker.progress("%zu corner operand sets", a_corners.size() * a_corners.size() * b_corners.size() *
                                                  b_corners.size());
  for (int64_t a_re : a_corners)
    for (int64_t a_im : a_corners)
      for (int64_t b_re : b_corners)
        for (int64_t b_im : b_corners) {
          step({a_re, a_im, b_re, b_im}, true);
          check_tree(a_re, b_re);
        }

  // Drive random operands, some drawn from the corners, with enable low on about a third of cycles
  const int random_count = 300'000;
  checker.progress("%d random operand sets", random_count);
  auto draw_a = [&]() {
    return random.chance(0.1) ? a_corners[random.below(a_corners.size())]
                              : hr_unit::sign_extend(random.bits(A_WIDTH), A_WIDTH);
  };
  auto draw_b = [&]() {
    return random.chance(0.1) ? b_corners[random.below(b_corners.size())]
                              : hr_unit::sign_extend(random.bits(B_WIDTH), B_WIDTH);
  };
  for (int index = 0; index < random_count; index++) {
    Operands in{draw_a(), draw_a(), draw_b(), draw_b()};
    step(in, !random.chance(0.33));
    check_tree(draw_a(), draw_b());
  }

  checker.progress("%llu cycles with enable low", static_cast<unsigned long long>(holds));
  checker.check(holds > 0, "enable was never low");
  top->final();
  return checker.finish();
}
