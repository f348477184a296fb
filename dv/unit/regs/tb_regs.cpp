// Register block testbench

#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"
#include "ref_regs.h"

namespace {

constexpr uint64_t kCycleLimit = 60'000'000;
constexpr uint64_t kAccessCycleLimit = 200;
constexpr int kStepWidth = 8;

using ref_regs::kCounters;
using ref_regs::kTables;

ref_regs::Limits build_limits() {
  ref_regs::Limits limits;
#ifdef HR_REDUCED_BUILD
  limits.range_len_max = 256;
  limits.doppler_len_max = 64;
  limits.tx_max = 4;
#endif
  return limits;
}

// Entries of each table window at the build maxima
std::array<uint32_t, kTables> table_entries() {
  const ref_regs::Limits limits = build_limits();
  return {limits.range_len_max, limits.doppler_len_max, 16, 16 * limits.tx_max, 16 * limits.tx_max};
}

// A table owner with its own copy of both banks
struct Target {
  std::map<uint32_t, uint32_t> memory;
  std::deque<std::pair<uint64_t, uint32_t>> responses;
  uint64_t busy_until = 0;
  bool acknowledges_writes = false;
};

// The APB access in progress
struct Access {
  bool active = false;
  bool setup_done = false;
  bool decided = false;
  bool hold_through_reset = false;
  uint32_t address = 0;
  bool write = false;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
  ref_regs::Outcome outcome;
  bool table_taken = false;
  uint32_t table_data = 0;
  uint64_t start_cycle = 0;
};

struct Result {
  bool error = false;
  uint32_t data = 0;
  bool completed = false;
};

class Bench {
 public:
  Bench(hr_unit::Checker &checker, hr_unit::Random &random)
      : checker_(checker), random_(random), model_(build_limits()) {
    targets_[ref_regs::kRangeWindow].acknowledges_writes = true;
    targets_[ref_regs::kRxCal].acknowledges_writes = true;
    top_.clk = 0;
    top_.rst_n = 1;
    clear_inputs();
    top_.eval();
    reset_pulse(4);
  }

  ~Bench() { top_.final(); }

  ref_regs::RegisterModel &model() { return model_; }
  ref_regs::SequencerView &view() { return view_; }
  uint64_t cycle() const { return cycle_; }

  // Background activity knobs
  double irq_rate = 0.0;
  double step_rate = 0.0;
  double view_rate = 0.0;
  double ready_rate = 1.0;
  int response_delay_max = 1;
  int idle_max = 0;
  bool check_outputs = true;

  // Run one APB access to completion
  Result apb(uint32_t address, bool write, uint32_t data, uint32_t strobe = 0xF) {
    const int idle = idle_max > 0 ? static_cast<int>(random_.below(idle_max + 1)) : 0;
    for (int i = 0; i < idle; ++i) tick();
    start_access(address, write, data, strobe);
    Result result;
    while (access_.active) {
      if (cycle_ - access_.start_cycle > kAccessCycleLimit) {
        checker_.check(false, "access to 0x%04x never completed", address);
        access_.active = false;
        top_.psel = 0;
        top_.penable = 0;
        return result;
      }
      tick();
      if (last_ready_) {
        result.completed = true;
        result.error = last_error_;
        result.data = last_data_;
      }
    }
    return result;
  }

  uint32_t read(uint32_t address) {
    const Result result = apb(address, false, 0);
    checker_.check(!result.error, "read of 0x%04x refused", address);
    return result.data;
  }

  void write(uint32_t address, uint32_t data, uint32_t strobe = 0xF, bool expect_error = false) {
    const Result result = apb(address, true, data, strobe);
    checker_.check(result.error == expect_error, "write of 0x%08x to 0x%04x: pslverr %d", data,
                   address, result.error ? 1 : 0);
  }

