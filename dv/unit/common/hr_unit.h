// Unit test support
#pragma once

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

namespace hr_unit {

// Count checks and report failures
class Checker {
 public:
  explicit Checker(std::string name, uint64_t cycle_limit)
      : name_(std::move(name)), cycle_limit_(cycle_limit) {}

  bool check(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4))) {
    checks_++;
    if (condition) return true;
    errors_++;
    if (errors_ <= kReportedErrors) {
      std::va_list args;
      va_start(args, format);
      std::printf("ERROR %s: ", name_.c_str());
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
    return false;
  }

  // Stop the test once the cycle budget is spent
  void count_cycle() {
    cycles_++;
    if (cycles_ > cycle_limit_) {
      std::printf("FAIL %s: watchdog expired after %llu cycles\n", name_.c_str(),
                  static_cast<unsigned long long>(cycle_limit_));
      std::fflush(stdout);
      std::exit(1);
    }
  }

  void progress(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    std::va_list args;
    va_start(args, format);
    std::printf("%s: ", name_.c_str());
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
  }

  uint64_t checks() const { return checks_; }
  uint64_t errors() const { return errors_; }
  uint64_t cycles() const { return cycles_; }

  // Print the closing line and return the exit code
  int finish() const {
    if (errors_ == 0 && checks_ > 0) {
      std::printf("PASS %s: %llu checks\n", name_.c_str(), static_cast<unsigned long long>(checks_));
      return 0;
    }
    if (checks_ == 0) {
      std::printf("FAIL %s: no checks ran\n", name_.c_str());
    } else {
      std::printf("FAIL %s: %llu of %llu checks failed\n", name_.c_str(),
                  static_cast<unsigned long long>(errors_), static_cast<unsigned long long>(checks_));
    }
    return 1;
  }

 private:
  static constexpr uint64_t kReportedErrors = 20;
  std::string name_;
  uint64_t cycle_limit_;
  uint64_t checks_ = 0;
  uint64_t errors_ = 0;
  uint64_t cycles_ = 0;
};

// Seeded stimulus source
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t bits(int count) {
    uint64_t value = engine_();
    return count >= 64 ? value : value & ((uint64_t{1} << count) - 1);
  }
  uint64_t below(uint64_t limit) { return engine_() % limit; }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability; }

 private:
  std::mt19937_64 engine_;
};

// Sign-extend the low width bits of value
inline int64_t sign_extend(uint64_t value, int width) {
  if (width >= 64) return static_cast<int64_t>(value);
  uint64_t sign = uint64_t{1} << (width - 1);
  value &= (uint64_t{1} << width) - 1;
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace hr_unit
