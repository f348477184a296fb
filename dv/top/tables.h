// Table contents of a frame
#pragma once

#include <cstdint>

#include "hr_model.h"

namespace top_tb {

// Window, calibration and antenna entries that a descriptor uses in one bank. The antenna table
// puts RX rx of slot p at column rx and elevation row tx_sequence[p], the geometry of scenes.py.
void make_tables(hr::Tables &tables, uint32_t bank, const hr::Descriptor &desc);

// APB byte address of an entry
uint16_t range_window_address(uint32_t bank, uint32_t n);
uint16_t doppler_window_address(uint32_t bank, uint32_t d);
uint16_t rx_cal_address(uint32_t bank, uint32_t rx);
uint16_t va_cal_address(uint32_t bank, uint32_t v);
uint16_t antenna_address(uint32_t bank, uint32_t v);

uint32_t cal_word(const hr::Cplx &value);

}  // namespace top_tb