  // Begin an access without waiting, so that a reset can fall inside it
  void start_access(uint32_t address, bool write, uint32_t data, uint32_t strobe) {
    access_ = Access{};
    access_.active = true;
    access_.address = address;
    access_.write = write;
    access_.data = data;
    access_.strobe = strobe;
    access_.start_cycle = cycle_;
    top_.psel = 1;
    top_.penable = 0;
    top_.pwrite = write ? 1 : 0;
    top_.paddr = address;
    top_.pwdata = data;
    top_.pstrb = write ? strobe : 0;
    top_.pprot = static_cast<uint32_t>(random_.bits(3));
  }

  bool access_active() const { return access_.active; }
  bool access_decided() const { return access_.decided; }

  // Step the clock once, with checks on both sides of the edge
  void tick() {
    drive_background();
    drive_targets();
    top_.clk = 0;
    top_.eval();

    // Decide the access in its first access cycle, as the block does
    uint32_t clear = 0;
    bool abort_expected = false;
    const uint32_t status_before = model_.irq_status();
    const uint32_t enable_before = model_.irq_enable();
    if (access_.active && access_.setup_done && !access_.decided && top_.rst_n) {
      access_.decided = true;
      access_.outcome = model_.access(access_.address, access_.write, access_.data,
                                      access_.strobe, view_, counters_);
      clear = access_.outcome.irq_clear;
      abort_expected = access_.outcome.abort_request;
    }
    check_before_edge();
    observe_tables();

    // Record the response, then end the access
    last_ready_ = top_.pready != 0;
    last_error_ = top_.pslverr != 0;
    last_data_ = top_.prdata;
    if (last_ready_) finish_access();

    top_.clk = 1;
    top_.eval();
    checker_.count_cycle();
    cycle_++;

    // Mirror the edge in the reference
    if (top_.rst_n) {
      prev_status_ = status_before;
      prev_enable_ = enable_before;
      model_.irq_step(irq_set_, clear);
      for (int i = 0; i < kCounters; ++i) {
        const uint64_t sum = uint64_t{counters_[i]} + step_q_[i];
        counters_[i] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
        step_q_[i] = step_[i];
      }
    }
    abort_expected_ = abort_expected;

    // End a completed access, or move one from setup to its access phase
    if (last_ready_) {
      top_.psel = 0;
      top_.penable = 0;
    } else if (access_.active && !access_.setup_done) {
      access_.setup_done = true;
      top_.penable = 1;
    }
    if (check_outputs && top_.rst_n) check_after_edge();
  }

  // Drop reset between edges, hold it and release it
  void reset_pulse(int cycles, bool hold_access = false) {
    top_.rst_n = 0;
    if (!hold_access) {
      access_.active = false;
      top_.psel = 0;
      top_.penable = 0;
    } else {
      access_.decided = false;
      access_.table_taken = false;
    }
    top_.eval();
    model_.reset();
    for (auto &target : targets_) {
      target.responses.clear();
      target.busy_until = 0;
    }
    counters_.fill(0);
    step_q_.fill(0);
    prev_status_ = 0;
    prev_enable_ = 0;
    for (int i = 0; i < cycles; ++i) {
      tick();
      checker_.check(!top_.pready && !top_.irq_frame_done && !top_.irq_error &&
                         top_.table_req_valid == 0,
                     "response, interrupt or table request while in reset");
    }
    top_.clk = 0;
    top_.eval();
    top_.rst_n = 1;
    top_.eval();
  }

  // Fill the cycles of a saturation run without APB traffic
  void run_idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }

  void set_steps(const std::array<uint32_t, kCounters> &steps) {
    fixed_steps_.set = true;
    fixed_steps_.value = steps;
  }
  void clear_fixed_steps() { fixed_steps_.reset(); }

 private:
  struct OptionalSteps {
    bool set = false;
    std::array<uint32_t, kCounters> value{};
    void reset() { set = false; }
  };

