// Top-level test cases
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "frame_plan.h"
#include "hr_model.h"
#include "hr_unit.h"
#include "mmic_driver.h"

namespace top_tb {

class Bench;

// Measurement hooks of a case: after the model predicted every frame (false stops the case there),
// after configuration, on every cycle and at the end
class Probe {
 public:
  virtual ~Probe() = default;
  virtual bool planned(const std::vector<const FramePlan *> &plans, hr_unit::Checker &checker) {
    (void)plans;
    (void)checker;
    return true;
  }
  virtual void attach(Bench &bench, hr_unit::Checker &checker) {
    (void)bench;
    (void)checker;
  }
  virtual void cycle(Bench &bench, uint64_t cycle) {
    (void)bench;
    (void)cycle;
  }
  virtual void finish(Bench &bench, hr_unit::Checker &checker) {
    (void)bench;
    (void)checker;
  }
};

// Extra release delay of one fragment, in cycles
struct FragmentDelay {
  uint32_t chirp = 0;
  uint32_t mmic = 0;
  uint32_t cycles = 0;
};

// Fragment that a probe lets go: the whole fragment, or only its trailer beat
struct FragmentHold {
  uint32_t chirp = 0;
  uint32_t mmic = 0;
  bool trailer_only = false;
};

struct FrameSpec {
  hr::Descriptor desc;
  uint32_t bank = 0;
  std::vector<FaultSpec> faults;
  std::vector<FragmentDelay> delays;
  uint32_t trigger_period = 800;
  uint32_t first_trigger = 40;
  uint32_t last_trigger_delay = 0;
  // Cycles from the previous frame's last trigger to this frame's frame_start
  uint32_t start_after_previous = 2000;
  uint32_t late_delay = 0;
  // Chirps that get a trigger and fragments, every chirp when 0
  uint32_t triggers = 0;
  // Cycles from the previous trigger for chosen chirps, in place of the trigger period
  std::map<uint32_t, uint32_t> trigger_gaps;
  std::vector<FragmentHold> holds;

  // Cycles from the first trigger to the trigger of a chirp
  uint64_t trigger_offset(uint32_t chirp) const {
    uint64_t offset = 0;
    for (uint32_t c = 1; c <= chirp; ++c) {
      const auto gap = trigger_gaps.find(c);
      offset += gap == trigger_gaps.end() ? trigger_period : gap->second;
    }
    return offset;
  }

  // Mark an order held as the case asks
  void hold(FragmentOrder &order, uint32_t mmic) const {
    for (const FragmentHold &entry : holds) {
      if (entry.chirp != order.chirp || entry.mmic != mmic) continue;
      order.held = !entry.trailer_only;
      order.trailer_held = entry.trailer_only;
    }
  }

  uint32_t delay_of(uint32_t chirp, uint32_t mmic) const {
    uint32_t cycles = 0;
    for (const FragmentDelay &delay : delays) {
      if (delay.chirp == chirp && delay.mmic == mmic) cycles += delay.cycles;
    }
    return cycles;
  }
};

struct CaseSpec {
  std::string name;
  uint64_t seed = 1;
  uint64_t cycle_limit = 1'000'000;
  std::vector<FrameSpec> frames;
  MemoryConfig memory;
  LinkTiming link;
  // Link timing of single ports in place of link
  std::map<uint32_t, LinkTiming> port_links;
  std::array<uint32_t, 4> skew{};
  uint32_t jitter = 0;
  uint64_t cube_a = 0x1'0000'0000;
  uint64_t cube_b = 0x1'0400'0000;
  uint64_t spare = 0x1'0800'0000;
  std::function<WritePolicy(uint32_t, uint64_t)> policy;
  std::vector<ErrorRule> errors;

  // Conditions on the model's results that make the scene fit the case
  uint32_t min_detections = 1;
  bool need_dropped = false;
  bool need_second_peaks = false;

  bool check_port_counters = false;

