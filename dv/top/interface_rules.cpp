// Port and register rules of the interface
#include "interface_rules.h"

#include <utility>

#include "tables.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint32_t kIdDopplerEngine = 2;
constexpr uint32_t kIdReportWriter = 4;

constexpr uint16_t kCtrl = 0x0008;
constexpr uint16_t kIrqEnable = 0x0014;
constexpr uint16_t kExpectedFrame = 0x0018;
constexpr uint16_t kCubeA = 0x0020;
constexpr uint16_t kCubeB = 0x0028;
constexpr uint16_t kSpare = 0x0030;
constexpr uint16_t kWriteWeights = 0x0038;
constexpr uint16_t kMemReserved = 0x0040;
constexpr uint16_t kRingProducer = 0x0044;
constexpr uint16_t kSkewShift = 0x0520;
constexpr uint16_t kCountersFirst = 0x0100;
constexpr uint16_t kCountersLast = 0x0170;

bool post_class(uint32_t id) { return id == kIdDopplerEngine || id == kIdReportWriter; }

}  // namespace


void WriteRules::reset() {
  post_limit_ = 32 - kIngestSlotsReset;
  post_outstanding_ = 0;
  beats_left_.clear();
  leading_beats_ = 0;
}

void WriteRules::write_issued(const Burst &burst, uint64_t cycle) {
  // At most one burst of W beats may still be queued ahead of an AW
  checker_.check(beats_left_.size() <= 1,
                 "cycle %llu: AW id %u at 0x%llx issued with %zu earlier bursts still sending W beats, at most 1",
                 static_cast<ull>(cycle), burst.id, static_cast<ull>(burst.address), beats_left_.size());
  const uint64_t taken = std::min<uint64_t>(leading_beats_, burst.beats);
  leading_beats_ -= taken;
  if (taken < burst.beats) beats_left_.push_back(burst.beats - static_cast<uint32_t>(taken));

  // The post class holds a write slot from its grant to its response
  if (!post_class(burst.id)) return;
  ++post_outstanding_;
  post_peak_ = std::max(post_peak_, post_outstanding_);
  checker_.check(post_outstanding_ <= post_limit_,
                 "cycle %llu: %u post-class writes outstanding with AW id %u at 0x%llx, MEM_RESERVED leaves %u",
                 static_cast<ull>(cycle), post_outstanding_, burst.id, static_cast<ull>(burst.address), post_limit_);
}

void WriteRules::write_completed(const Burst &burst, uint64_t cycle) {
  (void)cycle;
  if (post_class(burst.id) && post_outstanding_ > 0) --post_outstanding_;
}

void WriteRules::sample(const Vtb &top) {
  if (!top.m_axi_wvalid || !top.m_axi_wready) return;
  if (beats_left_.empty()) {
    ++leading_beats_;
    return;
  }
  if (--beats_left_.front() == 0) beats_left_.pop_front();
}

