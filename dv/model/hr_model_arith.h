// Reference arithmetic of the Hatchel-RSP chain
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace hr {

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// Convergent rounding of v / 2^shift, ties to even
int64_t rnd(int64_t v, int shift);

// Signed and unsigned saturation; *event is set when the value was clamped
int64_t sat(int64_t v, int width, bool *event = nullptr);
int64_t usat(int64_t v, int width, bool *event = nullptr);

// Exact complex product
Cplx cmul(const Cplx &a, const Cplx &b);

// Twiddle W(m, k) as 18-bit Q1.16 integers
Cplx twiddle(uint32_t m, uint32_t k);

// Bit reversal of the low log2n bits
uint32_t bitrev(uint32_t i, int log2n);

struct FftResult {
  std::vector<Cplx> out;  // bit-reversed order: out[i] is bin bitrev(i)
  uint64_t sat_events = 0;
};

// Radix-2^2 DIF transform of 2^log2n points with scaling schedule bits
FftResult fft(const std::vector<Cplx> &in, int log2n, uint32_t scale);

// CRC-32 of a payload of 128-bit beats, each beat given as 16 bytes, byte 0 = tdata[7:0]
uint32_t crc32_bytes(const uint8_t *data, size_t length);

// Log2 approximation, unsigned Q5.11
uint16_t log2_q(uint32_t x);

// Floating accumulator cell, mantissa in bits 27:0 and exponent in bits 31:28
uint32_t acc_first(uint64_t q);
uint32_t acc_add(uint32_t cell, uint64_t q);

// Extended logarithm of a cell, unsigned Q6.11 without the clamp
uint32_t log2_cell(uint32_t cell);

// Map entry of a cell; *clamped is set when the value exceeded 65535
uint16_t map_value(uint32_t cell, uint32_t map_shift, bool *clamped = nullptr);

}  // namespace hr

namespace hr {

// Pipelined divider: floor(a / b) clamped to the quotient width, all ones on b = 0
uint64_t udiv(uint64_t a, uint64_t b, int width);

}  // namespace hr
