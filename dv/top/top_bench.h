// Top-level bench around hr_top
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>

#include "Vtb.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "frame_tracker.h"
#include "hr_unit.h"
#include "interface_rules.h"
#include "mmic_driver.h"
#include "timing_driver.h"

namespace top_tb {

class Bench {
 public:
  Bench(hr_unit::Checker &checker, hr_unit::Random &random, VerilatedContext *context);
  ~Bench();

  Vtb &top() { return *top_; }
  uint64_t cycle() const { return cycle_; }

  // Cycles from the release of rst_n until every tready was high
  uint64_t ready_delay() const { return ready_delay_; }

  // Cycles with tready low on a port once every port was first ready
  uint64_t tready_low_cycles(uint32_t port) const { return tready_low_[port]; }

  // Cycle stamp of the block for a beat accepted in the given cycle of the bench
  uint32_t stamp(uint64_t cycle) const { return static_cast<uint32_t>(cycle - release_cycle_ - 2); }

  void tick();
  void reset(uint32_t cycles);

  // Blocking register accesses, where a missing PREADY ends the test
  uint32_t apb_read(uint16_t address, bool expect_error = false);
  void apb_write(uint16_t address, uint32_t data, bool expect_error = false, uint8_t strobe = 0xF);

  // Register read that returns PSLVERR to the caller instead of checking it
  uint32_t apb_read_response(uint16_t address, bool *error);

  // Cycles an access may wait for PREADY before the test ends
  void set_apb_timeout(uint64_t cycles) { apb_timeout_ = cycles; }

  AxiMemory &memory() { return memory_; }
  FrameTracker &tracker() { return tracker_; }
  const WriteRules &write_rules() const { return write_rules_; }
  TimingDriver &timing() { return timing_; }
  MmicDriver &mmic(uint32_t port) { return *mmics_[port]; }

  void on_pulse(std::function<void(const PulseEvent &, uint64_t)> handler) { pulse_handler_ = std::move(handler); }
  void on_cycle(std::function<void(uint64_t)> handler) { cycle_handler_ = std::move(handler); }

 private:

  void sample();
  void check_reset_outputs();
  void apb_wait(const char *kind, uint16_t address);

  hr_unit::Checker &checker_;
  std::unique_ptr<Vtb> top_;
  ApbDriver apb_;
  TimingDriver timing_;
  AxiMemory memory_;
  FrameTracker tracker_;
  WriteRules write_rules_;
  std::array<std::unique_ptr<MmicDriver>, 4> mmics_;
  std::array<StreamPins, 4> pins_;
  std::function<void(const PulseEvent &, uint64_t)> pulse_handler_;
  std::function<void(uint64_t)> cycle_handler_;
  uint64_t apb_timeout_ = 1000;
  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  uint64_t ready_delay_ = 0;
  bool ready_seen_ = false;
  std::array<uint64_t, 4> tready_low_{};
};

}  // namespace top_tb
