// Event-building reference for the chirp aligner testbench
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace ref_aligner {

constexpr int64_t kNever = INT64_MAX / 4;

// A frame as opened at the aligner
struct Frame {
  int ctx = 0;
  int chirps = 0;
  int64_t chirp_timeout = 1;
  int64_t frame_timeout = 1;
  int64_t open_cycle = 0;
  std::vector<int64_t> triggers;  // triggers received while this frame was the newest
};

// A fragment as it crossed the aligner input
struct Fragment {
  int frame = 0;
  int chirp = 0;
  int port = 0;
  int64_t header = kNever;   // cycle the header beat was taken
  int64_t trailer = kNever;  // cycle the trailer beat was taken
  int64_t header_stamp = kNever;   // cycle the header beat was accepted on the line
  int64_t trailer_stamp = kNever;  // cycle the trailer beat was accepted on the line
  bool good = false;         // good flag of the trailer beat
};

// Timing seen at the outputs, used only to widen the decision windows
struct Observed {
  std::vector<std::vector<int64_t>> close;        // [frame][chirp] map write cycle
  std::vector<std::vector<int64_t>> readout_end;  // [frame][chirp] last lane item cycle
  std::vector<int64_t> blocked_prefix;            // closes waiting for queue room, summed per cycle
  // [port] line cycle of every beat taken, in order, and the cycle it was taken
  std::vector<std::vector<std::pair<int64_t, int64_t>>> taken;
};

// Pipeline allowances of the block, in cycles
struct Allowance {
  int64_t header = 4;   // header taken to decision
  int64_t end = 10;     // trailer taken to fragment end at the builder
  int64_t close = 24;   // cause of a close to its map write
  int64_t margin = 64;  // closeness of two frame timer events that makes an outcome ambiguous
};

enum class Outcome { Good, Missing, Late };

struct Chirp {
  unsigned good_mask = 0;
  int64_t deadline = kNever;  // line cycle from which a trailer misses the chirp
  int64_t close_lo = 0;
  int64_t close_hi = 0;
  bool complete = false;  // closed because all fragments ended
  bool opened = false;    // some header arrived before the close
};

struct Result {
  std::vector<std::vector<Chirp>> chirps;  // [frame][chirp]
  std::vector<Outcome> outcomes;           // per fragment
  std::vector<int> late_per_port;
  std::vector<std::string> ambiguous;      // decisions the stimulus leaves too close to call
  std::vector<std::string> timing;         // closes outside the window of the rules
};

Result evaluate(const std::vector<Frame> &frames, const std::vector<Fragment> &fragments,
                const Observed &observed, int ports, const Allowance &allowance);

}  // namespace ref_aligner
