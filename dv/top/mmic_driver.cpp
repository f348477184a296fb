// MMIC link driver
#include "mmic_driver.h"

#include "hr_model_arith.h"

namespace top_tb {

namespace {

constexpr uint32_t kSyncWord = 0x48525346;

uint32_t payload_word(const uint8_t *bytes, int index) {
  const uint8_t *at = bytes + 4 * index;
  return uint32_t{at[0]} | uint32_t{at[1]} << 8 | uint32_t{at[2]} << 16 | uint32_t{at[3]} << 24;
}

}  // namespace

const char *fault_name(Fault fault) {
  switch (fault) {
    case Fault::kNone: return "none";
    case Fault::kCrc: return "CRC";
    case Fault::kShort: return "short";
    case Fault::kLong: return "long";
    case Fault::kBadSync: return "bad sync";
    case Fault::kBadMmic: return "bad MMIC ID";
    case Fault::kBadStatus: return "bad status";
    case Fault::kDrop: return "dropped";
    case Fault::kDuplicate: return "duplicate";
    case Fault::kLate: return "late";
    case Fault::kDeadline: return "past the deadline";
    case Fault::kBadTx: return "bad TX index";
    case Fault::kBadSamples: return "bad sample count";
    case Fault::kBadChirp: return "chirp index beyond T D";
    case Fault::kUntriggered: return "chirp not yet triggered";
    case Fault::kBadFrame: return "bad frame number";
    case Fault::kMaskedStatus: return "masked status";
    case Fault::kOneBeat: return "one-beat";
  }
  return "?";
}

void MmicDriver::build(const FragmentOrder &order) {
  const Scene &scene = *order.scene;
  const uint32_t samples = scene.samples();
  const uint32_t slot = order.chirp % scene.tx_count();

  // Header beat, reserved fields random
  uint32_t mmic = port_;
  uint32_t status = 0;
  uint32_t sync = kSyncWord;
  uint32_t frame_number = order.frame_number;
  uint32_t chirp = order.chirp;
  uint32_t tx = scene.tx_index(slot);
  uint32_t sample_count = samples;
  if (order.fault == Fault::kBadMmic) mmic = (port_ + 1) & 3;
  if (order.fault == Fault::kBadStatus) status = 0x84;
  if (order.fault == Fault::kMaskedStatus) status = 0x04;
  if (order.fault == Fault::kBadSync) sync ^= 0x100;
  if (order.fault == Fault::kBadTx) tx ^= 1;
  if (order.fault == Fault::kBadSamples) sample_count = 2 * samples;
  if (order.fault == Fault::kBadChirp) chirp = scene.chirps();
  if (order.fault == Fault::kUntriggered) chirp = scene.chirps() - 1;
  if (order.fault == Fault::kBadFrame) frame_number ^= 0x8000;
  Beat header;
  header.words[0] = sync;
  header.words[1] = (frame_number & 0xFFFF) | (chirp & 0x3FF) << 16 |
                    static_cast<uint32_t>(random_.bits(6)) << 26;
  header.words[2] = (tx & 0xF) | (mmic & 3) << 4 |
                    static_cast<uint32_t>(random_.bits(2)) << 6 | (sample_count & 0x7FF) << 8 |
                    static_cast<uint32_t>(random_.bits(13)) << 19;
  header.words[3] = status | static_cast<uint32_t>(random_.bits(24)) << 8;

  // Payload beats and the trailer
  uint32_t payload_beats = samples;
  if (order.fault == Fault::kShort) payload_beats = samples - 1;
  if (order.fault == Fault::kLong) payload_beats = samples + 1;
  uint32_t crc = hr::crc32_bytes(scene.payload(order.chirp, port_), size_t{samples} * Scene::kBeatBytes);
  if (order.fault == Fault::kCrc) crc ^= 1;

  const int copies = order.fault == Fault::kDuplicate ? 2 : 1;
  for (int copy = 0; copy < copies; ++copy) {
    FragmentRecord record;
    record.frame_number = order.frame_number;
    record.chirp = order.chirp;
    record.fault = order.fault;
    record.copy = static_cast<uint32_t>(copy);
    records_.push_back(record);
    header.header = true;
    header.record = records_.size() - 1;
    header.last = order.fault == Fault::kOneBeat;
    beats_.push_back(header);
    if (header.last) continue;
    for (uint32_t n = 0; n < payload_beats; ++n) {
      Beat beat;
      const uint8_t *bytes = scene.beat(order.chirp, port_, n % samples);
      for (int i = 0; i < 4; ++i) beat.words[i] = payload_word(bytes, i);
      beats_.push_back(beat);
    }
    Beat trailer;
    trailer.words[0] = crc;
    for (int i = 1; i < 4; ++i) trailer.words[i] = static_cast<uint32_t>(random_.bits(32));
    trailer.last = true;
    trailer.record = records_.size() - 1;
    beats_.push_back(trailer);
  }
  frame_number_ = order.frame_number;
  next_beat_ = 0;
  trailer_held_ = order.trailer_held;
  trailer_release_ = ~uint64_t{0};
}

bool MmicDriver::release(uint32_t frame_number, uint32_t chirp, uint64_t cycle) {
  for (FragmentOrder &order : orders_) {
    if (!order.held || order.frame_number != frame_number || order.chirp != chirp) continue;
    order.held = false;
    order.release_cycle = cycle;
    return true;
  }
  return false;
}

void MmicDriver::drive(const StreamPins &pins, uint64_t cycle) {
  // Take the next order once it is due
  while (beats_.empty() && !orders_.empty() && !orders_.front().held && orders_.front().release_cycle <= cycle) {
    const FragmentOrder order = orders_.front();
    orders_.pop_front();
    if (order.fault == Fault::kDrop) continue;
    build(order);
    earliest_ = cycle;
  }

  const bool waiting = trailer_held_ && !beats_.empty() && beats_[next_beat_].last && cycle < trailer_release_;
  if (!presenting_ && !beats_.empty() && cycle >= earliest_ && !waiting) presenting_ = true;

  // Present the beat, or noise while idle
  if (presenting_) {
    const Beat &beat = beats_[next_beat_];
    for (int i = 0; i < 4; ++i) (*pins.tdata)[i] = beat.words[i];
    *pins.tlast = beat.last;
    *pins.tvalid = 1;
  } else {
    for (int i = 0; i < 4; ++i) (*pins.tdata)[i] = static_cast<uint32_t>(random_.bits(32));
    *pins.tlast = static_cast<CData>(random_.bits(1));
    *pins.tvalid = 0;
  }
}

void MmicDriver::sample(const StreamPins &pins, uint64_t cycle) {
  if (!presenting_ || !*pins.tready) return;
  presenting_ = false;
  const Beat &taken = beats_[next_beat_];
  const bool last = taken.last;
  if (taken.header) {
    records_[taken.record].header_cycle = cycle;
    records_[taken.record].header_seen = true;
  }
  if (last) {
    records_[taken.record].trailer_cycle = cycle;
    records_[taken.record].trailer_seen = true;
  }
  ++next_beat_;

  // Space the next beat by the link rate and a random stall
  phase_x16_ += timing_.beat_interval_x16;
  const uint64_t gap = phase_x16_ / 16;
  phase_x16_ %= 16;
  earliest_ = cycle + (gap == 0 ? 1 : gap);
  if (timing_.stall > 0.0 && random_.chance(timing_.stall)) earliest_ += 1 + random_.below(timing_.stall_max);

  if (last) {
    trailer_held_ = false;
    last_trailer_[frame_number_] = cycle;
    if (next_beat_ == beats_.size()) {
      beats_.clear();
      next_beat_ = 0;
    }
  }
}

void MmicDriver::reset() {
  beats_.clear();
  next_beat_ = 0;
  presenting_ = false;
}

uint64_t MmicDriver::last_trailer(uint32_t frame_number) const {
  const auto found = last_trailer_.find(frame_number);
  return found == last_trailer_.end() ? 0 : found->second;
}

}  // namespace top_tb
