// Register map reference

#include "ref_regs.h"

namespace ref_regs {

namespace {

// Control and status addresses
constexpr uint32_t kId = 0x0000, kVersion = 0x0004, kCtrl = 0x0008, kStatus = 0x000C;
constexpr uint32_t kIrqStatus = 0x0010, kIrqEnable = 0x0014, kExpectedFrame = 0x0018;
constexpr uint32_t kStatusMask = 0x001C, kCubeALow = 0x0020, kCubeAHigh = 0x0024;
constexpr uint32_t kCubeBLow = 0x0028, kCubeBHigh = 0x002C, kSpareLow = 0x0030;
constexpr uint32_t kSpareHigh = 0x0034, kWriteWeights = 0x0038, kReadWeights = 0x003C;
constexpr uint32_t kReserved = 0x0040, kProducer = 0x0044, kConsumer = 0x0048;
constexpr uint32_t kFrameNumber = 0x004C, kRawStatus = 0x0050, kSkewShift = 0x0520;
constexpr uint32_t kCounterBase = 0x0100, kDescBase = 0x0800;
constexpr uint32_t kWindowBase = 0x0200, kWindowEnd = 0x0500;
constexpr uint32_t kCrcPointer = 0x0500, kArrivalPointer = 0x0510, kHighWater = 0x0530;

constexpr uint32_t kIdValue = 0x48525350u;
constexpr uint32_t kVersionValue = 0x00010000u;
constexpr uint32_t kIrqMask = (1u << kIrqBits) - 1;

// Byte strobes as a bit mask
uint32_t strobe_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strobe & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

// Write a read-write register under the strobes, keeping only its defined bits
void write_field(uint32_t &value, uint32_t data, uint32_t strobe, uint32_t defined) {
  const uint32_t mask = strobe_mask(strobe) & defined;
  value = (value & ~mask) | (data & mask);
}

// One field of the descriptor table: word, lowest bit, width
struct Field {
  int word;
  int low;
  int width;
};

constexpr Field kFields[] = {
    {0, 0, 4},    {0, 4, 4},    {0, 8, 4},    {0, 12, 10},  {0, 22, 1},   {0, 23, 5},
    {1, 0, 32},   {2, 0, 16},   {2, 16, 16},  {3, 0, 10},   {3, 10, 4},   {3, 14, 8},
    {3, 22, 4},   {3, 26, 5},   {4, 5, 27},   {5, 0, 8},    {5, 8, 13},   {6, 12, 20},
    {7, 0, 8},    {7, 8, 10},   {7, 18, 5},   {8, 0, 20},   {9, 0, 24},   {10, 0, 8},
    {10, 8, 4},   {10, 12, 1},  {10, 16, 16}, {11, 0, 16},  {12, 0, 5},   {12, 5, 5},
    {12, 10, 6},  {12, 16, 3},  {12, 19, 3},  {13, 0, 16},  {13, 16, 16}, {14, 0, 4},
    {14, 4, 7},   {14, 11, 4},  {14, 15, 4},  {14, 19, 4},  {14, 23, 8},  {15, 0, 32},
};

}  // namespace

uint32_t RegisterModel::desc_mask(int word) {
  uint32_t mask = 0;
  for (const Field &field : kFields) {
    if (field.word != word) continue;
    const uint64_t bits = ((uint64_t{1} << field.width) - 1) << field.low;
    mask |= static_cast<uint32_t>(bits);
  }
  return mask;
}

void RegisterModel::reset() {
  ctrl_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  expected_frame_ = 0;
  status_mask_ = 0xFF;
  cube_a_low_ = cube_a_high_ = 0;
  cube_b_low_ = cube_b_high_ = 0;
  spare_low_ = spare_high_ = 0;
  write_weights_ = 0x0406;
  read_weights_ = 0x0101;
  ingest_slots_ = 14;
  producer_ = 0;
  skew_shift_ = 4;
  for (auto &entry : desc_) {
    for (uint32_t &word : entry) word = 0;
  }
}

TableTarget RegisterModel::decode_table(uint32_t address) const {
  struct Window {
    int table;
    uint32_t bank_base[2];
    uint32_t entries;
  };
  const Window windows[kTables] = {
      {kRangeWindow, {0x4000, 0x5000}, limits_.range_len_max},
      {kDopplerWindow, {0x6000, 0x6400}, limits_.doppler_len_max},
      {kRxCal, {0x6800, 0x6840}, 16},
      {kVaCal, {0x7000, 0x7400}, 16 * limits_.tx_max},
      {kAntenna, {0x7800, 0x7C00}, 16 * limits_.tx_max},
  };
  TableTarget target;
  const uint32_t word_address = address & ~3u;
  for (const Window &window : windows) {
    for (int bank = 0; bank < 2; ++bank) {
      const uint32_t base = window.bank_base[bank];
      if (word_address >= base && word_address < base + 4 * window.entries) {
        target.hit = true;
        target.table = window.table;
        target.bank = bank;
        target.index = (word_address - base) / 4;
      }
    }
  }
  return target;
}

bool RegisterModel::mapped(uint32_t address) const {
  const uint32_t word_address = address & ~3u;
  if (word_address <= kRawStatus || word_address == kSkewShift) return true;
  if (word_address >= kWindowBase && word_address < kWindowEnd) return true;
  if ((word_address & ~0xFu) == kCrcPointer || (word_address & ~0xFu) == kArrivalPointer ||
      (word_address & ~0xFu) == kHighWater) {
    return true;
  }
  if (word_address >= kCounterBase && word_address < kCounterBase + 4 * kCounters) return true;
  if (word_address >= kDescBase && word_address < kDescBase + 4 * kEntries * kDescWords) return true;
  return decode_table(address).hit;
}

std::vector<uint32_t> RegisterModel::register_addresses() const {
  std::vector<uint32_t> addresses;
  for (uint32_t address = 0; address <= kRawStatus; address += 4) addresses.push_back(address);
  for (int i = 0; i < kCounters; ++i) addresses.push_back(kCounterBase + 4 * i);
  addresses.push_back(kSkewShift);
  for (uint32_t address = kWindowBase; address < kWindowEnd; address += 4) addresses.push_back(address);
  for (uint32_t port = 0; port < 4; ++port) {
    addresses.push_back(kCrcPointer + 4 * port);
    addresses.push_back(kArrivalPointer + 4 * port);
    addresses.push_back(kHighWater + 4 * port);
  }
  for (int i = 0; i < kEntries * kDescWords; ++i) addresses.push_back(kDescBase + 4 * i);
  return addresses;
}

uint32_t RegisterModel::status_word(const SequencerView &view) const {
  uint32_t word = view.abort_done ? 1 : 0;
  if (view.owner[0] == 1 || view.owner[1] == 1) word |= 1u << 1;
  if (view.owner[0] == 2 || view.owner[1] == 2) word |= 1u << 2;
  word |= (view.owner[0] & 3) << 4;
  word |= (view.owner[1] & 3) << 6;
  word |= ((producer_ - view.consumer) & 7) << 8;
  word |= (view.ctx_open & 3) << 12;
  return word;
}

Outcome RegisterModel::access(uint32_t address, bool write, uint32_t data, uint32_t strobe,
                              const SequencerView &view,
                              const std::array<uint32_t, kCounters> &counters) {
  Outcome out;
  if ((address & 3) != 0 || !mapped(address)) {
    out.error = true;
    return out;
  }

  // Tables: whole-word writes to unlocked banks only
  const TableTarget target = decode_table(address);
  if (target.hit) {
    if (write && (strobe != 0xF || (view.locked >> (2 * target.table + target.bank)) & 1)) {
      out.error = true;
      return out;
    }
    out.table = true;
    out.target = target;
    return out;
  }

  // Logs, histograms, their pointers and the high-water marks, all read-only
  if (address >= kWindowBase && address < kWindowEnd + 0x40 && address != kSkewShift) {
    if (write) {
      out.error = true;
      return out;
    }
    const uint32_t port = (address >> 2) & 3;
    if (address < kWindowEnd) {
      out.read_data = window_word(view.window_generation, address >> 8, (address >> 6) & 3,
                                  (address >> 2) & 0xF);
    } else if ((address & ~0xFu) == kCrcPointer) {
      out.read_data = view.crc_pointer[port] & 0xF;
    } else if ((address & ~0xFu) == kArrivalPointer) {
      out.read_data = view.arrival_pointer[port] & 0x1F;
    } else {
      out.read_data = view.high_water[port] & 0x7F;
    }
    return out;
  }

  // Counters and descriptors
  if (address >= kCounterBase && address < kCounterBase + 4 * kCounters) {
    if (write) {
      out.error = true;
    } else {
      out.read_data = counters[(address - kCounterBase) / 4];
    }
    return out;
  }
  if (address >= kDescBase) {
    const uint32_t offset = (address - kDescBase) / 4;
    uint32_t &word = desc_[offset / kDescWords][offset % kDescWords];
    if (write) {
      write_field(word, data, strobe, desc_mask(static_cast<int>(offset % kDescWords)));
    } else {
      out.read_data = word;
    }
    return out;
  }

  // Control and status
  uint32_t *value = nullptr;
  uint32_t defined = 0;
  bool read_only = false;
  uint32_t read_value = 0;
  switch (address) {
    case kId: read_only = true; read_value = kIdValue; break;
    case kVersion: read_only = true; read_value = kVersionValue; break;
    case kCtrl:
      value = &ctrl_;
      defined = 1;
      read_value = (ctrl_ & 1) | (view.abort_active ? 2u : 0u);
      break;
    case kStatus: read_only = true; read_value = status_word(view); break;
    case kIrqStatus: read_value = irq_status_; break;
    case kIrqEnable: value = &irq_enable_; defined = kIrqMask; break;
    case kExpectedFrame: value = &expected_frame_; defined = 0xFFFF; break;
    case kStatusMask: value = &status_mask_; defined = 0xFF; break;
    case kCubeALow: value = &cube_a_low_; defined = 0xFFFFF000u; break;
    case kCubeAHigh: value = &cube_a_high_; defined = 0xFF; break;
    case kCubeBLow: value = &cube_b_low_; defined = 0xFFFFF000u; break;
    case kCubeBHigh: value = &cube_b_high_; defined = 0xFF; break;
    case kSpareLow: value = &spare_low_; defined = 0xFFFFF000u; break;
    case kSpareHigh: value = &spare_high_; defined = 0xFF; break;
    case kWriteWeights: value = &write_weights_; defined = 0xFFFF; break;
    case kReadWeights: value = &read_weights_; defined = 0xFFFF; break;
    case kReserved: value = &ingest_slots_; defined = 0x3F; break;
    case kProducer: value = &producer_; defined = 7; break;
    case kConsumer: read_only = true; read_value = view.consumer & 7; break;
    case kFrameNumber: read_only = true; read_value = view.frame_number & 0xFFFF; break;
    case kRawStatus: read_only = true; read_value = view.raw_incomplete & 0xFFFF; break;
    case kSkewShift: value = &skew_shift_; defined = 0x1F; break;
    default: out.error = true; return out;
  }
  if (value != nullptr && address != kCtrl) read_value = *value;

  if (!write) {
    out.read_data = read_value;
    return out;
  }
  if (read_only) {
    out.error = true;
    return out;
  }
  if (address == kIrqStatus) {
    out.irq_clear = data & strobe_mask(strobe) & kIrqMask;
    return out;
  }
  if (address == kProducer) {
    uint32_t next = producer_;
    write_field(next, data, strobe, defined);
    if (((next - view.consumer) & 7) > 4) {
      out.error = true;
      return out;
    }
    producer_ = next;
    return out;
  }
  if (address == kCtrl) {
    out.abort_request = (strobe & 1) && (data & 2);
  }
  write_field(*value, data, strobe, defined);
  return out;
}

}  // namespace ref_regs