  void clear_inputs() {
    top_.psel = 0;
    top_.penable = 0;
    top_.pwrite = 0;
    top_.paddr = 0;
    top_.pwdata = 0;
    top_.pstrb = 0;
    top_.pprot = 0;
    top_.irq_set = 0;
    top_.table_req_ready = 0;
    top_.table_rsp_valid = 0;
    for (int i = 0; i < 8; ++i) top_.counter_step[i] = 0;
    for (int i = 0; i < 5; ++i) top_.table_rsp_data[i] = 0;
    drive_view();
  }

  void drive_view() {
    top_.seq_abort_active = view_.abort_active;
    top_.seq_abort_done = view_.abort_done;
    top_.seq_ring_consumer = view_.consumer;
    top_.seq_frame_number = view_.frame_number;
    top_.seq_buffer_owner = view_.owner[0] | (view_.owner[1] << 2);
    top_.seq_ctx_open = view_.ctx_open;
    top_.seq_locked_banks = view_.locked;
    top_.raw_incomplete = view_.raw_incomplete;
    top_.window_generation = view_.window_generation;
    uint32_t crc = 0, arrival = 0, high_water = 0;
    for (int port = 0; port < 4; ++port) {
      crc |= (view_.crc_pointer[port] & 0xFu) << (4 * port);
      arrival |= (view_.arrival_pointer[port] & 0x1Fu) << (5 * port);
      high_water |= (view_.high_water[port] & 0x7Fu) << (7 * port);
    }
    top_.crc_log_pointer = crc;
    top_.arrival_pointer = arrival;
    top_.skid_high_water = high_water;
  }

  void drive_background() {
    irq_set_ = 0;
    if (irq_rate > 0.0 && random_.chance(irq_rate)) {
      irq_set_ = static_cast<uint32_t>(random_.bits(ref_regs::kIrqBits));
    }
    top_.irq_set = irq_set_;

    for (int i = 0; i < kCounters; ++i) {
      uint32_t step = 0;
      if (fixed_steps_.set) {
        step = fixed_steps_.value[i];
      } else if (step_rate > 0.0 && random_.chance(step_rate)) {
        step = static_cast<uint32_t>(random_.bits(kStepWidth));
      }
      step_[i] = top_.rst_n ? step : 0;
    }
    for (int w = 0; w < 8; ++w) top_.counter_step[w] = 0;
    for (int i = 0; i < kCounters; ++i) {
      const int bit = i * kStepWidth;
      top_.counter_step[bit / 32] |= step_[i] << (bit % 32);
    }

    if (view_rate > 0.0 && random_.chance(view_rate)) {
      switch (random_.below(9)) {
        case 0: view_.abort_active = random_.chance(0.5); break;
        case 1: view_.abort_done = random_.chance(0.5); break;
        case 2: view_.consumer = static_cast<uint32_t>(random_.bits(3)); break;
        case 3: view_.frame_number = static_cast<uint32_t>(random_.bits(16)); break;
        case 4:
          view_.owner[0] = static_cast<uint32_t>(random_.below(3));
          view_.owner[1] = static_cast<uint32_t>(random_.below(3));
          break;
        case 5: view_.ctx_open = static_cast<uint32_t>(random_.bits(2)); break;
        case 6: view_.window_generation = static_cast<uint32_t>(random_.bits(16)); break;
        case 7:
          for (int port = 0; port < 4; ++port) {
            view_.crc_pointer[port] = static_cast<uint32_t>(random_.bits(4));
            view_.arrival_pointer[port] = static_cast<uint32_t>(random_.bits(5));
            view_.high_water[port] = static_cast<uint32_t>(random_.below(65));
          }
          break;
        default:
          view_.locked = static_cast<uint32_t>(random_.bits(10));
          view_.raw_incomplete = static_cast<uint32_t>(random_.bits(16));
          break;
      }
    }
    drive_view();
  }

