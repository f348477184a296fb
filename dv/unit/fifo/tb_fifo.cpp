// FIFO testbench

#include <array>
#include <deque>
#include <string>
#include <type_traits>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kWords = (WIDTH + 31) / 32;
constexpr int kFillLatency = RAM_STORAGE ? 3 : 1;
using Word = std::array<uint32_t, kWords>;

template <typename Port>
void write_port(Port &port, const Word &word) {
  if constexpr (std::is_integral_v<Port>) {
    uint64_t value = word[0];
    if constexpr (kWords > 1) value |= uint64_t{word[1]} << 32;
    port = static_cast<Port>(value);
  } else {
    for (int index = 0; index < kWords; index++) port[index] = word[index];
  }
}

template <typename Port>
Word read_port(const Port &port) {
  Word word{};
  if constexpr (std::is_integral_v<Port>) {
    uint64_t value = port;
    word[0] = static_cast<uint32_t>(value);
    if constexpr (kWords > 1) word[1] = static_cast<uint32_t>(value >> 32);
  } else {
    for (int index = 0; index < kWords; index++) word[index] = port[index];
  }
  return word;
}

Word random_word(hr_unit::Random &random) {
  Word word{};
  for (int index = 0; index < kWords; index++) {
    int bits = (index == kWords - 1 && WIDTH % 32 != 0) ? WIDTH % 32 : 32;
    word[index] = static_cast<uint32_t>(random.bits(bits));
  }
  return word;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  const std::string name = std::string("fifo_") + (RAM_STORAGE ? "ram" : "flop") + "_w" + std::to_string(WIDTH) +
                           "_d" + std::to_string(DEPTH);
  hr_unit::Checker checker(name, 1'000'000);
  hr_unit::Random random(0x5eed0005 + WIDTH * 131 + DEPTH);

  std::deque<Word> model;
  int starved_cycles = 0;
  bool first_after_reset = false;
  uint64_t pushes = 0;
  uint64_t pops = 0;
  uint64_t full_cycles = 0;
  uint64_t first_cycle_pushes = 0;

  // Check the reset state of every output
  auto check_closed = [&](const char *when) {
    checker.check(!top->push_ready && !top->pop_valid && top->fill_count == 0,
                  "%s: push_ready %d pop_valid %d fill_count %d", when, top->push_ready, top->pop_valid,
                  top->fill_count);
  };

  // Run one cycle, sampling handshakes before the clock edge
  auto tick = [&](bool push_valid, bool pop_ready) {
    Word data = random_word(random);
    top->push_valid = push_valid;
    write_port(top->push_data, data);
    top->pop_ready = pop_ready;
    top->clk = 0;
    top->eval();

    size_t size = model.size();
    checker.check(top->fill_count == size, "fill_count %d, model holds %zu", top->fill_count, size);
    checker.check(!top->push_ready || size < DEPTH, "push_ready while full");
    checker.check(top->push_ready || size == DEPTH || first_after_reset, "push_ready low with %zu entries", size);
    checker.check(!top->pop_valid || size > 0, "pop_valid while empty");
    if (top->pop_valid && size > 0) {
      checker.check(read_port(top->pop_data) == model.front(), "pop_data differs from the queue head");
    }
    starved_cycles = (size > 0 && !top->pop_valid) ? starved_cycles + 1 : 0;
    checker.check(starved_cycles <= kFillLatency, "head not offered %d cycles after it was pushed", starved_cycles);
    if (size == DEPTH) full_cycles++;

    bool push_fire = push_valid && top->push_ready;
    bool pop_fire = pop_ready && top->pop_valid;
    if (push_fire && first_after_reset) first_cycle_pushes++;
    if (pop_fire && !model.empty()) {
      model.pop_front();
      pops++;
    }
    if (push_fire) {
      model.push_back(data);
      pushes++;
    }
    first_after_reset = false;

    top->clk = 1;
    top->eval();
    checker.count_cycle();
  };

  // Hold reset for a few cycles, then release it between clock edges
  auto reset = [&](int cycles) {
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    top->eval();
    check_closed("in reset");
    for (int cycle = 0; cycle < cycles; cycle++) {
      top->push_valid = random.chance(0.5);
      top->pop_ready = random.chance(0.5);
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      check_closed("in reset");
      checker.count_cycle();
    }
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
    top->eval();
    model.clear();
    starved_cycles = 0;
    first_after_reset = true;
  };

  // Hold the synchronous clear for a few cycles, which empties the FIFO at the first clock edge
  auto clear = [&](int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) {
      top->clear = 1;
      top->push_valid = random.chance(0.5);
      write_port(top->push_data, random_word(random));
      top->pop_ready = random.chance(0.5);
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
      check_closed("after a clear edge");
      checker.count_cycle();
    }
    top->clk = 0;
    top->clear = 0;
    top->eval();
    model.clear();
    starved_cycles = 0;
    first_after_reset = true;
  };

  top->clk = 0;
  top->clear = 0;
  reset(3);

  // Push in the first cycle after reset
  checker.progress("access in the first cycle after reset");
  tick(true, true);
  for (int cycle = 0; cycle < 8; cycle++) tick(random.chance(0.5), random.chance(0.5));

  // Fill to full, hold, then drain to empty
  checker.progress("fill and drain");
  for (int round = 0; round < 20; round++) {
    for (int cycle = 0; cycle < DEPTH * 3 + 8; cycle++) tick(random.chance(0.9), false);
    checker.check(model.size() == DEPTH && !top->push_ready, "not full after filling, %zu entries", model.size());
    for (int cycle = 0; cycle < DEPTH * 3 + 8; cycle++) tick(false, random.chance(0.9));
    checker.check(model.empty() && !top->pop_valid, "not empty after draining, %zu entries", model.size());
  }

  // Stream at full rate on both sides
  checker.progress("full-rate streaming");
  uint64_t pushes_before = pushes;
  uint64_t pops_before = pops;
  const int stream_cycles = 4000;
  for (int cycle = 0; cycle < stream_cycles; cycle++) tick(true, true);
  checker.check(pushes - pushes_before >= stream_cycles - 1, "%llu pushes in %d cycles",
                static_cast<unsigned long long>(pushes - pushes_before), stream_cycles);
  checker.check(pops - pops_before >= stream_cycles - kFillLatency - 1, "%llu pops in %d cycles",
                static_cast<unsigned long long>(pops - pops_before), stream_cycles);

  // Run random traffic with resets in mid-stream
  checker.progress("random traffic with resets and clears");
  for (int phase = 0; phase < 200; phase++) {
    double push_rate = 0.1 + 0.8 * random.below(5) / 4.0;
    double pop_rate = 0.1 + 0.8 * random.below(5) / 4.0;
    int length = 50 + static_cast<int>(random.below(400));
    for (int cycle = 0; cycle < length; cycle++) tick(random.chance(push_rate), random.chance(pop_rate));
    if (phase % 10 == 9) {
      reset(1 + static_cast<int>(random.below(3)));
      tick(true, random.chance(0.5));
    }
    if (phase % 10 == 4) {
      clear(1 + static_cast<int>(random.below(3)));
      tick(true, random.chance(0.5));
    }
  }

  checker.check(full_cycles > 0, "the FIFO never filled");
  checker.check(first_cycle_pushes == 0, "%llu pushes taken in the first cycle after a reset",
                static_cast<unsigned long long>(first_cycle_pushes));
  checker.progress("%llu pushes, %llu pops, %llu full cycles, %llu cycles", static_cast<unsigned long long>(pushes),
                   static_cast<unsigned long long>(pops), static_cast<unsigned long long>(full_cycles),
                   static_cast<unsigned long long>(checker.cycles()));
  top->final();
  return checker.finish();
}
