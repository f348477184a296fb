// APB4 requester
#pragma once

#include <cstdint>

#include "Vtb.h"
#include "hr_unit.h"

namespace top_tb {

class ApbDriver {
 public:
  explicit ApbDriver(hr_unit::Random &random) : random_(random) {}

  void start(bool write, uint16_t address, uint32_t data, uint8_t strobe);
  bool busy() const { return phase_ != Phase::kIdle; }

  void drive(Vtb &top);
  void sample(const Vtb &top);

  // Result of the last completed access
  uint32_t read_data() const { return read_data_; }
  bool error() const { return error_; }

  void reset() { phase_ = Phase::kIdle; }

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  hr_unit::Random &random_;
  Phase phase_ = Phase::kIdle;
  bool write_ = false;
  uint16_t address_ = 0;
  uint32_t data_ = 0;
  uint8_t strobe_ = 0xF;
  uint32_t read_data_ = 0;
  bool error_ = false;
};

}  // namespace top_tb
