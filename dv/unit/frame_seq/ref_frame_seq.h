// Frame sequencing reference
#pragma once

#include <array>
#include <bitset>
#include <cstdint>

#include "hr_model.h"

namespace ref_seq {

constexpr int kTags = 37;
constexpr int kGroupsMax = 32;
constexpr int kTagCubeA = 0;
constexpr int kTagCubeB = 1;
constexpr int kTagRawA = 2;
constexpr int kTagRawB = 3;
constexpr int kTagReport = 4;
constexpr int kTagGroupBase = 5;

enum Owner : uint32_t { kFree = 0, kIngest = 1, kPost = 2 };

// Inputs of one cycle
struct Inputs {
  bool frame_start = false;
  bool chirp_trigger = false;
  bool enable = false;
  bool abort_request = false;
  uint32_t expected_frame = 0;
  uint32_t producer = 0;
  uint32_t words[4][16] = {};
  uint64_t cube_a_base = 0;  // address bits 39:12
  uint64_t cube_b_base = 0;
  uint64_t spare_base = 0;
  bool eof_valid = false;
  int eof_ctx = 0;
  std::bitset<kTags> readable;
  bool mem_idle = false;
  bool units_idle = false;
  bool doppler_done = false;
  bool report_done = false;
};

// Registered outputs of one cycle
struct Outputs {
  uint32_t owner[2] = {kFree, kFree};
  bool ctx_open[2] = {false, false};
  uint32_t ctx_frame[2] = {0, 0};
  uint32_t ctx_triggers[2] = {0, 0};
  uint64_t ctx_base[2] = {0, 0};
  int ctx_tag[2] = {0, 0};
  hr::Descriptor ctx_desc[2];
  uint32_t open_pulse = 0;
  bool trigger_out = false;
  bool post_start = false;
  bool post_busy = false;
  hr::Descriptor post_desc;
  uint64_t post_base = 0;
  int post_tag = 0;
  uint64_t post_spare = 0;
  uint32_t post_frame = 0;
  bool frame_done = false;
  bool skipped = false;
  bool refused = false;
  bool abort_done_pulse = false;
  bool abort_active = false;
  bool abort_done = true;
  uint32_t consumer = 0;
  uint32_t frame_number = 0;
  uint32_t locked = 0;  // bit 2 * table + bank
  std::bitset<kTags> tag_open;
};

// Decision taken for an accepted frame start, for the harness's tallies
enum class Decision { kNone, kLoad, kRepeat, kRefused, kSkipNoBuffer, kSkipEmpty, kIgnored };

// Follows the Frame sequencing, Abort and Ingest contexts sections of the interface
// specification cycle by cycle. A frame start or trigger is acted on one cycle after its pulse,
// and every event output is a registered pulse one cycle after its decision.
class SequencerModel {
 public:
  explicit SequencerModel(const hr::Limits &limits) : limits_(limits) { reset(); }

  void reset();
  const Outputs &outputs() const { return out_; }

  // Apply one clock edge with the inputs of the cycle before it
  Decision step(const Inputs &in);

 private:
  static uint32_t locks_of(const hr::Descriptor &desc);

  hr::Limits limits_;
  Outputs out_;

  // Buffers
  uint32_t owner_[2] = {kFree, kFree};
  hr::Descriptor buffer_desc_[2];
  uint32_t buffer_frame_[2] = {0, 0};
  uint64_t buffer_base_[2] = {0, 0};
  int older_ = 0;

  // Contexts
  bool ctx_open_[2] = {false, false};
  int ctx_buffer_[2] = {0, 0};
  uint32_t ctx_triggers_[2] = {0, 0};
  int newest_ = 0;
  bool newest_valid_ = false;

  // Post
  bool post_valid_ = false;
  int post_buffer_ = 0;
  uint64_t spare_ = 0;
  bool doppler_done_ = false;
  bool report_done_ = false;

  // Ring, numbers and abort
  uint32_t consumer_ = 0;
  bool last_valid_ = false;
  int last_buffer_ = 0;
  uint32_t frame_number_ = 0;
  bool restart_ = true;
  bool abort_ = false;
  uint32_t abort_age_ = 0;
  bool abort_done_ = true;
  bool mem_idle_q_ = false;
  bool units_idle_q_ = false;
  bool units_idle_s2_q_ = false;
  bool frame_start_q_ = false;
  bool trigger_q_ = false;
};

}  // namespace ref_seq
