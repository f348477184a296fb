// MMIC link driver
#pragma once

#include <verilated.h>

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "hr_unit.h"
#include "scene.h"

namespace top_tb {

enum class Fault {
  kNone,
  kCrc,
  kShort,
  kLong,
  kBadSync,
  kBadMmic,
  kBadStatus,
  kDrop,
  kDuplicate,
  kLate,
  // Sent whole, with its trailer after the chirp deadline, so the fragment is missing without an ingress error
  kDeadline,
  // Header fields that break one check each: the TX index of another slot, twice the sample count, a chirp index
  // at T D, the frame's last chirp index before it is triggered, and a frame number of no open context
  kBadTx,
  kBadSamples,
  kBadChirp,
  kUntriggered,
  kBadFrame,
  // Status bit 2 set, which a STATUS_MASK without bit 2 lets pass
  kMaskedStatus,
  // Header beat alone, carrying tlast
  kOneBeat,
};

const char *fault_name(Fault fault);

// Faults that fail a header check, so that the port counts a bad header and drops the fragment
inline bool header_fault(Fault fault) {
  return fault == Fault::kBadSync || fault == Fault::kBadMmic || fault == Fault::kBadStatus || fault == Fault::kBadTx ||
         fault == Fault::kBadSamples || fault == Fault::kBadChirp || fault == Fault::kUntriggered ||
         fault == Fault::kBadFrame;
}

// Faults that the port counts as a length error
inline bool length_fault(Fault fault) {
  return fault == Fault::kShort || fault == Fault::kLong || fault == Fault::kOneBeat;
}

struct StreamPins {
  VlWide<4> *tdata = nullptr;
  CData *tvalid = nullptr;
  CData *tready = nullptr;
  CData *tlast = nullptr;
};

struct FragmentOrder {
  const Scene *scene = nullptr;
  uint32_t frame_number = 0;
  uint32_t chirp = 0;
  uint64_t release_cycle = 0;
  Fault fault = Fault::kNone;
  // Wait for release(), or send everything up to the trailer and wait for release_trailer()
  bool held = false;
  bool trailer_held = false;
};

// Port acceptance of one fragment as sent, with the cycles of its header and trailer beats
struct FragmentRecord {
  uint32_t frame_number = 0;
  uint32_t chirp = 0;
  Fault fault = Fault::kNone;
  uint32_t copy = 0;
  uint64_t header_cycle = 0;
  uint64_t trailer_cycle = 0;
  bool header_seen = false;
  bool trailer_seen = false;
};

struct LinkTiming {
  double stall = 0.0;
  uint32_t stall_max = 8;
  // Beat period in sixteenths of a cycle (16 sends a beat every cycle, 230 is 25 Msample/s)
  uint32_t beat_interval_x16 = 16;
};

class MmicDriver {
 public:
  MmicDriver(uint32_t port, hr_unit::Random &random) : port_(port), random_(random) {}

  void set_timing(const LinkTiming &timing) { timing_ = timing; }

  // Orders of one port go out one after the other, each no earlier than its release cycle
  void queue(const FragmentOrder &order) { orders_.push_back(order); }

  void drive(const StreamPins &pins, uint64_t cycle);
  void sample(const StreamPins &pins, uint64_t cycle);

  // Drop the fragment in flight, as the link deframer does in reset
  void reset();

  bool idle() const { return orders_.empty() && beats_.empty(); }
  bool mid_fragment() const { return next_beat_ > 0 && !beats_.empty(); }

  // Forget the fragments not yet begun
  void drop_orders() { orders_.clear(); }

  // Send a held fragment from a cycle on, or the held trailer of the fragment in flight
  bool release(uint32_t frame_number, uint32_t chirp, uint64_t cycle);
  void release_trailer(uint64_t cycle) { trailer_release_ = cycle; }
  uint64_t last_trailer(uint32_t frame_number) const;
  const std::vector<FragmentRecord> &records() const { return records_; }

 private:
  struct Beat {
    std::array<uint32_t, 4> words{};
    bool last = false;
    bool header = false;
    size_t record = 0;
  };

  void build(const FragmentOrder &order);

  uint32_t port_;
  hr_unit::Random &random_;
  LinkTiming timing_;
  std::deque<FragmentOrder> orders_;
  std::vector<Beat> beats_;
  size_t next_beat_ = 0;
  uint32_t frame_number_ = 0;
  bool presenting_ = false;
  uint64_t earliest_ = 0;
  uint32_t phase_x16_ = 0;
  bool trailer_held_ = false;
  uint64_t trailer_release_ = 0;
  std::map<uint32_t, uint64_t> last_trailer_;
  std::vector<FragmentRecord> records_;
};

}  // namespace top_tb
