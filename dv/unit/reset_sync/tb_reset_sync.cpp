// Reset synchronizer testbench

#include "Vtb.h"
#include "hr_unit.h"

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("reset_sync", 100'000);
  hr_unit::Random random(0x5eed0008);

  auto edge = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
  };

  top->clk = 0;
  top->rst_n_async = 1;
  top->eval();

  checker.progress("1000 reset pulses");
  for (int pulse = 0; pulse < 1000; pulse++) {
    // Assert between edges and expect the output to follow at once
    int phase = static_cast<int>(random.below(2));
    if (phase) {
      top->clk = 1;
      top->eval();
    }
    top->rst_n_async = 0;
    top->eval();
    checker.check(top->rst_n_sync == 0, "pulse %d: output not asserted with the input", pulse);

    // Hold for a random number of edges
    int held = static_cast<int>(random.below(4));
    for (int cycle = 0; cycle < held; cycle++) {
      edge();
      checker.check(top->rst_n_sync == 0, "pulse %d: output released while the input is low", pulse);
    }

    // Release between edges and count edges until the output rises
    top->clk = 0;
    top->eval();
    top->rst_n_async = 1;
    top->eval();
    checker.check(top->rst_n_sync == 0, "pulse %d: output released with the input", pulse);
    edge();
    checker.check(top->rst_n_sync == 0, "pulse %d: output released after one edge", pulse);
    edge();
    checker.check(top->rst_n_sync == 1, "pulse %d: output not released after two edges", pulse);

    // Stay released
    int run = static_cast<int>(random.below(5));
    for (int cycle = 0; cycle < run; cycle++) {
      edge();
      checker.check(top->rst_n_sync == 1, "pulse %d: output dropped without a reset", pulse);
    }
  }

  top->final();
  return checker.finish();
}
