// APB4 requester
#include "apb_driver.h"

namespace top_tb {

void ApbDriver::start(bool write, uint16_t address, uint32_t data, uint8_t strobe) {
  write_ = write;
  address_ = address;
  data_ = data;
  strobe_ = strobe;
  phase_ = Phase::kSetup;
}

void ApbDriver::drive(Vtb &top) {
  if (phase_ == Phase::kIdle) {
    top.psel = 0;
    top.penable = 0;

    // Leave the other signals random while idle
    top.pwrite = static_cast<CData>(random_.bits(1));
    top.paddr = static_cast<SData>(random_.bits(16));
    top.pwdata = static_cast<IData>(random_.bits(32));
    top.pstrb = static_cast<CData>(random_.bits(4));
    top.pprot = static_cast<CData>(random_.bits(3));
    return;
  }
  top.psel = 1;
  top.penable = phase_ == Phase::kAccess;
  top.pwrite = write_;
  top.paddr = address_;
  top.pwdata = write_ ? data_ : static_cast<IData>(random_.bits(32));
  top.pstrb = write_ ? strobe_ : 0;
  top.pprot = static_cast<CData>(random_.bits(3));
}

void ApbDriver::sample(const Vtb &top) {
  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    return;
  }
  if (phase_ != Phase::kAccess) return;
  if (!top.pready) return;
  read_data_ = top.prdata;
  error_ = top.pslverr;
  phase_ = Phase::kIdle;
}

}  // namespace top_tb