  // Offer ready and due responses from every table owner
  void drive_targets() {
    uint32_t ready = 0;
    uint32_t valid = 0;
    for (int t = 0; t < kTables; ++t) {
      Target &target = targets_[t];
      bool respond = false;
      if (!target.responses.empty() && target.responses.front().first <= cycle_) {
        respond = true;
        valid |= 1u << t;
        top_.table_rsp_data[t] = target.responses.front().second;
        target.responses.pop_front();
      } else {
        top_.table_rsp_data[t] = static_cast<uint32_t>(random_.bits(32));
      }
      // A write-acknowledging owner takes nothing new until its acknowledge has gone out
      const bool free = cycle_ >= target.busy_until || respond;
      if (top_.rst_n && free && random_.chance(ready_rate)) ready |= 1u << t;
    }
    top_.table_req_ready = ready;
    top_.table_rsp_valid = valid;
  }

  uint32_t table_word(int table, int bank, uint32_t index) {
    const uint32_t key = (static_cast<uint32_t>(bank) << 16) | index;
    auto &memory = targets_[table].memory;
    auto found = memory.find(key);
    if (found == memory.end()) {
      return 0x9E37'79B9u * (key + 1) ^ static_cast<uint32_t>(table);
    }
    return found->second;
  }

  void observe_tables() {
    const uint32_t valid = top_.table_req_valid;
    const bool expected = access_.active && access_.decided && access_.outcome.table &&
                          !access_.outcome.error && !access_.table_taken && top_.rst_n;
    if (!expected) {
      checker_.check(valid == 0, "table request 0x%x without a table access", valid);
      return;
    }
    if (valid == 0) return;
    const ref_regs::TableTarget &target = access_.outcome.target;
    checker_.check(valid == (1u << target.table), "table request to owners 0x%x, expected table %d",
                   valid, target.table);
    if (!(top_.table_req_ready & valid)) return;
    access_.table_taken = true;
    checker_.check(top_.table_req_table == static_cast<uint32_t>(target.table) &&
                       top_.table_req_bank == static_cast<uint32_t>(target.bank) &&
                       top_.table_req_index == target.index &&
                       top_.table_req_write == (access_.write ? 1u : 0u),
                   "table request %u bank %u index %u write %u, expected %d %d %u %d",
                   top_.table_req_table, top_.table_req_bank, top_.table_req_index,
                   top_.table_req_write, target.table, target.bank, target.index,
                   access_.write ? 1 : 0);
    Target &owner = targets_[target.table];
    const uint64_t delay = 1 + random_.below(static_cast<uint64_t>(response_delay_max));
    if (access_.write) {
      checker_.check(top_.table_req_data == access_.data, "table write data 0x%08x, expected 0x%08x",
                     top_.table_req_data, access_.data);
      owner.memory[(static_cast<uint32_t>(target.bank) << 16) | target.index] = access_.data;
      if (owner.acknowledges_writes) {
        owner.responses.push_back({cycle_ + delay, 0});
        owner.busy_until = cycle_ + delay;
      }
    } else {
      access_.table_data = table_word(target.table, target.bank, target.index);
      owner.responses.push_back({cycle_ + delay, access_.table_data});
    }
  }

  void finish_access() {
    checker_.check(access_.active && access_.decided, "pready without an access");
    if (!access_.active) return;
    const ref_regs::Outcome &out = access_.outcome;
    checker_.check(top_.pslverr == (out.error ? 1u : 0u), "%s 0x%04x: pslverr %u, expected %d",
                   access_.write ? "write" : "read", access_.address, top_.pslverr,
                   out.error ? 1 : 0);
    if (!access_.write && !out.error) {
      const uint32_t expected = out.table ? access_.table_data : out.read_data;
      checker_.check(top_.prdata == expected, "read 0x%04x: 0x%08x, expected 0x%08x",
                     access_.address, top_.prdata, expected);
    }
    if (out.table && !out.error) {
      checker_.check(access_.table_taken, "access 0x%04x completed before its table request",
                     access_.address);
    }
    access_.active = false;
  }