void check_register_map(Bench &bench, hr_unit::Checker &checker) {
  checker.progress("register map: refused addresses, read-only words, reserved bits and byte strobes");

  // Unmapped holes and unaligned addresses inside mapped ranges
  const uint16_t unmapped[] = {0x0058, 0x00F8, 0x0178, 0x01FC, 0x0524, 0x052C, 0x0540, 0x05FC,
                               0x0600, 0x07FC, 0x6900, 0x6FFC, 0x7700, 0x77FC, 0x7F00, 0x7FFC, 0xA000};
  for (uint16_t address : unmapped) {
    bench.apb_read(address, true);
    bench.apb_write(address, 0xFFFFFFFF, true);
  }
  const uint16_t unaligned[] = {0x0202, 0x0301, 0x0803, 0x4001, 0x7802};
  for (uint16_t address : unaligned) bench.apb_read(address, true);

  // A refused write changes nothing
  bench.apb_write(kExpectedFrame, 0x5A5A);
  bench.apb_write(kExpectedFrame + 2, 0x1234, true);
  bench.apb_write(kExpectedFrame + 1, 0x1234, true);
  checker.check(bench.apb_read(kExpectedFrame) == 0x5A5A, "EXPECTED_FRAME changed by an unaligned write");
  const uint16_t entry = rx_cal_address(1, 7);
  bench.apb_write(entry, 0x0ABC0DEF);
  bench.apb_write(entry + 1, 0xFFFFFFFF, true);
  const uint8_t strobes[] = {0x0, 0x1, 0x7, 0x8, 0xE};
  for (uint8_t strobe : strobes) bench.apb_write(entry, 0xFFFFFFFF, true, strobe);
  checker.check(bench.apb_read(entry) == 0x0ABC0DEF, "RX calibration entry changed by a refused write");

  // Counters, logs, pointers and high-water marks refuse writes and keep their values
  std::vector<uint16_t> read_only;
  for (uint16_t address = kCountersFirst; address <= kCountersLast; address += 4) read_only.push_back(address);
  for (uint16_t address : {0x0204, 0x02FC, 0x0300, 0x03FC, 0x0404, 0x04FC, 0x0500, 0x050C, 0x0510, 0x051C, 0x0530,
                           0x053C}) {
    read_only.push_back(address);
  }
  for (uint16_t address : read_only) {
    const uint32_t before = bench.apb_read(address);
    bench.apb_write(address, ~before, true);
    const uint32_t after = bench.apb_read(address);
    checker.check(after == before, "read-only 0x%04x reads 0x%08x after a refused write, 0x%08x before", address,
                  after, before);
  }

  // A producer write past four descriptors is refused in either direction
  const uint32_t producer = bench.apb_read(kRingProducer);
  bench.apb_write(kRingProducer, (producer + 5) % 8, true);
  bench.apb_write(kRingProducer, (producer + 7) % 8, true);
  checker.check(bench.apb_read(kRingProducer) == producer, "RING_PRODUCER moved by a refused write");

  // Reserved bits read as zero
  const std::pair<uint16_t, uint32_t> fields[] = {
      {kCubeA, 0xFFFFF000}, {kCubeA + 4, 0xFF}, {kCubeB, 0xFFFFF000}, {kCubeB + 4, 0xFF},
      {kSpare, 0xFFFFF000}, {kSpare + 4, 0xFF}, {kRingProducer, producer},
  };
  for (const auto &[address, mask] : fields) {
    const uint32_t before = bench.apb_read(address);
    const uint32_t data = address == kRingProducer ? 0xFFFFFFF8u | producer : 0xFFFFFFFFu;
    bench.apb_write(address, data);
    const uint32_t got = bench.apb_read(address);
    checker.check(got == mask, "register 0x%04x reads 0x%08x after writing 0x%08x, expected 0x%08x", address, got,
                  data, mask);
    bench.apb_write(address, before);
  }
  const uint32_t ctrl = bench.apb_read(kCtrl);
  bench.apb_write(kCtrl, 0xFFFFFFFC);
  const uint32_t ctrl_got = bench.apb_read(kCtrl);
  checker.check(ctrl_got == 0, "CTRL reads 0x%08x after writing its reserved bits", ctrl_got);
  bench.apb_write(kCtrl, ctrl);

  // Table entries of an unlocked bank keep only their fields
  const std::pair<uint16_t, uint32_t> entries[] = {
      {range_window_address(1, 0), 0xFFFF},  {doppler_window_address(1, 0), 0xFFFF},
      {rx_cal_address(1, 0), 0xFFFFFFFF},    {va_cal_address(1, 0), 0xFFFFFFFF},
      {antenna_address(1, 0), 0x87FF},
  };
  for (const auto &[address, mask] : entries) {
    bench.apb_write(address, 0xFFFFFFFF);
    const uint32_t got = bench.apb_read(address);
    checker.check(got == mask, "table entry 0x%04x reads 0x%08x after writing all ones, expected 0x%08x", address,
                  got, mask);
    bench.apb_write(address, 0);
  }

  // Byte strobes on registers: only the enabled bytes change, and a write without strobes changes nothing
  struct StrobeWrite {
    uint16_t address;
    uint32_t start;
    uint32_t data;
    uint8_t strobe;
    uint32_t expected;
  };
  const StrobeWrite writes[] = {
      {kExpectedFrame, 0x1234, 0xFFFF, 0x0, 0x1234},
      {kCubeA, 0x12345000, 0xAB00FF00, 0x8, 0xAB345000},
      {kCubeA, 0x12345000, 0xAB00FF00, 0x2, 0x1234F000},
      {kWriteWeights, 0x0406, 0xFFFFFF09, 0x1, 0x0409},
      {kIrqEnable, 0x0000, 0x03FF, 0x2, 0x0300},
      {kSkewShift, 0x0004, 0x1F1F, 0x2, 0x0004},
      {kMemReserved, 0x000E, 0xFFFFFF3F, 0xE, 0x000E},
  };
  for (const StrobeWrite &write : writes) {
    const uint32_t before = bench.apb_read(write.address);
    bench.apb_write(write.address, write.start);
    bench.apb_write(write.address, write.data, false, write.strobe);
    const uint32_t got = bench.apb_read(write.address);
    checker.check(got == write.expected,
                  "register 0x%04x reads 0x%08x after writing 0x%08x with PSTRB 0x%x over 0x%08x, expected 0x%08x",
                  write.address, got, write.data, write.strobe, write.start, write.expected);
    bench.apb_write(write.address, before);
  }
}

void check_frame_done_bits(uint32_t status, uint64_t cycle, hr_unit::Checker &checker) {
  constexpr uint32_t kFrameDone = 1u << 0;
  constexpr uint32_t kWithFrameDone = 0xFu << 3;
  checker.check((status & kWithFrameDone) == 0 || (status & kFrameDone) != 0,
                "cycle %llu: IRQ_STATUS 0x%03x has bits 0x%03x of a frame done without FRAME_DONE",
                static_cast<ull>(cycle), status, status & kWithFrameDone);
}

void check_observe_cleared(Bench &bench, hr_unit::Checker &checker, const char *when) {
  uint32_t nonzero = 0;
  uint16_t first = 0;
  for (uint32_t address = 0x0200; address < 0x0520; address += 4) {
    if (bench.apb_read(static_cast<uint16_t>(address)) == 0) continue;
    if (nonzero++ == 0) first = static_cast<uint16_t>(address);
  }
  checker.check(nonzero == 0, "%s: %u log, pointer or histogram words are not zero, the first at 0x%04x", when,
                nonzero, first);
  checker.progress("%s: logs, pointers and histograms read, %u words not zero", when, nonzero);
}

}  // namespace top_tb
