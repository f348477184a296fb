// Register map reference
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace ref_regs {

constexpr int kCounters = 29;
constexpr int kIrqBits = 10;
constexpr int kTables = 5;
constexpr int kEntries = 4;
constexpr int kDescWords = 16;

// Table numbers as carried in a table request
enum Table { kRangeWindow = 0, kDopplerWindow = 1, kRxCal = 2, kVaCal = 3, kAntenna = 4 };

// Build maxima that size the table windows
struct Limits {
  uint32_t range_len_max = 1024;
  uint32_t doppler_len_max = 256;
  uint32_t tx_max = 12;
};

// State that the frame sequencer shows to the registers
struct SequencerView {
  bool abort_active = false;
  bool abort_done = true;
  uint32_t consumer = 0;
  uint32_t frame_number = 0;
  uint32_t owner[2] = {0, 0};
  uint32_t ctx_open = 0;
  uint32_t locked = 0;  // bit 2 * table + bank
  uint32_t raw_incomplete = 0;
  // Log, histogram and high-water sources of each port
  uint32_t window_generation = 0;
  uint32_t crc_pointer[4] = {0, 0, 0, 0};
  uint32_t arrival_pointer[4] = {0, 0, 0, 0};
  uint32_t high_water[4] = {0, 0, 0, 0};
};

// Word that the testbench's log and histogram sources hold at one index
inline uint32_t window_word(uint32_t generation, uint32_t window, uint32_t port, uint32_t index) {
  return (generation & 0xFFu) << 24 | (window & 0xFu) << 20 | (port & 0xFu) << 16 |
         (index & 0xFu) << 12 | 0xA5Cu;
}

struct TableTarget {
  bool hit = false;
  int table = 0;
  int bank = 0;
  uint32_t index = 0;
};

// What one APB access must do
struct Outcome {
  bool error = false;
  uint32_t read_data = 0;     // for register reads
  bool table = false;         // forwarded to a table owner
  TableTarget target;
  bool abort_request = false;
  uint32_t irq_clear = 0;     // W1C bits written
};

// Follows the Registers, Descriptors and Tables sections of the interface specification.
class RegisterModel {
 public:
  explicit RegisterModel(const Limits &limits) : limits_(limits) { reset(); }

  void reset();

  // Decode and apply one access; register writes take effect at once
  Outcome access(uint32_t address, bool write, uint32_t data, uint32_t strobe,
                 const SequencerView &view, const std::array<uint32_t, kCounters> &counters);

  // Interrupt status step: events set, W1C clears, a set wins
  void irq_step(uint32_t set, uint32_t clear) { irq_status_ = (irq_status_ & ~clear) | set; }

  TableTarget decode_table(uint32_t address) const;
  bool mapped(uint32_t address) const;

  // Every word address that the map defines, for sweeps
  std::vector<uint32_t> register_addresses() const;

  // Register values as the outputs must show them
  bool enable() const { return ctrl_ & 1; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t irq_enable() const { return irq_enable_; }
  uint32_t expected_frame() const { return expected_frame_; }
  uint32_t status_mask() const { return status_mask_; }
  uint64_t cube_a_base() const { return base_of(cube_a_low_, cube_a_high_); }
  uint64_t cube_b_base() const { return base_of(cube_b_low_, cube_b_high_); }
  uint64_t spare_base() const { return base_of(spare_low_, spare_high_); }
  uint32_t write_weights() const { return write_weights_; }
  uint32_t read_weights() const { return read_weights_; }
  uint32_t ingest_slots() const { return ingest_slots_; }
  uint32_t skew_shift() const { return skew_shift_; }
  uint32_t producer() const { return producer_; }
  uint32_t desc(int entry, int word) const { return desc_[entry][word]; }

  // Defined bits of a descriptor word, from the descriptor field table
  static uint32_t desc_mask(int word);

 private:
  static uint64_t base_of(uint32_t low, uint32_t high) {
    return (uint64_t{high & 0xFF} << 32) | (low & 0xFFFFF000u);
  }
  uint32_t status_word(const SequencerView &view) const;

  Limits limits_;
  uint32_t ctrl_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t expected_frame_ = 0;
  uint32_t status_mask_ = 0;
  uint32_t cube_a_low_ = 0, cube_a_high_ = 0;
  uint32_t cube_b_low_ = 0, cube_b_high_ = 0;
  uint32_t spare_low_ = 0, spare_high_ = 0;
  uint32_t write_weights_ = 0;
  uint32_t read_weights_ = 0;
  uint32_t ingest_slots_ = 0;
  uint32_t producer_ = 0;
  uint32_t skew_shift_ = 0;
  uint32_t desc_[kEntries][kDescWords] = {};
};

}  // namespace ref_regs
