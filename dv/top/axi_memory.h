// AXI4 memory model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"

namespace top_tb {

struct MemoryConfig {
  uint32_t read_latency = 16;
  uint32_t write_latency = 16;
  double aw_ready = 1.0;
  double w_grant = 1.0;
  double b_offer = 1.0;
  double ar_ready = 1.0;
  double r_grant = 1.0;
  bool reorder = false;
  // Chance per idle cycle of a B or R response on an ID with nothing outstanding, which the block must drop
  double stray = 0.0;
  // Let R beats of different IDs interleave, as an AXI4 interconnect may
  bool interleave = false;
};

// Extra write latency and a ready scale for chosen bursts
struct WritePolicy {
  uint32_t extra_latency = 0;
  double ready = 1.0;
};

// Answer transactions that overlap [low, high) with an error response
struct ErrorRule {
  bool write = true;
  int id = -1;
  uint64_t low = 0;
  uint64_t high = 0;
  uint32_t response = 2;
  uint32_t count = 1;
};

struct Burst {
  uint64_t serial = 0;
  bool write = false;
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  uint64_t issue_cycle = 0;
  uint64_t ready_cycle = 0;
  uint32_t response = 0;
  uint32_t done_beats = 0;
  WritePolicy policy;
  std::vector<uint8_t> data;

  uint64_t end() const { return address + uint64_t{beats} * 32; }
};

class MemoryObserver {
 public:
  virtual ~MemoryObserver() = default;
  virtual void write_issued(const Burst &burst, uint64_t cycle) = 0;
  virtual void write_completed(const Burst &burst, uint64_t cycle) = 0;
  virtual void read_issued(const Burst &burst, uint64_t cycle) = 0;
  virtual void read_completed(const Burst &burst, uint64_t cycle) = 0;
};

class AxiMemory {
 public:
  static constexpr uint32_t kBeatBytes = 32;
  static constexpr uint32_t kReadsMax = 64;
  static constexpr uint32_t kWritesMax = 32;

  AxiMemory(hr_unit::Checker &checker, hr_unit::Random &random) : checker_(checker), random_(random) {}

  void configure(const MemoryConfig &config) { config_ = config; }
  void set_write_policy(std::function<WritePolicy(uint32_t, uint64_t)> policy) { policy_ = std::move(policy); }
  void add_error(const ErrorRule &rule) { errors_.push_back(rule); }
  void set_observer(MemoryObserver *observer) { observer_ = observer; }

  // Further observers, told after the main one
  void add_watcher(MemoryObserver *watcher) { watchers_.push_back(watcher); }

  // Refuse every AW and W beat while on
  void hold_writes(bool on) { hold_writes_ = on; }

  // Offer one R beat on an ID from the next cycle, between bursts, with ARREADY low until the block takes it
  void inject_read_beat(uint32_t id, uint32_t response, bool last);
  bool injected_read_pending() const { return injected_read_; }

  void drive(Vtb &top, uint64_t cycle);
  void sample(const Vtb &top, uint64_t cycle);

  // Drop every transaction in flight, as the interconnect does in reset
  void reset();

  // Sparse byte memory, where bytes never written read as a fixed pattern
  void read(uint64_t address, uint8_t *bytes, size_t length) const;
  void write(uint64_t address, const uint8_t *bytes, size_t length);

  bool idle() const;

  // Cycle from which the oldest queued write response of an ID is offered, 0 when none is queued
  uint64_t response_cycle(uint32_t id) const;
  uint32_t outstanding_reads() const { return outstanding_reads_; }
  uint32_t outstanding_reads(uint32_t id) const {
    const auto found = read_responses_.find(id);
    return found == read_responses_.end() ? 0 : static_cast<uint32_t>(found->second.size());
  }
  uint32_t outstanding_writes() const { return outstanding_writes_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t write_beats() const { return write_beats_; }
  uint64_t read_beats() const { return read_beats_; }
  uint64_t stray_responses() const { return stray_taken_; }
  uint64_t interleaved_beats() const { return interleaved_beats_; }

 private:
  static constexpr uint64_t kPageBytes = 4096;

  struct WriteBeat {
    std::array<uint8_t, kBeatBytes> data{};
    bool last = false;
    uint64_t cycle = 0;
  };

  struct Address {
    bool valid = false;
    uint32_t id = 0;
    uint64_t address = 0;
    uint32_t length = 0;
    uint32_t size = 0;
    uint32_t burst = 0;
    uint32_t cache = 0;
    uint32_t prot = 0;
    bool operator==(const Address &other) const {
      return id == other.id && address == other.address && length == other.length && size == other.size &&
             burst == other.burst && cache == other.cache && prot == other.prot;
    }
  };

  void check_address(const Address &request, bool write, uint64_t cycle);
  uint32_t error_response(bool write, uint32_t id, uint64_t low, uint64_t high);
  void match_write_data(uint64_t cycle);
  int pick(const std::map<uint32_t, std::deque<Burst>> &queues, uint64_t cycle, bool any = false);

  hr_unit::Checker &checker_;
  hr_unit::Random &random_;
  MemoryConfig config_;
  std::function<WritePolicy(uint32_t, uint64_t)> policy_;
  std::vector<ErrorRule> errors_;
  MemoryObserver *observer_ = nullptr;
  std::vector<MemoryObserver *> watchers_;
  bool hold_writes_ = false;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;

  std::deque<Burst> awaiting_data_;
  std::deque<WriteBeat> write_beats_queue_;
  std::map<uint32_t, std::deque<Burst>> write_responses_;
  std::map<uint32_t, std::deque<Burst>> read_responses_;
  int b_id_ = -1;
  int r_id_ = -1;
  bool r_presenting_ = false;

  // Response on an ID that never has that kind of transaction outstanding, held until the block takes it
  struct Stray {
    bool valid = false;
    uint32_t id = 0;
    uint32_t response = 0;
    bool last = false;
    std::array<uint32_t, 8> data{};
  };
  void drive_stray(Vtb &top);
  void sample_stray(const Vtb &top);
  Stray stray_b_;
  Stray stray_r_;
  bool injected_read_ = false;
  uint64_t stray_taken_ = 0;
  int r_last_id_ = -1;
  uint64_t interleaved_beats_ = 0;

  // Requests held over from the previous cycle, for the stability rules
  Address aw_held_;
  Address ar_held_;
  bool w_held_ = false;
  std::array<uint32_t, 8> w_held_data_{};
  bool w_held_last_ = false;

  uint64_t serial_ = 0;
  uint32_t outstanding_reads_ = 0;
  uint32_t outstanding_writes_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t write_beats_ = 0;
  uint64_t read_beats_ = 0;
};

}  // namespace top_tb
