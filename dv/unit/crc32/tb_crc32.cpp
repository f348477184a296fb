// CRC-32 testbench

#include <array>
#include <cstring>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace {

constexpr int kBeatBytes = 16;
using Beat = std::array<uint8_t, kBeatBytes>;

// Bit-serial reflected CRC-32, least significant bit of each byte first
uint32_t serial_update(uint32_t state, const uint8_t *bytes, size_t length) {
  for (size_t index = 0; index < length; index++) {
    for (int bit = 0; bit < 8; bit++) {
      uint32_t in = (bytes[index] >> bit) & 1u;
      bool feedback = ((state ^ in) & 1u) != 0;
      state >>= 1;
      if (feedback) state ^= 0xEDB88320u;
    }
  }
  return state;
}

uint32_t serial_crc(const uint8_t *bytes, size_t length) {
  return serial_update(0xFFFFFFFFu, bytes, length) ^ 0xFFFFFFFFu;
}

// Byte 0 of a beat is tdata[7:0]
void drive_beat(Vtb *top, const Beat &beat) {
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; byte++) value |= uint32_t{beat[word * 4 + byte]} << (8 * byte);
    top->data[word] = value;
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  hr_unit::Checker checker("crc32", 2'000'000);
  hr_unit::Random random(0x5eed0002);

  // Confirm the reference against the standard check value
  const char *check_string = "123456789";
  checker.check(serial_crc(reinterpret_cast<const uint8_t *>(check_string), 9) == 0xCBF43926u,
                "serial reference gives %08x for the check string", serial_crc(reinterpret_cast<const uint8_t *>(check_string), 9));

  // Mirror of the two-stage timing, with the state from the serial reference
  struct Stage {
    bool start = false;
    bool advance = false;
    Beat beat{};
  } stage;
  uint32_t state = 0xFFFFFFFFu;

  auto tick = [&](bool enable, bool start, bool advance, const Beat &beat) {
    top->enable = enable;
    top->start = start;
    top->advance = advance;
    drive_beat(top.get(), beat);
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    checker.count_cycle();
    if (enable) {
      if (stage.start) state = 0xFFFFFFFFu;
      if (stage.advance) state = serial_update(state, stage.beat.data(), kBeatBytes);
      stage.start = start;
      stage.advance = advance;
      if (advance) stage.beat = beat;
    }
    checker.check(top->crc == (state ^ 0xFFFFFFFFu), "cycle %llu: crc %08x, expected %08x",
                  static_cast<unsigned long long>(checker.cycles()), top->crc, state ^ 0xFFFFFFFFu);
  };

  // Reset with random inputs
  top->rst_n = 0;
  top->clk = 0;
  top->eval();
  for (int cycle = 0; cycle < 4; cycle++) {
    top->clk = !top->clk;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();
  checker.check(top->crc == 0, "crc after reset is %08x", top->crc);

  // Send messages with bubbles and stalls, and check each total
  const int messages = 3000;
  uint64_t beats_sent = 0;
  checker.progress("%d random messages", messages);
  Beat idle{};
  for (int message = 0; message < messages; message++) {
    int length = static_cast<int>(random.below(message < 100 ? 3 : 41));
    double bubble = (message % 3 == 0) ? 0.0 : 0.3;
    double stall = (message % 4 == 0) ? 0.0 : 0.2;
    std::vector<uint8_t> bytes;
    for (int index = 0; index < length; index++) {
      Beat beat;
      for (auto &byte : beat) byte = static_cast<uint8_t>(random.bits(8));
      bytes.insert(bytes.end(), beat.begin(), beat.end());
      while (random.chance(bubble)) {
        Beat junk;
        for (auto &byte : junk) byte = static_cast<uint8_t>(random.bits(8));
        tick(true, false, false, junk);
      }
      bool sent = false;
      while (!sent) {
        bool enable = !random.chance(stall);
        tick(enable, index == 0, true, beat);
        sent = enable;
      }
      beats_sent++;
    }
    if (length == 0) {
      tick(true, true, false, idle);
    }

    // Let the pipeline drain, then compare with the whole-message CRC
    int drained = 0;
    while (drained < 2) {
      bool enable = !random.chance(stall);
      tick(enable, false, false, idle);
      if (enable) drained++;
    }
    uint32_t expected = serial_crc(bytes.data(), bytes.size());
    checker.check(top->crc == expected, "message %d of %d beats: crc %08x, expected %08x", message, length,
                  top->crc, expected);
  }

  // Start the next message right behind the last beat
  checker.progress("back-to-back messages");
  for (int message = 0; message < 200; message++) {
    int length = 1 + static_cast<int>(random.below(6));
    for (int index = 0; index < length; index++) {
      Beat beat;
      for (auto &byte : beat) byte = static_cast<uint8_t>(random.bits(8));
      tick(true, index == 0, true, beat);
      beats_sent++;
    }
  }

  checker.progress("%llu beats in %llu cycles", static_cast<unsigned long long>(beats_sent),
                   static_cast<unsigned long long>(checker.cycles()));
  top->final();
  return checker.finish();
}