  // Statistics block, logs, histograms, skid high-water marks and RAW_STATUS against the model
  bool check_observe = false;
  uint32_t skew_shift = 4;
  bool need_raw_incomplete = false;
  bool need_raw_complete = false;
  bool need_raw_during_post = false;
  bool tready_always_high = false;
  bool need_range_saturation = false;
  // Samples flagged at ADC_LEVEL and samples flagged by the interference detector alone
  bool need_adc_and_burst = false;
  bool need_tready_low = false;
  uint64_t latency_target = 0;

  // A case with a flow of its own, run instead of the frame sequence above
  std::function<int(const CaseSpec &, const std::string &, hr_unit::Checker &, VerilatedContext *)> control;

  // Table contents other than those of make_tables, applied after it
  std::function<void(hr::Tables &, uint32_t, const hr::Descriptor &)> tables;
  std::shared_ptr<Probe> probe;

  // STATUS_MASK of the case, written at configuration when it differs from the reset value
  uint32_t status_mask = 0xFF;
};

// List placement, tag and timeouts of the descriptors of one group of cases
struct DescriptorFamily {
  uint64_t list_base = 0;
  uint64_t list_stride = 0;
  uint32_t tag_base = 0;
  uint32_t chirp_timeout = 0;
  uint32_t frame_timeout = 0;
};

// Directed cases of top_cases.cpp and cases_ingest.cpp
constexpr DescriptorFamily kCaseFamily{0x2'0000'0000, 0x1'0000, 0x5A00, 20'000, 200'000};
// Control cases of cases_control.cpp
constexpr DescriptorFamily kControlFamily{0x2'0000'0000, 0x1'0000, 0x6C00, 20'000, 200'000};
// Full-size and target cases of cases_full.cpp
constexpr DescriptorFamily kFullFamily{0x3'0000'0000, 0x10'0000, 0x6B00, 40'000, 400'000};

// Descriptor of frame `index` with shifts that keep a target of a few thousand LSB well inside 16 bits, no capture,
// the detector off and the CFAR and angle settings of the ordinary cases
hr::Descriptor make_descriptor(const DescriptorFamily &family, uint32_t log2_samples, uint32_t kept_bins,
                               const std::vector<uint32_t> &tx_sequence, uint32_t log2_doppler, uint32_t log2_azimuth,
                               uint32_t index);

// TX slot sequence 0, 1, ..., count - 1
std::vector<uint32_t> tx_slots(uint32_t count);

bool find_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> case_names();

// Abort, reset, sequencer and corner cases of cases_control.cpp
bool find_control_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> control_case_names();

// Cases of the detector, raw capture, logs and histograms
bool find_ingest_case(const std::string &name, CaseSpec *spec);

// Cases of the third design review
bool find_review_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> review_case_names();

// Full-size cases and target measurements
bool find_full_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> full_case_names();

// Cases of the header checks and descriptor limits
bool find_audit_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> audit_case_names();
// Aborts against a throttled memory and long read interleaving
bool find_memory_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> memory_case_names();
// Cases of the cover points that no other case reaches
bool find_reach_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> reach_case_names();

// Random stress case random-stress-<seed> of cases_stress.cpp
bool find_stress_case(const std::string &name, CaseSpec *spec);

// One-beat fragments, the list-overflow counter and a stray read beat on a waiting read's ID
bool find_edge_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> edge_case_names();

// Aborts that cut a writer's burst at the memory port
bool find_abort_burst_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> abort_burst_case_names();

// Legal input at the edges of the bound checkers
bool find_legal_case(const std::string &name, CaseSpec *spec);
std::vector<std::string> legal_case_names();

// Load frame k of a case, give it its table bank, check the scene against the descriptor, and fill
// the bank's tables when the bank is first used. Returns nothing after a failed check.
std::unique_ptr<FramePlan> load_frame_plan(const CaseSpec &spec, size_t k, const std::string &scenes,
                                           const hr::Limits &limits, hr::Tables &tables,
                                           std::map<uint32_t, const hr::Descriptor *> &bank_owner,
                                           hr_unit::Checker &checker);

}  // namespace top_tb
