// Ingress checker reference model

#include "ref_ingress.h"

#include <cstdio>

#include "hr_model_arith.h"

namespace ref {

const char *const kEventNames[kEventCount] = {"bad header", "late or duplicate", "sequence gap",
                                              "length error", "CRC error"};

std::string OutBeat::describe() const {
  static const char *const kinds[] = {"header", "payload", "trailer", "?"};
  char text[160];
  std::snprintf(text, sizeof text,
                "%s ctx %u chirp %u good %d data %08x_%08x_%08x_%08x stamp %08x", kinds[kind & 3u],
                ctx, chirp, good ? 1 : 0, data[3], data[2], data[1], data[0], stamp);
  return text;
}

uint64_t Context::packed_sequence() const {
  uint64_t packed = 0;
  for (int slot = 0; slot < 12; ++slot) packed |= uint64_t{sequence[slot] & 0xFu} << (4 * slot);
  return packed;
}

void IngressModel::reset() {
  header_next_ = true;
  mode_ = Mode::kIdle;
  next_expected_ = {0, 0};
  expected.clear();
  for (auto &queue : events) queue.clear();
}

void IngressModel::begin_discard() {
  mode_ = Mode::kIdle;
  for (auto &queue : events) queue.clear();
}

// Header checks in the order of the specification
void IngressModel::header(const Beat &beat) {
  const uint32_t sync = beat.data[0];
  const uint32_t frame = beat.data[1] & 0xFFFFu;
  const uint32_t chirp = (beat.data[1] >> 16) & 0x3FFu;
  const uint32_t tx = beat.data[2] & 0xFu;
  const uint32_t mmic = (beat.data[2] >> 4) & 0x3u;
  const uint32_t samples = (beat.data[2] >> 8) & 0x7FFu;
  const uint32_t status = beat.data[3] & 0xFFu;
  const Mode after_drop = beat.last ? Mode::kIdle : Mode::kDrop;

  int index = -1;
  for (int candidate = 0; candidate < 2 && index < 0; ++candidate) {
    if (ctx[candidate].open && ctx[candidate].frame == frame) index = candidate;
  }
  // A bad header is charged to the open context its frame number names, if any
  const bool named = index >= 0;
  bool good = sync == kSyncWord && index >= 0;
  if (good) {
    const Context &context = ctx[index];
    good = chirp < context.chirps() && chirp < context.triggers &&
           tx == context.sequence[chirp % context.tx_count] && mmic == kPortIndex &&
           samples == context.samples() && (status & status_mask) == 0;
  }
  if (!good) {
    raise(kBadHeader, frame, chirp, beat.stamp, named, named ? index : 1);
    mode_ = after_drop;
    return;
  }

  // Sequence against the next expected index of the context
  if (chirp < next_expected_[index]) {
    raise(kLate, frame, chirp, beat.stamp, true, index);
    mode_ = after_drop;
    return;
  }
  if (chirp > next_expected_[index]) raise(kGap, frame, chirp, beat.stamp, true, index);
  next_expected_[index] = chirp + 1;

  fragment_ctx_ = index;
  fragment_stale_ = false;
  fragment_chirp_ = chirp;
  fragment_frame_ = frame;
  fragment_samples_ = samples;
  position_ = 0;
  payload_.clear();
  expected.push_back({kHeader, static_cast<uint32_t>(index), chirp, true, beat.data, beat.stamp});

  // A one-beat fragment is closed at once by a bad trailer with zero data, stamped as its header
  if (beat.last) {
    expected.push_back({kTrailer, static_cast<uint32_t>(index), chirp, false, Words{}, beat.stamp});
    raise(kLength, frame, chirp, beat.stamp, true, index);
    mode_ = Mode::kIdle;
  } else {
    mode_ = Mode::kForward;
  }
}

void IngressModel::accept(const Beat &beat) {
  const bool is_header = header_next_;
  header_next_ = beat.last;
  if (is_header) {
    header(beat);
    return;
  }
  if (mode_ == Mode::kDrop) {
    if (beat.last) mode_ = Mode::kIdle;
    return;
  }
  if (mode_ != Mode::kForward) return;

  const uint32_t ctx_index = static_cast<uint32_t>(fragment_ctx_);
  ++position_;
  if (position_ <= fragment_samples_) {
    if (beat.last) {
      // tlast before beat N + 1
      expected.push_back({kTrailer, ctx_index, fragment_chirp_, false, beat.data, beat.stamp});
      raise(kLength, fragment_frame_, fragment_chirp_, beat.stamp, fragment_charged(), fragment_ctx_);
      mode_ = Mode::kIdle;
      return;
    }
    expected.push_back({kPayload, ctx_index, fragment_chirp_, true, beat.data, beat.stamp});
    for (uint32_t word : beat.data) {
      for (int byte = 0; byte < 4; ++byte) payload_.push_back(static_cast<uint8_t>(word >> (8 * byte)));
    }
    return;
  }

  // Beat N + 1
  if (!beat.last) {
    expected.push_back({kTrailer, ctx_index, fragment_chirp_, false, beat.data, beat.stamp});
    raise(kLength, fragment_frame_, fragment_chirp_, beat.stamp, fragment_charged(), fragment_ctx_);
    mode_ = Mode::kDrop;
    return;
  }
  const bool crc_good = hr::crc32_bytes(payload_.data(), payload_.size()) == beat.data[0];
  expected.push_back({kTrailer, ctx_index, fragment_chirp_, crc_good, beat.data, beat.stamp});
  if (!crc_good) {
    raise(kCrc, fragment_frame_, fragment_chirp_, beat.stamp, fragment_charged(), fragment_ctx_);
  }
  mode_ = Mode::kIdle;
}

}  // namespace ref
