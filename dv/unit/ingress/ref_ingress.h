// Ingress checker reference model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace ref {

constexpr uint32_t kSyncWord = 0x48525346u;
constexpr uint32_t kPortIndex = 2;

using Words = std::array<uint32_t, 4>;

struct Beat {
  Words data{};
  bool last = false;
  uint32_t stamp = 0;
};

enum BeatKind : uint32_t { kHeader = 0, kPayload = 1, kTrailer = 2 };

struct OutBeat {
  uint32_t kind = 0;
  uint32_t ctx = 0;
  uint32_t chirp = 0;
  bool good = false;
  Words data{};
  uint32_t stamp = 0;
  bool operator==(const OutBeat &other) const {
    return kind == other.kind && ctx == other.ctx && chirp == other.chirp && good == other.good &&
           data == other.data && stamp == other.stamp;
  }
  std::string describe() const;
};

enum Event : int { kBadHeader = 0, kLate, kGap, kLength, kCrc, kEventCount };
extern const char *const kEventNames[kEventCount];

struct LogEntry {
  uint32_t frame = 0;
  uint32_t chirp = 0;
  uint32_t stamp = 0;
  bool charged = false;
  uint32_t ctx = 0;
};

struct Context {
  bool open = false;
  uint32_t frame = 0;
  uint32_t triggers = 0;
  uint32_t tx_count = 1;
  uint32_t log2_doppler = 4;
  uint32_t log2_samples = 4;
  std::array<uint32_t, 12> sequence{};
  uint32_t chirps() const { return tx_count << log2_doppler; }
  uint32_t samples() const { return 1u << log2_samples; }
  uint64_t packed_sequence() const;
};

// Beat-level model of one ingress port
class IngressModel {
 public:
  std::array<Context, 2> ctx{};
  uint32_t status_mask = 0;
  std::deque<OutBeat> expected;
  std::array<std::deque<LogEntry>, kEventCount> events;

  void reset();
  void open_context(int index) {
    next_expected_[index] = 0;
    if (index == fragment_ctx_) fragment_stale_ = true;
  }
  void accept(const Beat &beat);
  void discard_beat(const Beat &beat) { header_next_ = beat.last; }
  void begin_discard();

 private:
  enum class Mode { kIdle, kForward, kDrop };

  void header(const Beat &beat);
  void raise(Event event, uint32_t frame, uint32_t chirp, uint32_t stamp, bool charged, int ctx_index) {
    events[event].push_back({frame, chirp, stamp, charged, static_cast<uint32_t>(ctx_index)});
  }
  // A fragment event is charged while the fragment's context stays open and is not reopened
  bool fragment_charged() const { return ctx[fragment_ctx_].open && !fragment_stale_; }

  bool header_next_ = true;
  Mode mode_ = Mode::kIdle;
  std::array<uint32_t, 2> next_expected_{};
  int fragment_ctx_ = 0;
  bool fragment_stale_ = false;
  uint32_t fragment_chirp_ = 0;
  uint32_t fragment_frame_ = 0;
  uint32_t fragment_samples_ = 0;
  uint32_t position_ = 0;
  std::vector<uint8_t> payload_;
};

}  // namespace ref