  void check_before_edge() {
    if (!top_.rst_n) return;
    const bool frame_done = (prev_status_ & prev_enable_ & 1) != 0;
    const bool error = (prev_status_ & prev_enable_ & ~1u) != 0;
    checker_.check(top_.irq_frame_done == (frame_done ? 1u : 0u) &&
                       top_.irq_error == (error ? 1u : 0u),
                   "interrupt lines %u %u, expected %d %d", top_.irq_frame_done, top_.irq_error,
                   frame_done ? 1 : 0, error ? 1 : 0);
  }

  void check_after_edge() {
    checker_.check(top_.abort_request == (abort_expected_ ? 1u : 0u), "abort request %u, expected %d",
                   top_.abort_request, abort_expected_ ? 1 : 0);
    const uint64_t a_base = (uint64_t{top_.cube_a_base}) << 12;
    const uint64_t b_base = (uint64_t{top_.cube_b_base}) << 12;
    const uint64_t spare = (uint64_t{top_.spare_base}) << 12;
    bool same = top_.ctrl_enable == (model_.enable() ? 1u : 0u) &&
                top_.expected_frame == model_.expected_frame() &&
                top_.status_mask == model_.status_mask() && a_base == model_.cube_a_base() &&
                b_base == model_.cube_b_base() && spare == model_.spare_base() &&
                top_.mem_write_weights == model_.write_weights() &&
                top_.mem_read_weights == model_.read_weights() &&
                top_.mem_ingest_slots == model_.ingest_slots() &&
                top_.skew_shift == model_.skew_shift() &&
                top_.ring_producer == model_.producer();
    checker_.check(same, "register outputs differ from the register reference");
    bool words_same = true;
    for (int e = 0; e < ref_regs::kEntries; ++e) {
      for (int w = 0; w < ref_regs::kDescWords; ++w) {
        words_same = words_same && top_.desc_words[e * 16 + w] == model_.desc(e, w);
      }
    }
    checker_.check(words_same, "descriptor outputs differ from the register reference");
  }

  hr_unit::Checker &checker_;
  hr_unit::Random &random_;
  Vtb top_;
  ref_regs::RegisterModel model_;
  ref_regs::SequencerView view_;
  std::array<Target, kTables> targets_;
  Access access_;
  std::array<uint32_t, kCounters> counters_{};
  std::array<uint32_t, kCounters> step_{};
  std::array<uint32_t, kCounters> step_q_{};
  OptionalSteps fixed_steps_;
  uint32_t irq_set_ = 0;
  uint32_t prev_status_ = 0;
  uint32_t prev_enable_ = 0;
  bool abort_expected_ = false;
  bool last_ready_ = false;
  bool last_error_ = false;
  uint32_t last_data_ = 0;
  uint64_t cycle_ = 0;
};

// Addresses that no register or table window uses
const uint32_t kUnmapped[] = {0x0054, 0x00FC, 0x0174, 0x01FC, 0x0524, 0x052C, 0x0540, 0x05FC,
                              0x0600, 0x0700, 0x0900, 0x0FFC,
                              0x1000, 0x3FFC, 0x6880, 0x68FC, 0x7300, 0x73FC, 0x7B00, 0x7FFC,
                              0x8000, 0xFFFC};

// Read-only addresses
const uint32_t kReadOnly[] = {0x0000, 0x0004, 0x000C, 0x0048, 0x004C, 0x0050, 0x0100, 0x0124,
                              0x0158, 0x0170, 0x0200, 0x02C4, 0x033C, 0x0400, 0x04FC, 0x0500,
                              0x050C, 0x0510, 0x051C, 0x0530, 0x053C};

// Read-write registers with their defined bits
const std::pair<uint32_t, uint32_t> kReadWrite[] = {
    {0x0008, 0x1},    {0x0014, 0x3FF},       {0x0018, 0xFFFF}, {0x001C, 0xFF},
    {0x0020, 0xFFFFF000}, {0x0024, 0xFF},    {0x0028, 0xFFFFF000}, {0x002C, 0xFF},
    {0x0030, 0xFFFFF000}, {0x0034, 0xFF},    {0x0038, 0xFFFF}, {0x003C, 0xFFFF},
    {0x0040, 0x3F},   {0x0520, 0x1F}};

