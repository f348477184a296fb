// RAM wrapper testbench

#include <array>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kShapes = 16;
constexpr int kWords = 9;
using Word = std::array<uint32_t, kWords>;

Word random_word(hr_unit::Random &random, int width) {
  Word word{};
  for (int index = 0; index < kWords; index++) {
    int bits = width - index * 32;
    if (bits <= 0) break;
    word[index] = static_cast<uint32_t>(random.bits(bits >= 32 ? 32 : bits));
  }
  return word;
}

template <typename Port>
void write_port(Port &port, const Word &word) {
  for (int index = 0; index < kWords; index++) port[index] = word[index];
}

template <typename Port>
Word read_port(const Port &port) {
  Word word{};
  for (int index = 0; index < kWords; index++) word[index] = port[index];
  return word;
}

struct Shape {
  int width = 0;
  int depth = 0;
  std::vector<Word> sp_memory;
  std::vector<Word> rf_memory;
  bool sp_known = false;
  Word sp_expected{};
  bool rf_known = false;
  Word rf_expected{};
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker(MACROS ? "ram_macros" : "ram_behavioural", 200'000);
  hr_unit::Random random(0x5eed0006);

  // Read the shape table from the testbench top
  top->clk = 0;
  top->sp_enable = 0;
  top->rf_write_enable = 0;
  top->rf_read_enable = 0;
  top->eval();
  std::vector<Shape> shapes(kShapes);
  for (int index = 0; index < kShapes; index++) {
    shapes[index].width = static_cast<int>(top->shape_width[index]);
    shapes[index].depth = static_cast<int>(top->shape_depth[index]);
    shapes[index].sp_memory.resize(shapes[index].depth);
    shapes[index].rf_memory.resize(shapes[index].depth);
  }

  uint64_t sp_reads = 0;
  uint64_t rf_reads = 0;

  // Apply one cycle of operations and check every read port after the edge
  auto tick = [&](bool initialize, int address_step) {
    uint32_t sp_enable = 0;
    uint32_t sp_write = 0;
    uint32_t rf_write = 0;
    uint32_t rf_read = 0;
    struct Pending {
      bool sp_read = false;
      int sp_address = 0;
      bool rf_read = false;
      int rf_address = 0;
      bool sp_write = false;
      Word sp_data{};
      bool rf_write = false;
      int rf_write_address = 0;
      Word rf_data{};
    };
    std::vector<Pending> pending(kShapes);

    for (int index = 0; index < kShapes; index++) {
      Shape &shape = shapes[index];
      Pending &op = pending[index];
      if (initialize) {
        int address = address_step < shape.depth ? address_step : -1;
        if (address < 0) continue;
        op.sp_write = true;
        op.sp_address = address;
        op.rf_write = true;
        op.rf_write_address = address;
      } else {
        int choice = static_cast<int>(random.below(4));
        op.sp_address = static_cast<int>(random.below(shape.depth));
        op.sp_write = choice == 1;
        op.sp_read = choice >= 2;
        op.rf_write = random.chance(0.5);
        op.rf_write_address = static_cast<int>(random.below(shape.depth));
        op.rf_read = random.chance(0.5);
        op.rf_address = static_cast<int>(random.below(shape.depth));
        // Keep reads off the word written in the same cycle
        if (op.rf_read && op.rf_write && op.rf_address == op.rf_write_address) op.rf_read = false;
      }
      op.sp_data = random_word(random, shape.width);
      op.rf_data = random_word(random, shape.width);
      if (op.sp_write || op.sp_read) sp_enable |= 1u << index;
      if (op.sp_write) sp_write |= 1u << index;
      if (op.rf_write) rf_write |= 1u << index;
      if (op.rf_read) rf_read |= 1u << index;
      top->sp_address[index] = op.sp_address;
      write_port(top->sp_write_data[index], op.sp_data);
      top->rf_write_address[index] = op.rf_write_address;
      write_port(top->rf_write_data[index], op.rf_data);
      top->rf_read_address[index] = op.rf_address;
    }
    top->sp_enable = sp_enable;
    top->sp_write_enable = sp_write;
    top->rf_write_enable = rf_write;
    top->rf_read_enable = rf_read;
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();

    for (int index = 0; index < kShapes; index++) {
      Shape &shape = shapes[index];
      Pending &op = pending[index];
      if (op.sp_read) {
        shape.sp_expected = shape.sp_memory[op.sp_address];
        shape.sp_known = true;
        sp_reads++;
      }
      if (op.sp_write) shape.sp_memory[op.sp_address] = op.sp_data;
      if (op.rf_read) {
        shape.rf_expected = shape.rf_memory[op.rf_address];
        shape.rf_known = true;
        rf_reads++;
      }
      if (op.rf_write) shape.rf_memory[op.rf_write_address] = op.rf_data;
      if (shape.sp_known) {
        checker.check(read_port(top->sp_read_data[index]) == shape.sp_expected,
                      "cycle %llu: single-port %dx%d read data differs",
                      static_cast<unsigned long long>(checker.cycles()), shape.depth, shape.width);
      }
      if (shape.rf_known) {
        checker.check(read_port(top->rf_read_data[index]) == shape.rf_expected,
                      "cycle %llu: 1R1W %dx%d read data differs", static_cast<unsigned long long>(checker.cycles()),
                      shape.depth, shape.width);
      }
    }
  };

  // Write every word once
  int largest = 0;
  for (const Shape &shape : shapes) largest = shape.depth > largest ? shape.depth : largest;
  checker.progress("initializing %d shapes, up to %d words", kShapes, largest);
  for (int address = 0; address < largest; address++) tick(true, address);

  // Mix reads, writes and idle cycles
  const int cycles = 30'000;
  checker.progress("%d random cycles", cycles);
  for (int cycle = 0; cycle < cycles; cycle++) tick(false, 0);

  checker.check(sp_reads > 0 && rf_reads > 0, "no reads were made");
  checker.progress("%llu single-port reads, %llu 1R1W reads", static_cast<unsigned long long>(sp_reads),
                   static_cast<unsigned long long>(rf_reads));
  top->final();
  return checker.finish();
}
