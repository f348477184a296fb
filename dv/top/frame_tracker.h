// Frame ownership and DRAM checks
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "axi_memory.h"
#include "frame_plan.h"
#include "hr_model_observe.h"
#include "hr_unit.h"
#include "mmic_driver.h"

namespace top_tb {

// AXI IDs of the requesters
constexpr uint32_t kIdCubeWriter = 0;
constexpr uint32_t kIdRaw = 1;
constexpr uint32_t kRawBurstBeats = 8;
constexpr uint32_t kIdDoppler = 2;
constexpr uint32_t kIdAngle = 3;
constexpr uint32_t kIdReport = 4;

class FrameTracker : public MemoryObserver {
 public:
  FrameTracker(hr_unit::Checker &checker, const AxiMemory &memory) : checker_(checker), memory_(memory) {}

  void set_regions(uint64_t cube_a, uint64_t cube_b, uint64_t spare);
  void set_ports(const std::array<const MmicDriver *, 4> &ports) { ports_ = ports; }
  void add_frame(FramePlan *plan);
  void frame_started(uint32_t index, uint64_t cycle);

  // Forget every frame in flight, as an abort or a reset does, and ignore its later responses
  void drop_in_flight();

  void write_issued(const Burst &burst, uint64_t cycle) override;
  void write_completed(const Burst &burst, uint64_t cycle) override;
  void read_issued(const Burst &burst, uint64_t cycle) override;
  void read_completed(const Burst &burst, uint64_t cycle) override;

  uint32_t completed() const;
  bool done(uint32_t index) const { return runs_[index].stage == Stage::kDone; }
  bool started(uint32_t index) const { return runs_[index].stage != Stage::kWaiting; }
  bool in_post(uint32_t index) const { return runs_[index].stage == Stage::kPost; }
  bool memory_error(uint32_t index) const { return runs_[index].memory_error || runs_[index].header_error; }
  uint64_t memory_errors(uint32_t index, uint32_t id) const { return runs_[index].errors_by_id[id]; }
  uint64_t header_cycle(uint32_t index) const { return runs_[index].header_cycle; }
  uint64_t last_record_cycle(uint32_t index) const { return runs_[index].last_record_cycle; }
  uint64_t raw_beats_during_post(uint32_t index) const { return runs_[index].raw_beats_during_post; }

  // Whether a frame not yet done has a fragment that its stamps make late at the aligner
  bool late_at_aligner() const;

 private:
  enum class Stage { kWaiting, kIngest, kPost, kDone, kDropped };

  struct Run {
    FramePlan *plan = nullptr;
    Stage stage = Stage::kWaiting;
    uint64_t start_cycle = 0;
    uint64_t sequence_base = 0;
    int buffer = -1;
    uint64_t base = 0;
    std::vector<uint8_t> row_state;
    uint32_t rows_expected = 0;
    uint32_t rows_answered = 0;
    std::vector<hr::Cplx> captured;
    std::vector<uint8_t> output_started;
    std::vector<uint32_t> output_answered;
    std::unordered_set<uint64_t> output_beats;
    std::vector<uint32_t> slot_reads;
    bool doppler_read_seen = false;
    uint64_t last_doppler_read = 0;
    uint32_t post_writes_pending = 0;
    bool header_issued = false;
    uint64_t header_cycle = 0;
    uint64_t last_record_cycle = 0;
    bool memory_error = false;
    bool header_error = false;
    std::vector<uint8_t> raw_state;
    std::vector<uint8_t> raw_data;
    uint32_t raw_pending = 0;
    uint64_t raw_beats_during_post = 0;
    std::array<uint64_t, 8> errors_by_id{};
    // Gather beats and bursts per cell, by the cell's offset in the Doppler output of its group
    std::map<std::pair<uint32_t, uint64_t>, std::pair<uint32_t, uint32_t>> gathers;
  };

  // Frame, chirp and fault of a fragment at the ports
  struct FragmentSource {
    uint32_t run = 0;
    uint32_t chirp = 0;
    Fault fault = Fault::kNone;
  };

  struct Row {
    uint32_t group = 0;
    uint32_t channel = 0;
    uint32_t doppler = 0;
  };

  Row decode_row(const Run &run, uint32_t row) const;
  bool row_expected(const Run &run, uint32_t row) const;
  uint64_t output_base(const Run &run, uint32_t group) const;
  int output_group(const Run &run, uint64_t address, uint64_t end) const;
  int post_frame() const;
  int ingest_frame_at(uint64_t address, uint64_t end) const;
  void enter_post(uint32_t index, uint64_t cycle);
  std::vector<hr::PortFragment> port_fragments(std::vector<FragmentSource> *sources) const;
  uint32_t rows_written(const Run &run, uint32_t chirp, uint32_t mmic) const;
  void settle_outcomes(uint32_t index);
  bool is_header(const Run &run, const Burst &burst) const;
  void compare(uint32_t index, uint64_t cycle);
  void compare_cube(uint32_t index);
  void compare_doppler(uint32_t index);
  void compare_list(uint32_t index);
  int raw_frame_at(uint64_t address, uint64_t end) const;
  uint32_t raw_incomplete(const Run &run) const;
  void compare_raw(uint32_t index);
  void check_gathers(uint32_t index);

  hr_unit::Checker &checker_;
  const AxiMemory &memory_;
  uint64_t cube_base_[2] = {0, 0};
  uint64_t spare_base_ = 0;
  std::vector<Run> runs_;
  std::unordered_map<uint64_t, int> burst_frame_;
  std::array<const MmicDriver *, 4> ports_{};
  uint64_t next_sequence_ = 0;
};

}  // namespace top_tb