// Random address from the mapped map, with a share of bad ones
uint32_t random_address(hr_unit::Random &random, const ref_regs::RegisterModel &model) {
  static const std::vector<uint32_t> registers = model.register_addresses();
  switch (random.below(10)) {
    case 0: return kUnmapped[random.below(sizeof(kUnmapped) / sizeof(kUnmapped[0]))];
    case 1: return registers[random.below(registers.size())] | (1 + random.below(3));
    case 2: case 3: {
      const uint32_t bases[] = {0x4000, 0x5000, 0x6000, 0x6400, 0x6800, 0x6840,
                                0x7000, 0x7400, 0x7800, 0x7C00};
      const int window = static_cast<int>(random.below(10));
      const uint32_t span = table_entries()[window / 2];
      return bases[window] + 4 * static_cast<uint32_t>(random.below(span + 2));
    }
    default: {
      uint32_t address = registers[random.below(registers.size())];
      // Leave ABORT and the producer to the directed steps and the random view
      if (address == 0x0008 || address == 0x0044) address = 0x0018;
      return address;
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
#ifdef HR_REDUCED_BUILD
  hr_unit::Checker checker("regs_reduced", kCycleLimit);
#else
  hr_unit::Checker checker("regs", kCycleLimit);
#endif
  hr_unit::Random random(0x5245'4753);
  Bench bench(checker, random);

  // Issue an access through the end of a reset, so it completes in the first cycle after it
  checker.progress("access held through reset");
  bench.start_access(0x0000, false, 0, 0);
  bench.tick();
  bench.reset_pulse(3, true);
  while (bench.access_active()) bench.tick();
  bench.start_access(0x0018, true, 0x1234, 0xF);
  bench.reset_pulse(2, true);
  while (bench.access_active()) bench.tick();
  checker.check(bench.read(0x0018) == 0x1234, "write held through reset was lost");
  bench.reset_pulse(3);

  // Start an access in the first cycle after reset
  bench.start_access(0x001C, false, 0, 0);
  while (bench.access_active()) bench.tick();

  // Read every register at its reset value
  checker.progress("reset values");
  for (uint32_t address : bench.model().register_addresses()) bench.read(address);

  // Walk the access types
  checker.progress("access types and byte strobes");
  for (const auto &reg : kReadWrite) {
    bench.write(reg.first, 0xFFFFFFFF);
    checker.check(bench.read(reg.first) == reg.second, "0x%04x all ones read back wrong",
                  reg.first);
    bench.write(reg.first, 0);
    checker.check(bench.read(reg.first) == 0, "0x%04x zero read back wrong", reg.first);
    for (uint32_t lane = 0; lane < 4; ++lane) {
      bench.write(reg.first, 0xA5C3'3CA5u, 1u << lane);
      bench.read(reg.first);
    }
    bench.write(reg.first, 0x5A5A'5A5A, 0);
    bench.read(reg.first);
  }
  for (uint32_t address : kReadOnly) {
    const uint32_t before = bench.read(address);
    bench.write(address, ~before, 0xF, true);
    checker.check(bench.read(address) == before, "read-only 0x%04x changed", address);
  }
  for (int e = 0; e < 4; ++e) {
    for (int w = 0; w < 16; ++w) {
      const uint32_t address = 0x0800 + 0x40 * e + 4 * w;
      bench.write(address, 0xFFFFFFFF);
      checker.check(bench.read(address) == ref_regs::RegisterModel::desc_mask(w),
                    "descriptor word %d of entry %d keeps undefined bits", w, e);
      bench.write(address, 0x1357'9BDF, 0x5);
      bench.read(address);
    }
  }

  // Read every log, histogram, pointer and high-water word with distinct sources
  checker.progress("log and histogram windows");
  for (uint32_t generation : {0x3Cu, 0xC3u}) {
    bench.view().window_generation = generation;
    for (int port = 0; port < 4; ++port) {
      bench.view().crc_pointer[port] = (generation + 3 * port) & 0xF;
      bench.view().arrival_pointer[port] = (generation + 7 * port) & 0x1F;
      bench.view().high_water[port] = (generation + 11 * port) % 65;
    }
    for (uint32_t address = 0x0200; address < 0x0540; address += 4) {
      if (address >= 0x0520 && address < 0x0530) continue;
      const uint32_t value = bench.read(address);
      if (address < 0x0500) {
        checker.check(value == ref_regs::window_word(generation, address >> 8, (address >> 6) & 3,
                                                     (address >> 2) & 0xF),
                      "window word 0x%04x reads 0x%08x", address, value);
      }
    }
  }

  // Set, read and clear the interrupt bits
  checker.progress("interrupt status and lines");
  bench.write(0x0014, 0x3FF);
  bench.irq_rate = 0.2;
  for (int i = 0; i < 40; ++i) bench.tick();
  bench.irq_rate = 0.0;
  for (int round = 0; round < 12; ++round) {
    bench.read(0x0010);
    bench.write(0x0010, static_cast<uint32_t>(random.bits(10)),
                static_cast<uint32_t>(random.bits(4)));
    bench.write(0x0014, static_cast<uint32_t>(random.bits(10)));
    bench.irq_rate = 0.1;
    bench.tick();
    bench.tick();
    bench.irq_rate = 0.0;
  }
  bench.irq_rate = 0.5;
  for (int round = 0; round < 200; ++round) {
    bench.write(0x0010, static_cast<uint32_t>(random.bits(10)));
  }
  bench.irq_rate = 0.0;
  bench.write(0x0010, 0x3FF);
  checker.check(bench.read(0x0010) == 0, "interrupt status not cleared");

  // Refuse the bad accesses
  checker.progress("pslverr cases");
  const uint32_t expected_frame = bench.read(0x0018);
  for (uint32_t address : kUnmapped) {
    bench.apb(address, false, 0);
    bench.apb(address, true, 0xFFFFFFFF);
  }
  for (uint32_t offset = 1; offset < 4; ++offset) {
    bench.apb(0x0018 + offset, true, 0xFFFF, 0xF);
    bench.apb(0x0018 + offset, false, 0);
    bench.apb(0x4000 + offset, true, 1, 0xF);
    bench.apb(0x0840 + offset, true, 1, 0xF);
  }
  checker.check(bench.read(0x0018) == expected_frame, "unaligned write changed EXPECTED_FRAME");
  for (uint32_t consumer = 0; consumer < 8; ++consumer) {
    bench.view().consumer = consumer;
    bench.write(0x0044, consumer);
    for (uint32_t count = 0; count < 8; ++count) {
      bench.write(0x0044, (consumer + count) & 7, 0xF, count > 4);
      bench.write(0x0044, consumer);
    }
    bench.write(0x0044, (consumer + 6) & 7, 0xE);
  }
  for (uint32_t strobe = 0; strobe < 15; ++strobe) {
    bench.write(0x6804, 0x1111'2222, strobe, true);
    bench.write(0x7C10, 0x3333'4444, strobe, true);
  }
  for (int table = 0; table < 5; ++table) {
    const uint32_t bases[5][2] = {
        {0x4000, 0x5000}, {0x6000, 0x6400}, {0x6800, 0x6840}, {0x7000, 0x7400}, {0x7800, 0x7C00}};
    for (int bank = 0; bank < 2; ++bank) {
      bench.view().locked = 1u << (2 * table + bank);
      bench.write(bases[table][bank] + 8, 0xCAFE'0000u + table, 0xF, true);
      bench.write(bases[table][bank ^ 1] + 8, 0xBEEF'0000u + table);
      bench.apb(bases[table][bank] + 8, false, 0);
    }
  }
  bench.view().locked = 0;

  // Reach every table at its edges, then read back
  checker.progress("table windows");
  bench.ready_rate = 0.5;
  bench.response_delay_max = 6;
  {
    const uint32_t bases[5][2] = {
        {0x4000, 0x5000}, {0x6000, 0x6400}, {0x6800, 0x6840}, {0x7000, 0x7400}, {0x7800, 0x7C00}};
    const std::array<uint32_t, kTables> entries = table_entries();
    for (int table = 0; table < 5; ++table) {
      for (int bank = 0; bank < 2; ++bank) {
        const uint32_t indices[] = {0, 1, entries[table] / 2, entries[table] - 1};
        for (uint32_t index : indices) {
          const uint32_t address = bases[table][bank] + 4 * index;
          const uint32_t value = static_cast<uint32_t>(random.bits(32));
          bench.write(address, value);
          checker.check(bench.read(address) == value, "table %d bank %d entry %u read back wrong",
                        table, bank, index);
        }
        bench.apb(bases[table][bank] + 4 * entries[table], false, 0);
      }
    }
  }

  // Mix everything with background events
  checker.progress("random traffic");
  bench.irq_rate = 0.05;
  bench.step_rate = 0.3;
  bench.view_rate = 0.05;
  bench.idle_max = 3;
  for (int i = 0; i < 30000; ++i) {
    const uint32_t address = random_address(random, bench.model());
    const bool write = random.chance(0.5);
    uint32_t strobe = 0xF;
    if (write && random.chance(0.3)) strobe = static_cast<uint32_t>(random.bits(4));
    bench.apb(address, write, static_cast<uint32_t>(random.bits(32)), strobe);
    if (random.chance(0.01)) {
      bench.apb(0x0044, true, static_cast<uint32_t>(random.bits(3)));
    }
    if (i % 10000 == 9999) checker.progress("%d accesses", i + 1);
  }

  // Reset in the middle of accesses of every kind
  checker.progress("reset in mid-access");
  for (int round = 0; round < 60; ++round) {
    const uint32_t address = random_address(random, bench.model());
    bench.start_access(address & ~3u, random.chance(0.5), static_cast<uint32_t>(random.bits(32)),
                       0xF);
    const int wait = static_cast<int>(random.below(6));
    for (int i = 0; i < wait && bench.access_active(); ++i) bench.tick();
    const bool hold = random.chance(0.5) && bench.access_active();
    bench.reset_pulse(1 + static_cast<int>(random.below(3)), hold);
    while (bench.access_active()) bench.tick();
    bench.apb(0x0018, false, 0);
  }

  // Run every counter into saturation, once, because the table sizes do not touch the counters
#ifdef HR_REDUCED_BUILD
  checker.progress("counter saturation runs in the full-build variant only");
#else
  checker.progress("counter saturation");
  bench.irq_rate = 0.0;
  bench.view_rate = 0.0;
  bench.step_rate = 0.0;
  bench.idle_max = 0;
  bench.check_outputs = false;
  {
    std::array<uint32_t, kCounters> steps{};
    steps.fill(255);
    bench.set_steps(steps);
    const uint64_t needed = 0xFFFFFFFFull / 255 + 8;
    for (uint64_t done = 0; done < needed; done += 4'000'000) {
      bench.run_idle(std::min<uint64_t>(4'000'000, needed - done));
      bench.read(0x0100 + 4 * static_cast<uint32_t>(random.below(kCounters)));
    }
    for (int i = 0; i < kCounters; ++i) {
      checker.check(bench.read(0x0100 + 4 * i) == 0xFFFFFFFFu, "counter %d not saturated", i);
    }
    bench.clear_fixed_steps();
  }
  bench.check_outputs = true;
  bench.run_idle(4);
  for (int i = 0; i < kCounters; ++i) bench.read(0x0100 + 4 * i);
#endif

  std::fflush(stdout);
  return checker.finish();
}
